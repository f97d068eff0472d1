`timescale 1ns / 1ps

module nks_gls_tb;

  localparam int PHASES = 3;
  localparam int RESET_CYCLES = 8;
  localparam int QUIET_CYCLES = 256;
  localparam int MAX_ITEMS = 32768;
  localparam int MAX_ACCESSES = 64;
  localparam int APB_WAIT_LIMIT = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

  logic ctx_tvalid = 1'b0;
  logic ctx_tready;
  logic [63:0] ctx_tdata = '0;
  logic ctx_tlast = 1'b0;

  logic vec_tvalid = 1'b0;
  logic vec_tready;
  logic [127:0] vec_tdata = '0;
  logic [7:0] vec_tuser = '0;
  logic vec_tlast = 1'b0;

  logic llr_tvalid;
  logic llr_tready = 1'b0;
  logic [255:0] llr_tdata;
  logic [47:0] llr_tuser;
  logic llr_tlast;
  logic irq;

  nks_top u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .ctx_tvalid(ctx_tvalid),
      .ctx_tready(ctx_tready),
      .ctx_tdata(ctx_tdata),
      .ctx_tlast(ctx_tlast),
      .vec_tvalid(vec_tvalid),
      .vec_tready(vec_tready),
      .vec_tdata(vec_tdata),
      .vec_tuser(vec_tuser),
      .vec_tlast(vec_tlast),
      .llr_tvalid(llr_tvalid),
      .llr_tready(llr_tready),
      .llr_tdata(llr_tdata),
      .llr_tuser(llr_tuser),
      .llr_tlast(llr_tlast),
      .irq(irq)
  );

  always #1.0 clk = ~clk;

  // stimulus and expected values from the reference model, phase p at index base[p]
  logic [63:0] ctx_data[MAX_ITEMS];
  logic ctx_last[MAX_ITEMS];
  logic [127:0] vec_data[MAX_ITEMS];
  logic [7:0] vec_tag[MAX_ITEMS];
  logic vec_last[MAX_ITEMS];
  logic [255:0] exp_data[MAX_ITEMS];
  logic [47:0] exp_user[MAX_ITEMS];
  logic exp_last[MAX_ITEMS];
  int ctx_base[PHASES+2];
  int vec_base[PHASES+2];
  int exp_base[PHASES+2];

  logic apb_write_op[MAX_ACCESSES];
  logic [11:0] apb_addr[MAX_ACCESSES];
  logic [31:0] apb_wdata[MAX_ACCESSES];
  logic [3:0] apb_strb[MAX_ACCESSES];
  logic [31:0] apb_rdata[MAX_ACCESSES];
  logic apb_error[MAX_ACCESSES];
  logic apb_irq[MAX_ACCESSES];
  int apb_base[PHASES+2];

  int errors = 0;
  int checks = 0;
  int edge_index = 0;
  int cycle_limit = 0;

  // reset state seen by the port monitor
  bit released = 1'b0;
  int first_edge = 0;
  int first_ctx_edge = 0;
  int first_vec_edge = 0;
  int first_llr_edge = 0;
  int idle_unknown = 0;
  int idle_unknown_edge = 0;

  // beat checking
  int phase = 1;
  int received = 0;
  int beats_checked = 0;
  int phase_received[PHASES+1];
  bit abort = 1'b0;

  // irq is checked against the model once it has had two cycles to follow a register write
  logic irq_expect = 1'b0;
  int irq_settled_edge = 0;

  real ctx_valid_rate;
  real vec_valid_rate;
  real llr_ready_rate;

  function automatic bit chance(real rate);
    return real'($urandom_range(999)) < rate * 1000.0;
  endfunction

  task automatic fail(string what);
    errors++;
    if (errors <= 30) $error("edge %0d: %s", edge_index, what);
  endtask

  task automatic load_phase(string dir, int index);
    int file;
    int last;
    int tag;
    logic [255:0] data;
    logic [47:0] user;

    ctx_base[index+1] = ctx_base[index];
    file = $fopen({dir, "/contexts.txt"}, "r");
    if (file == 0) $fatal(1, "cannot read %s/contexts.txt", dir);
    while ($fscanf(file, "%d %h", last, data) == 2) begin
      ctx_last[ctx_base[index+1]] = last[0];
      ctx_data[ctx_base[index+1]] = data[63:0];
      ctx_base[index+1]++;
      if (ctx_base[index+1] == MAX_ITEMS) $fatal(1, "%s reaches the limit of %0d items", dir, MAX_ITEMS);
    end
    $fclose(file);

    vec_base[index+1] = vec_base[index];
    file = $fopen({dir, "/vectors.txt"}, "r");
    if (file == 0) $fatal(1, "cannot read %s/vectors.txt", dir);
    while ($fscanf(file, "%d %h %h", last, tag, data) == 3) begin
      vec_last[vec_base[index+1]] = last[0];
      vec_tag[vec_base[index+1]] = tag[7:0];
      vec_data[vec_base[index+1]] = data[127:0];
      vec_base[index+1]++;
      if (vec_base[index+1] == MAX_ITEMS) $fatal(1, "%s reaches the limit of %0d items", dir, MAX_ITEMS);
    end
    $fclose(file);

    exp_base[index+1] = exp_base[index];
    file = $fopen({dir, "/expected.txt"}, "r");
    if (file == 0) $fatal(1, "cannot read %s/expected.txt", dir);
    while ($fscanf(file, "%h %h %d", data, user, last) == 3) begin
      exp_data[exp_base[index+1]] = data;
      exp_user[exp_base[index+1]] = user;
      exp_last[exp_base[index+1]] = last[0];
      exp_base[index+1]++;
      if (exp_base[index+1] == MAX_ITEMS) $fatal(1, "%s reaches the limit of %0d items", dir, MAX_ITEMS);
    end
    $fclose(file);

    if (ctx_base[index+1] == ctx_base[index] || vec_base[index+1] == vec_base[index]
        || exp_base[index+1] - exp_base[index] != vec_base[index+1] - vec_base[index]) begin
      $fatal(1, "stimulus in %s is incomplete: %0d context beats, %0d vectors, %0d expected beats", dir,
             ctx_base[index+1] - ctx_base[index], vec_base[index+1] - vec_base[index],
             exp_base[index+1] - exp_base[index]);
    end
  endtask

  task automatic load_accesses(string path, int index);
    int file;
    int op;
    int error_flag;
    int irq_flag;
    logic [31:0] addr;
    logic [31:0] wdata;
    logic [31:0] strb;
    logic [31:0] rdata;

    apb_base[index+1] = apb_base[index];
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot read %s", path);
    while ($fscanf(file, "%d %h %h %h %h %d %d", op, addr, wdata, strb, rdata, error_flag, irq_flag) == 7) begin
      apb_write_op[apb_base[index+1]] = op[0];
      apb_addr[apb_base[index+1]] = addr[11:0];
      apb_wdata[apb_base[index+1]] = wdata;
      apb_strb[apb_base[index+1]] = strb[3:0];
      apb_rdata[apb_base[index+1]] = rdata;
      apb_error[apb_base[index+1]] = error_flag[0];
      apb_irq[apb_base[index+1]] = irq_flag[0];
      apb_base[index+1]++;
      if (apb_base[index+1] == MAX_ACCESSES) $fatal(1, "%s reaches the limit of %0d accesses", path, MAX_ACCESSES);
    end
    $fclose(file);
    if (apb_base[index+1] == apb_base[index]) $fatal(1, "%s holds no access", path);
  endtask

  // port checks, sampled half a cycle before each rising edge
  always @(negedge clk) begin
    int next_edge;
    int index;
    next_edge = edge_index + 1;
    checks++;
    if (!rst_n) begin
      if (ctx_tready !== 1'b0) fail($sformatf("ctx_tready is %b in reset", ctx_tready));
      if (vec_tready !== 1'b0) fail($sformatf("vec_tready is %b in reset", vec_tready));
      if (llr_tvalid !== 1'b0) fail($sformatf("llr_tvalid is %b in reset", llr_tvalid));
      if (pready !== 1'b0) fail($sformatf("pready is %b in reset", pready));
      if (irq !== 1'b0) fail($sformatf("irq is %b in reset", irq));
    end else if (released) begin
      if ($isunknown({ctx_tready, vec_tready, llr_tvalid, pready, pslverr, prdata, irq})) begin
        fail($sformatf("unknown: ctx_tready %b vec_tready %b llr_tvalid %b pready %b pslverr %b irq %b prdata %h",
                       ctx_tready, vec_tready, llr_tvalid, pready, pslverr, irq, prdata));
      end

      // the LLR payload is only defined under llr_tvalid, as the stream rules allow
      if ($isunknown({llr_tdata, llr_tuser, llr_tlast})) begin
        if (llr_tvalid === 1'b1) fail("unknown LLR payload under llr_tvalid");
        else begin
          idle_unknown++;
          idle_unknown_edge = next_edge;
        end
      end

      // first edge after the release
      if (next_edge == first_edge) begin
        if (pready !== 1'b0) fail("pready is high before the first edge after reset");
        if (ctx_tready === 1'b1 && ctx_tvalid) fail("context beat accepted at the first edge after reset");
        if (vec_tready === 1'b1 && vec_tvalid) fail("vector accepted at the first edge after reset");
        if (llr_tvalid !== 1'b0) fail("llr_tvalid is high at the first edge after reset");
      end else if (pready !== 1'b1) begin
        fail($sformatf("pready is %b after the first edge after reset", pready));
      end

      if (next_edge >= irq_settled_edge && irq !== irq_expect) begin
        fail($sformatf("irq is %b, expected %b", irq, irq_expect));
      end

      // transfers at the coming edge
      if (ctx_tvalid && ctx_tready === 1'b1 && first_ctx_edge == 0) first_ctx_edge = next_edge;
      if (vec_tvalid && vec_tready === 1'b1 && first_vec_edge == 0) first_vec_edge = next_edge;
      if (llr_tvalid === 1'b1 && llr_tready) begin
        if (first_llr_edge == 0) first_llr_edge = next_edge;
        index = exp_base[phase] + received;
        if (index >= exp_base[phase+1]) begin
          fail($sformatf("phase %0d: LLR beat with no vector left to answer", phase));
        end else begin
          beats_checked++;
          if (llr_tdata !== exp_data[index] || llr_tuser !== exp_user[index] || llr_tlast !== exp_last[index]) begin
            fail($sformatf("phase %0d beat %0d: got %h %h %b, expected %h %h %b", phase, received, llr_tdata,
                           llr_tuser, llr_tlast, exp_data[index], exp_user[index], exp_last[index]));
          end
        end
        received++;
      end
    end
  end

  always @(posedge clk) begin
    edge_index++;
    llr_tready <= chance(llr_ready_rate);
    if (cycle_limit != 0 && edge_index > cycle_limit) begin
      $error("edge limit of %0d reached in phase %0d with %0d beats received", cycle_limit, phase, received);
      $finish;
    end
  end

  // one access, started just after an edge; its setup phase is sampled at the next edge
  task automatic apb_access(int index, int waits_expected, int complete_edge);
    int waits;
    int edge_seen;
    logic [31:0] data;
    logic error;

    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= apb_write_op[index];
    paddr <= apb_addr[index];
    pwdata <= apb_wdata[index];
    pstrb <= apb_write_op[index] ? apb_strb[index] : 4'h0;
    pprot <= 3'($urandom);
    @(posedge clk);
    penable <= 1'b1;
    waits = 0;
    forever begin
      @(negedge clk);
      if (pready === 1'b1) break;
      waits++;
      if (waits > APB_WAIT_LIMIT) break;
    end
    edge_seen = edge_index + 1;
    data = prdata;
    error = pslverr;
    @(posedge clk);
    psel <= 1'b0;
    penable <= 1'b0;
    pwrite <= 1'($urandom);
    paddr <= 12'($urandom);
    pwdata <= $urandom;
    pstrb <= 4'($urandom);

    checks++;
    if (waits != waits_expected) begin
      fail($sformatf("%s %h took %0d wait states, expected %0d", apb_write_op[index] ? "write" : "read",
                     apb_addr[index], waits, waits_expected));
    end
    if (complete_edge != 0 && edge_seen != complete_edge) begin
      fail($sformatf("access to %h completed at edge %0d, expected %0d", apb_addr[index], edge_seen, complete_edge));
    end
    if (error !== apb_error[index] || (!apb_write_op[index] && data !== apb_rdata[index])) begin
      fail($sformatf("%s %h: got %h pslverr %b, expected %h pslverr %b", apb_write_op[index] ? "write" : "read",
                     apb_addr[index], data, error, apb_rdata[index], apb_error[index]));
    end
    if (apb_irq[index] !== irq_expect) begin
      irq_expect = apb_irq[index];
      irq_settled_edge = edge_seen + 2;
    end
  endtask

  task automatic apb_list(int list, int first);
    for (int index = apb_base[list] + first; index < apb_base[list+1]; index++) apb_access(index, 0, 0);
  endtask

  // streams: random idle cycles before each beat, unless the first beat is held from reset
  task automatic send_contexts(int phase_index, bit hold_first);
    for (int index = ctx_base[phase_index]; index < ctx_base[phase_index+1] && !abort; index++) begin
      if (!(hold_first && index == ctx_base[phase_index])) begin
        while (!chance(ctx_valid_rate) && !abort) @(posedge clk);
      end
      ctx_tvalid <= 1'b1;
      ctx_tdata <= ctx_data[index];
      ctx_tlast <= ctx_last[index];
      do @(negedge clk); while (ctx_tready !== 1'b1 && !abort);
      @(posedge clk);
      ctx_tvalid <= 1'b0;
      ctx_tdata <= {$urandom, $urandom};
      ctx_tlast <= 1'($urandom);
    end
  endtask

  task automatic send_vectors(int phase_index, bit hold_first);
    for (int index = vec_base[phase_index]; index < vec_base[phase_index+1] && !abort; index++) begin
      if (!(hold_first && index == vec_base[phase_index])) begin
        while (!chance(vec_valid_rate) && !abort) @(posedge clk);
      end
      vec_tvalid <= 1'b1;
      vec_tdata <= vec_data[index];
      vec_tuser <= vec_tag[index];
      vec_tlast <= vec_last[index];
      do @(negedge clk); while (vec_tready !== 1'b1 && !abort);
      @(posedge clk);
      vec_tvalid <= 1'b0;
      vec_tdata <= {$urandom, $urandom, $urandom, $urandom};
      vec_tuser <= 8'($urandom);
      vec_tlast <= 1'($urandom);
    end
  endtask

  task automatic drain(int phase_index);
    wait (received == exp_base[phase_index+1] - exp_base[phase_index]);
    repeat (QUIET_CYCLES) @(posedge clk);
    phase_received[phase_index] = received;
    $display("phase %0d: %0d beats of %0d", phase_index, received, exp_base[phase_index+1] - exp_base[phase_index]);
  endtask

  task automatic check_first_transfers(string which);
    checks++;
    $display("%s: E0 at edge %0d, first context beat at %0d, first vector at %0d, first LLR beat at %0d", which,
             first_edge, first_ctx_edge, first_vec_edge, first_llr_edge);
    if (first_ctx_edge <= first_edge) fail($sformatf("%s: first context beat at edge %0d", which, first_ctx_edge));
    if (first_vec_edge <= first_ctx_edge) begin
      fail($sformatf("%s: first vector at edge %0d, its context's first beat at %0d", which, first_vec_edge,
                     first_ctx_edge));
    end
  endtask

  initial begin
    string dir;
    int seed;
    int reset_after;

    if (!$value$plusargs("vectors=%s", dir)) $fatal(1, "+vectors=DIR is missing");
    if (!$value$plusargs("seed=%d", seed)) $fatal(1, "+seed=N is missing");
    void'($urandom(seed));
    ctx_base[1] = 0;
    vec_base[1] = 0;
    exp_base[1] = 0;
    apb_base[0] = 0;
    for (int index = 1; index <= PHASES; index++) load_phase($sformatf("%s/phase%0d", dir, index), index);
    for (int index = 0; index <= PHASES; index++) load_accesses($sformatf("%s/apb%0d.txt", dir, index), index);
    cycle_limit = 400 * (exp_base[PHASES+1] - exp_base[1]) + 20000;
    ctx_valid_rate = 0.3 + 0.7 * real'($urandom_range(100)) / 100.0;
    vec_valid_rate = 0.3 + 0.7 * real'($urandom_range(100)) / 100.0;
    llr_ready_rate = 0.2 + 0.8 * real'($urandom_range(100)) / 100.0;
    $display("seed %0d: context valid %.2f, vector valid %.2f, LLR ready %.2f", seed, ctx_valid_rate,
             vec_valid_rate, llr_ready_rate);

    // reset from an unknown state, with a read whose access phase spans E0
    #0.5;
    $display("LLR data before the first edge is %s", $isunknown(llr_tdata) ? "unknown" : "known");
    repeat (RESET_CYCLES) @(posedge clk);
    fork
      apb_access(apb_base[0], 1, 0);
      begin
        @(posedge clk);
        #0.5;
        first_edge = edge_index + 1;
        rst_n = 1'b1;
        released = 1'b1;
      end
    join
    apb_list(0, 1);
    repeat (QUIET_CYCLES) @(posedge clk);

    // traffic with faults, then fault bits and the interrupt
    fork
      send_contexts(1, 1'b0);
      send_vectors(1, 1'b0);
    join
    drain(1);
    check_first_transfers("first reset");
    apb_list(1, 0);

    // reset in mid-traffic, after a random number of beats
    phase = 2;
    received = 0;
    reset_after = $urandom_range((exp_base[3] - exp_base[2]) * 3 / 4, (exp_base[3] - exp_base[2]) / 4);
    fork
      send_contexts(2, 1'b0);
      send_vectors(2, 1'b0);
      begin
        wait (received >= reset_after);
        repeat ($urandom_range(3)) @(posedge clk);
        @(posedge clk);
        #0.5;
        rst_n = 1'b0;
        abort = 1'b1;
        phase_received[2] = received;
        psel <= 1'b0;
        penable <= 1'b0;
        irq_expect = 1'b0;
      end
    join
    $display("phase 2: %0d beats of %0d before the reset", phase_received[2], exp_base[3] - exp_base[2]);
    phase = 3;
    received = 0;
    first_ctx_edge = 0;
    first_vec_edge = 0;
    first_llr_edge = 0;
    released = 1'b0;
    ctx_tvalid <= 1'b0;
    vec_tvalid <= 1'b0;

    // both streams offered through the release, and a read set up at E0
    repeat (RESET_CYCLES) @(posedge clk);
    abort = 1'b0;
    fork
      send_contexts(3, 1'b1);
      send_vectors(3, 1'b1);
      begin
        #0.5;
        first_edge = edge_index + 1;
        rst_n = 1'b1;
        released = 1'b1;
        apb_access(apb_base[2], 0, first_edge + 1);
        apb_list(2, 1);
      end
    join
    drain(3);
    check_first_transfers("second reset");
    apb_list(3, 0);

    $display("LLR payload unknown with llr_tvalid low at %0d sampled edges, the last at edge %0d", idle_unknown,
             idle_unknown_edge);
    checks += beats_checked;
    $display("gate-level test seed %0d: %0d beats checked, %0d checks, %0d errors, %0d cycles", seed, beats_checked,
             checks, errors, edge_index);
    if (errors != 0) $error("gate-level test failed");
    $finish;
  end

endmodule
