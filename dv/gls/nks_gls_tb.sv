`timescale 1ns / 1ps

module nks_gls_tb;

  localparam int RESET_CYCLES = 8;
  localparam int QUIET_CYCLES = 32;
  localparam int CYCLE_LIMIT = 40000;
  localparam int MAX_ITEMS = 4096;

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

  // stimulus and expected beats from the reference model
  logic [63:0] ctx_data[MAX_ITEMS];
  logic ctx_last[MAX_ITEMS];
  logic [127:0] vec_data[MAX_ITEMS];
  logic [7:0] vec_tag[MAX_ITEMS];
  logic vec_last[MAX_ITEMS];
  logic [255:0] exp_data[MAX_ITEMS];
  logic [47:0] exp_user[MAX_ITEMS];
  logic exp_last[MAX_ITEMS];
  logic [11:0] reg_addr[16];
  logic [31:0] reg_data[16];
  logic reg_error[16];
  int ctx_count = 0;
  int vec_count = 0;
  int exp_count = 0;
  int reg_count = 0;

  int errors = 0;
  int checks = 0;
  int received = 0;
  int cycle = 0;

  real ctx_valid_rate = 0.7;
  real vec_valid_rate = 0.8;
  real llr_ready_rate = 0.6;

  function automatic bit chance(real rate);
    return real'($urandom_range(999)) < rate * 1000.0;
  endfunction

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $error("cycle %0d: %s", cycle, what);
  endtask

  task automatic load(string dir);
    int file;
    int last;
    int tag;
    logic [255:0] data;
    logic [47:0] user;
    int error_flag;

    file = $fopen({dir, "/contexts.txt"}, "r");
    if (file == 0) $fatal(1, "cannot read %s/contexts.txt", dir);
    while ($fscanf(file, "%d %h", last, data) == 2) begin
      ctx_last[ctx_count] = last[0];
      ctx_data[ctx_count] = data[63:0];
      ctx_count++;
    end
    $fclose(file);

    file = $fopen({dir, "/vectors.txt"}, "r");
    if (file == 0) $fatal(1, "cannot read %s/vectors.txt", dir);
    while ($fscanf(file, "%d %h %h", last, tag, data) == 3) begin
      vec_last[vec_count] = last[0];
      vec_tag[vec_count] = tag[7:0];
      vec_data[vec_count] = data[127:0];
      vec_count++;
    end
    $fclose(file);

    file = $fopen({dir, "/expected.txt"}, "r");
    if (file == 0) $fatal(1, "cannot read %s/expected.txt", dir);
    while ($fscanf(file, "%h %h %d", data, user, last) == 3) begin
      exp_data[exp_count] = data;
      exp_user[exp_count] = user;
      exp_last[exp_count] = last[0];
      exp_count++;
    end
    $fclose(file);

    file = $fopen({dir, "/registers.txt"}, "r");
    if (file == 0) $fatal(1, "cannot read %s/registers.txt", dir);
    while ($fscanf(file, "%h %h %d", data, user, error_flag) == 3) begin
      reg_addr[reg_count] = data[11:0];
      reg_data[reg_count] = user[31:0];
      reg_error[reg_count] = error_flag[0];
      reg_count++;
    end
    $fclose(file);

    if (ctx_count == 0 || vec_count == 0 || exp_count != vec_count || reg_count == 0) begin
      $fatal(1, "stimulus in %s is incomplete: %0d context beats, %0d vectors, %0d expected beats, %0d registers",
             dir, ctx_count, vec_count, exp_count, reg_count);
    end
  endtask

  // port checks, sampled before each rising edge
  always @(negedge clk) begin
    if (!rst_n) begin
      checks++;
      if (ctx_tready !== 1'b0) fail($sformatf("ctx_tready is %b in reset", ctx_tready));
      if (vec_tready !== 1'b0) fail($sformatf("vec_tready is %b in reset", vec_tready));
      if (llr_tvalid !== 1'b0) fail($sformatf("llr_tvalid is %b in reset", llr_tvalid));
      if (pready !== 1'b0) fail($sformatf("pready is %b in reset", pready));
    end else begin
      checks++;
      if ($isunknown({ctx_tready, vec_tready, llr_tvalid, pready, pslverr, irq})) begin
        fail($sformatf("unknown control output: ctx_tready %b vec_tready %b llr_tvalid %b pready %b pslverr %b irq %b",
                       ctx_tready, vec_tready, llr_tvalid, pready, pslverr, irq));
      end
      if (llr_tvalid === 1'b1 && $isunknown({llr_tdata, llr_tuser, llr_tlast})) begin
        fail("unknown LLR beat under llr_tvalid");
      end
      if (pready !== 1'b1) fail($sformatf("pready is %b out of reset", pready));
    end
  end

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data, output logic error);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= 1'b0;
    paddr <= addr;
    pstrb <= '0;
    @(posedge clk);
    penable <= 1'b1;
    do @(negedge clk); while (pready !== 1'b1);
    data = prdata;
    error = pslverr;
    @(posedge clk);
    psel <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic send_contexts();
    for (int index = 0; index < ctx_count; index++) begin
      while (!chance(ctx_valid_rate)) @(posedge clk);
      ctx_tvalid <= 1'b1;
      ctx_tdata <= ctx_data[index];
      ctx_tlast <= ctx_last[index];
      do @(posedge clk); while (ctx_tready !== 1'b1);
      ctx_tvalid <= 1'b0;
      ctx_tdata <= {$urandom, $urandom};
      ctx_tlast <= 1'($urandom);
    end
    ctx_tlast <= 1'b0;
  endtask

  task automatic send_vectors();
    for (int index = 0; index < vec_count; index++) begin
      while (!chance(vec_valid_rate)) @(posedge clk);
      vec_tvalid <= 1'b1;
      vec_tdata <= vec_data[index];
      vec_tuser <= vec_tag[index];
      vec_tlast <= vec_last[index];
      do @(posedge clk); while (vec_tready !== 1'b1);
      vec_tvalid <= 1'b0;
      vec_tdata <= {$urandom, $urandom, $urandom, $urandom};
      vec_tuser <= 8'($urandom);
      vec_tlast <= 1'($urandom);
    end
    vec_tlast <= 1'b0;
  endtask

  // beats compared in order at each transfer
  always @(posedge clk) begin
    if (rst_n && llr_tvalid === 1'b1 && llr_tready) begin
      if (received >= exp_count) begin
        fail("LLR beat with no vector left to answer");
      end else if (llr_tdata !== exp_data[received] || llr_tuser !== exp_user[received]
                   || llr_tlast !== exp_last[received]) begin
        fail($sformatf("beat %0d: got %h %h %b, expected %h %h %b", received, llr_tdata, llr_tuser, llr_tlast,
                       exp_data[received], exp_user[received], exp_last[received]));
      end
      received++;
    end
  end

  always @(posedge clk) begin
    cycle++;
    if (rst_n) llr_tready <= chance(llr_ready_rate);
    if (cycle > CYCLE_LIMIT) begin
      $error("cycle limit of %0d reached with %0d of %0d beats received", CYCLE_LIMIT, received, exp_count);
      $finish;
    end
  end

  initial begin
    string dir;
    int seed;
    logic [31:0] data;
    logic error;

    if (!$value$plusargs("vectors=%s", dir)) $fatal(1, "+vectors=DIR is missing");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    load(dir);

    // reset from an unknown state
    #0.5;
    $display("LLR data before the first edge is %s", $isunknown(llr_tdata) ? "unknown" : "known");
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    rst_n <= 1'b1;

    // register reset values
    for (int index = 0; index < reg_count; index++) begin
      apb_read(reg_addr[index], data, error);
      checks++;
      if ($isunknown({data, error}) || data !== reg_data[index] || error !== reg_error[index]) begin
        fail($sformatf("register %h reads %h (pslverr %b), expected %h (pslverr %b)", reg_addr[index], data, error,
                       reg_data[index], reg_error[index]));
      end
    end
    repeat (QUIET_CYCLES) @(posedge clk);

    // traffic
    fork
      send_contexts();
      send_vectors();
    join
    wait (received == exp_count);
    repeat (QUIET_CYCLES) @(posedge clk);

    checks += received;
    $display("gate-level test seed %0d: %0d beats of %0d, %0d checks, %0d errors, %0d cycles", seed, received,
             exp_count, checks, errors, cycle);
    if (errors != 0 || received != exp_count) $error("gate-level test failed");
    $finish;
  end

endmodule
