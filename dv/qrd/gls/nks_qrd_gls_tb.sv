`timescale 1ns / 1ps

module nks_qrd_gls_tb;

  localparam int PHASES = 3;
  localparam int RESET_CYCLES = 8;
  localparam int QUIET_CYCLES = 256;
  localparam int MAX_ITEMS = 8192;
  localparam int MAX_ACCESSES = 64;
  localparam int APB_WAIT_LIMIT = 8;

  localparam int PRE_RESET_CYCLES = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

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

  logic chan_tvalid = 1'b0;
  logic chan_tready;
  logic [63:0] chan_tdata = '0;
  logic chan_tlast = 1'b0;

  logic rx_tvalid = 1'b0;
  logic rx_tready;
  logic [255:0] rx_tdata = '0;
  logic [7:0] rx_tuser = '0;
  logic rx_tlast = 1'b0;

  logic ctx_tvalid;
  logic ctx_tready = 1'b0;
  logic [63:0] ctx_tdata;
  logic ctx_tlast;

  logic vec_tvalid;
  logic vec_tready = 1'b0;
  logic [127:0] vec_tdata;
  logic [7:0] vec_tuser;
  logic vec_tlast;

  logic ord_tvalid;
  logic ord_tready = 1'b0;
  logic [15:0] ord_tdata;

  logic irq;

  nks_qrd_top u_dut (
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
      .chan_tvalid(chan_tvalid),
      .chan_tready(chan_tready),
      .chan_tdata(chan_tdata),
      .chan_tlast(chan_tlast),
      .rx_tvalid(rx_tvalid),
      .rx_tready(rx_tready),
      .rx_tdata(rx_tdata),
      .rx_tuser(rx_tuser),
      .rx_tlast(rx_tlast),
      .ctx_tvalid(ctx_tvalid),
      .ctx_tready(ctx_tready),
      .ctx_tdata(ctx_tdata),
      .ctx_tlast(ctx_tlast),
      .vec_tvalid(vec_tvalid),
      .vec_tready(vec_tready),
      .vec_tdata(vec_tdata),
      .vec_tuser(vec_tuser),
      .vec_tlast(vec_tlast),
      .ord_tvalid(ord_tvalid),
      .ord_tready(ord_tready),
      .ord_tdata(ord_tdata),
      .irq(irq)
  );

  always #1.0 clk = ~clk;

  // stimulus and expected beats from the reference model, phase p from index base[p]
  logic [63:0] chan_data[MAX_ITEMS];
  logic chan_last[MAX_ITEMS];
  logic [255:0] rx_data[MAX_ITEMS];
  logic [7:0] rx_tag[MAX_ITEMS];
  logic rx_last[MAX_ITEMS];
  logic [63:0] exp_ctx_data[MAX_ITEMS];
  logic exp_ctx_last[MAX_ITEMS];
  logic [127:0] exp_vec_data[MAX_ITEMS];
  logic [7:0] exp_vec_tag[MAX_ITEMS];
  logic exp_vec_last[MAX_ITEMS];
  logic [15:0] exp_ord_data[MAX_ITEMS];
  int chan_base[PHASES+2];
  int rx_base[PHASES+2];
  int ctx_base[PHASES+2];
  int vec_base[PHASES+2];
  int ord_base[PHASES+2];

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
  int first_chan_edge = 0;
  int first_rx_edge = 0;
  int idle_unknown = 0;
  int idle_unknown_edge = 0;
  int prdata_unknown = 0;

  // beat checking, per output
  int phase = 1;
  int ctx_received = 0;
  int vec_received = 0;
  int ord_received = 0;
  int beats_checked = 0;
  bit abort = 1'b0;

  // irq is checked against the model once it has had two cycles to follow a register write
  logic irq_expect = 1'b0;
  int irq_settled_edge = 0;

  real chan_valid_rate;
  real rx_valid_rate;
  real ctx_ready_rate;
  real vec_ready_rate;
  real ord_ready_rate;

  function automatic bit chance(real rate);
    return real'($urandom_range(999)) < rate * 1000.0;
  endfunction

  function automatic real draw_rate(real low);
    return low + (1.0 - low) * real'($urandom_range(100)) / 100.0;
  endfunction

  task automatic fail(string what);
    errors++;
    if (errors <= 30) $error("edge %0d: %s", edge_index, what);
  endtask

  task automatic open_file(string path, output int file);
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot read %s", path);
  endtask

  task automatic check_room(int count, string path);
    if (count == MAX_ITEMS) $fatal(1, "%s reaches the limit of %0d items", path, MAX_ITEMS);
  endtask

  task automatic load_phase(string dir, int index);
    int file;
    int last;
    int tag;
    logic [255:0] data;
    string path;

    chan_base[index+1] = chan_base[index];
    path = {dir, "/channel.txt"};
    open_file(path, file);
    while ($fscanf(file, "%d %h", last, data) == 2) begin
      chan_last[chan_base[index+1]] = last[0];
      chan_data[chan_base[index+1]] = data[63:0];
      chan_base[index+1]++;
      check_room(chan_base[index+1], path);
    end
    $fclose(file);

    rx_base[index+1] = rx_base[index];
    path = {dir, "/receive.txt"};
    open_file(path, file);
    while ($fscanf(file, "%d %h %h", last, tag, data) == 3) begin
      rx_last[rx_base[index+1]] = last[0];
      rx_tag[rx_base[index+1]] = tag[7:0];
      rx_data[rx_base[index+1]] = data;
      rx_base[index+1]++;
      check_room(rx_base[index+1], path);
    end
    $fclose(file);

    ctx_base[index+1] = ctx_base[index];
    path = {dir, "/expected_ctx.txt"};
    open_file(path, file);
    while ($fscanf(file, "%d %h", last, data) == 2) begin
      exp_ctx_last[ctx_base[index+1]] = last[0];
      exp_ctx_data[ctx_base[index+1]] = data[63:0];
      ctx_base[index+1]++;
      check_room(ctx_base[index+1], path);
    end
    $fclose(file);

    vec_base[index+1] = vec_base[index];
    path = {dir, "/expected_vec.txt"};
    open_file(path, file);
    while ($fscanf(file, "%d %h %h", last, tag, data) == 3) begin
      exp_vec_last[vec_base[index+1]] = last[0];
      exp_vec_tag[vec_base[index+1]] = tag[7:0];
      exp_vec_data[vec_base[index+1]] = data[127:0];
      vec_base[index+1]++;
      check_room(vec_base[index+1], path);
    end
    $fclose(file);

    ord_base[index+1] = ord_base[index];
    path = {dir, "/expected_ord.txt"};
    open_file(path, file);
    while ($fscanf(file, "%h", data) == 1) begin
      exp_ord_data[ord_base[index+1]] = data[15:0];
      ord_base[index+1]++;
      check_room(ord_base[index+1], path);
    end
    $fclose(file);

    if (chan_base[index+1] == chan_base[index] || rx_base[index+1] == rx_base[index]
        || vec_base[index+1] - vec_base[index] != rx_base[index+1] - rx_base[index]
        || ord_base[index+1] == ord_base[index]
        || ctx_base[index+1] - ctx_base[index] < ord_base[index+1] - ord_base[index]) begin
      $fatal(1, "stimulus in %s is incomplete: %0d channel beats, %0d vectors, %0d, %0d and %0d expected beats", dir,
             chan_base[index+1] - chan_base[index], rx_base[index+1] - rx_base[index],
             ctx_base[index+1] - ctx_base[index], vec_base[index+1] - vec_base[index],
             ord_base[index+1] - ord_base[index]);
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
    open_file(path, file);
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

  function automatic bit phase_done(int phase_index);
    return ctx_received == ctx_base[phase_index+1] - ctx_base[phase_index]
        && vec_received == vec_base[phase_index+1] - vec_base[phase_index]
        && ord_received == ord_base[phase_index+1] - ord_base[phase_index];
  endfunction

  // port checks, sampled half a cycle before each rising edge
  always @(negedge clk) begin
    int next_edge;
    int index;
    next_edge = edge_index + 1;
    checks++;
    if (!rst_n) begin
      if (chan_tready !== 1'b0) fail($sformatf("chan_tready is %b in reset", chan_tready));
      if (rx_tready !== 1'b0) fail($sformatf("rx_tready is %b in reset", rx_tready));
      if (ctx_tvalid !== 1'b0) fail($sformatf("ctx_tvalid is %b in reset", ctx_tvalid));
      if (vec_tvalid !== 1'b0) fail($sformatf("vec_tvalid is %b in reset", vec_tvalid));
      if (ord_tvalid !== 1'b0) fail($sformatf("ord_tvalid is %b in reset", ord_tvalid));
      if (pready !== 1'b0) fail($sformatf("pready is %b in reset", pready));
      if (irq !== 1'b0) fail($sformatf("irq is %b in reset", irq));
    end else if (released) begin
      if ($isunknown({chan_tready, rx_tready, ctx_tvalid, vec_tvalid, ord_tvalid, pready, pslverr, irq})) begin
        fail($sformatf({"unknown: chan_tready %b rx_tready %b ctx_tvalid %b vec_tvalid %b ord_tvalid %b ",
                        "pready %b pslverr %b irq %b"}, chan_tready, rx_tready, ctx_tvalid, vec_tvalid,
                       ord_tvalid, pready, pslverr, irq));
      end
      if ($isunknown(prdata)) prdata_unknown++;

      // payloads are only defined under TVALID, as the stream rules allow
      if (ctx_tvalid === 1'b1 && $isunknown({ctx_tdata, ctx_tlast})) fail("unknown context payload under ctx_tvalid");
      if (vec_tvalid === 1'b1 && $isunknown({vec_tdata, vec_tuser, vec_tlast})) begin
        fail("unknown vector payload under vec_tvalid");
      end
      if (ord_tvalid === 1'b1 && $isunknown(ord_tdata)) fail("unknown order payload under ord_tvalid");
      if ((ctx_tvalid !== 1'b1 && $isunknown({ctx_tdata, ctx_tlast}))
          || (vec_tvalid !== 1'b1 && $isunknown({vec_tdata, vec_tuser, vec_tlast}))
          || (ord_tvalid !== 1'b1 && $isunknown(ord_tdata))) begin
        idle_unknown++;
        idle_unknown_edge = next_edge;
      end

      // first edge after the release
      if (next_edge == first_edge) begin
        if (pready !== 1'b0) fail("pready is high before the first edge after reset");
        if (chan_tready === 1'b1 && chan_tvalid) fail("channel beat accepted at the first edge after reset");
        if (rx_tready === 1'b1 && rx_tvalid) fail("vector accepted at the first edge after reset");
        if (ctx_tvalid !== 1'b0 || vec_tvalid !== 1'b0 || ord_tvalid !== 1'b0) begin
          fail("an output is valid at the first edge after reset");
        end
      end else if (pready !== 1'b1) begin
        fail($sformatf("pready is %b after the first edge after reset", pready));
      end

      if (next_edge >= irq_settled_edge && irq !== irq_expect) begin
        fail($sformatf("irq is %b, expected %b", irq, irq_expect));
      end

      // transfers at the coming edge
      if (chan_tvalid && chan_tready === 1'b1 && first_chan_edge == 0) first_chan_edge = next_edge;
      if (rx_tvalid && rx_tready === 1'b1 && first_rx_edge == 0) first_rx_edge = next_edge;
      if (ctx_tvalid === 1'b1 && ctx_tready) begin
        index = ctx_base[phase] + ctx_received;
        if (index >= ctx_base[phase+1]) begin
          fail($sformatf("phase %0d: context beat beyond the %0d expected", phase, ctx_received));
        end else begin
          beats_checked++;
          if (ctx_tdata !== exp_ctx_data[index] || ctx_tlast !== exp_ctx_last[index]) begin
            fail($sformatf("phase %0d context beat %0d: got %h %b, expected %h %b", phase, ctx_received, ctx_tdata,
                           ctx_tlast, exp_ctx_data[index], exp_ctx_last[index]));
          end
        end
        ctx_received++;
      end
      if (vec_tvalid === 1'b1 && vec_tready) begin
        index = vec_base[phase] + vec_received;
        if (index >= vec_base[phase+1]) begin
          fail($sformatf("phase %0d: vector beat beyond the %0d expected", phase, vec_received));
        end else begin
          beats_checked++;
          if (vec_tdata !== exp_vec_data[index] || vec_tuser !== exp_vec_tag[index]
              || vec_tlast !== exp_vec_last[index]) begin
            fail($sformatf("phase %0d vector %0d: got %h %h %b, expected %h %h %b", phase, vec_received, vec_tdata,
                           vec_tuser, vec_tlast, exp_vec_data[index], exp_vec_tag[index], exp_vec_last[index]));
          end
        end
        vec_received++;
      end
      if (ord_tvalid === 1'b1 && ord_tready) begin
        index = ord_base[phase] + ord_received;
        if (index >= ord_base[phase+1]) begin
          fail($sformatf("phase %0d: order beat beyond the %0d expected", phase, ord_received));
        end else begin
          beats_checked++;
          if (ord_tdata !== exp_ord_data[index]) begin
            fail($sformatf("phase %0d order beat %0d: got %h, expected %h", phase, ord_received, ord_tdata,
                           exp_ord_data[index]));
          end
        end
        ord_received++;
      end
    end
  end

  // output readies are drawn every cycle, also in reset
  always @(posedge clk) begin
    edge_index++;
    ctx_tready <= chance(ctx_ready_rate);
    vec_tready <= chance(vec_ready_rate);
    ord_tready <= chance(ord_ready_rate);
    if (cycle_limit != 0 && edge_index > cycle_limit) begin
      $error("edge limit of %0d reached in phase %0d with %0d context, %0d vector and %0d order beats", cycle_limit,
             phase, ctx_received, vec_received, ord_received);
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

  // inputs: random idle cycles before each beat, unless the first beat is held from reset
  task automatic send_channel(int phase_index, bit hold_first);
    for (int index = chan_base[phase_index]; index < chan_base[phase_index+1] && !abort; index++) begin
      if (!(hold_first && index == chan_base[phase_index])) begin
        while (!chance(chan_valid_rate) && !abort) @(posedge clk);
      end
      chan_tvalid <= 1'b1;
      chan_tdata <= chan_data[index];
      chan_tlast <= chan_last[index];
      do @(negedge clk); while (chan_tready !== 1'b1 && !abort);
      @(posedge clk);
      chan_tvalid <= 1'b0;
      chan_tdata <= {$urandom, $urandom};
      chan_tlast <= 1'($urandom);
    end
  endtask

  task automatic send_receive(int phase_index, bit hold_first);
    for (int index = rx_base[phase_index]; index < rx_base[phase_index+1] && !abort; index++) begin
      if (!(hold_first && index == rx_base[phase_index])) begin
        while (!chance(rx_valid_rate) && !abort) @(posedge clk);
      end
      rx_tvalid <= 1'b1;
      rx_tdata <= rx_data[index];
      rx_tuser <= rx_tag[index];
      rx_tlast <= rx_last[index];
      do @(negedge clk); while (rx_tready !== 1'b1 && !abort);
      @(posedge clk);
      rx_tvalid <= 1'b0;
      rx_tdata <= {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
      rx_tuser <= 8'($urandom);
      rx_tlast <= 1'($urandom);
    end
  endtask

  task automatic drain(int phase_index);
    wait (phase_done(phase_index));
    repeat (QUIET_CYCLES) @(posedge clk);
    $display("phase %0d: %0d of %0d context beats, %0d of %0d vectors, %0d of %0d order beats", phase_index,
             ctx_received, ctx_base[phase_index+1] - ctx_base[phase_index], vec_received,
             vec_base[phase_index+1] - vec_base[phase_index], ord_received,
             ord_base[phase_index+1] - ord_base[phase_index]);
  endtask

  task automatic check_first_transfers(string which);
    checks++;
    $display("%s: E0 at edge %0d, first channel beat at %0d, first vector at %0d", which, first_edge,
             first_chan_edge, first_rx_edge);
    if (first_chan_edge <= first_edge) fail($sformatf("%s: first channel beat at edge %0d", which, first_chan_edge));
    if (first_rx_edge <= first_chan_edge) begin
      fail($sformatf("%s: first vector at edge %0d, its context's first beat at %0d", which, first_rx_edge,
                     first_chan_edge));
    end
  endtask

  initial begin
    string dir;
    int seed;
    int reset_after;

    if (!$value$plusargs("vectors=%s", dir)) $fatal(1, "+vectors=DIR is missing");
    if (!$value$plusargs("seed=%d", seed)) $fatal(1, "+seed=N is missing");
    void'($urandom(seed));
    chan_base[1] = 0;
    rx_base[1] = 0;
    ctx_base[1] = 0;
    vec_base[1] = 0;
    ord_base[1] = 0;
    apb_base[0] = 0;
    for (int index = 1; index <= PHASES; index++) load_phase($sformatf("%s/phase%0d", dir, index), index);
    for (int index = 0; index <= PHASES; index++) load_accesses($sformatf("%s/apb%0d.txt", dir, index), index);
    cycle_limit = 200 * (rx_base[PHASES+1] - rx_base[1]) + 20000;
    chan_valid_rate = draw_rate(0.3);
    rx_valid_rate = draw_rate(0.3);
    ctx_ready_rate = draw_rate(0.2);
    vec_ready_rate = draw_rate(0.2);
    ord_ready_rate = draw_rate(0.2);
    $display("seed %0d: channel valid %.2f, receive valid %.2f, context ready %.2f, vector ready %.2f, order ready %.2f",
             seed, chan_valid_rate, rx_valid_rate, ctx_ready_rate, vec_ready_rate, ord_ready_rate);

    // clocks run from the unknown power-up state before the reset is asserted between edges
    repeat (PRE_RESET_CYCLES) @(posedge clk);
    #0.5;
    $display("control outputs before the reset are %s",
             $isunknown({chan_tready, rx_tready, ctx_tvalid, vec_tvalid, ord_tvalid, pready, pslverr, irq})
             ? "unknown" : "known");
    rst_n = 1'b0;

    // reset, with a read whose access phase spans E0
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

    // traffic with a header fault and an unmatched vector, then the fault bits and the interrupt
    fork
      send_channel(1, 1'b0);
      send_receive(1, 1'b0);
    join
    drain(1);
    check_first_transfers("first reset");
    apb_list(1, 0);

    // reset in mid-traffic, after a random number of vectors
    phase = 2;
    ctx_received = 0;
    vec_received = 0;
    ord_received = 0;
    reset_after = $urandom_range((vec_base[3] - vec_base[2]) * 3 / 4, (vec_base[3] - vec_base[2]) / 4);
    fork
      send_channel(2, 1'b0);
      send_receive(2, 1'b0);
      begin
        wait (vec_received >= reset_after);
        repeat ($urandom_range(3)) @(posedge clk);
        @(posedge clk);
        #0.5;
        rst_n = 1'b0;
        abort = 1'b1;
        psel <= 1'b0;
        penable <= 1'b0;
        irq_expect = 1'b0;
      end
    join
    $display("phase 2: %0d of %0d context beats, %0d of %0d vectors, %0d of %0d order beats before the reset",
             ctx_received, ctx_base[3] - ctx_base[2], vec_received, vec_base[3] - vec_base[2], ord_received,
             ord_base[3] - ord_base[2]);
    phase = 3;
    ctx_received = 0;
    vec_received = 0;
    ord_received = 0;
    first_chan_edge = 0;
    first_rx_edge = 0;
    released = 1'b0;
    chan_tvalid <= 1'b0;
    rx_tvalid <= 1'b0;

    // both inputs offered through the release, and a read set up at E0
    repeat (RESET_CYCLES) @(posedge clk);
    abort = 1'b0;
    fork
      send_channel(3, 1'b1);
      send_receive(3, 1'b1);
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

    $display("payload unknown with TVALID low at %0d sampled edges, the last at edge %0d", idle_unknown,
             idle_unknown_edge);
    $display("prdata unknown at %0d sampled edges", prdata_unknown);
    checks += beats_checked;
    $display("gate-level test seed %0d: %0d beats checked, %0d checks, %0d errors, %0d cycles", seed, beats_checked,
             checks, errors, edge_index);
    if (errors != 0) $error("gate-level test failed");
    $finish;
  end

endmodule
