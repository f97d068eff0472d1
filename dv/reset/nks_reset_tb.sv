module nks_reset_tb;

`ifdef NKS_BUILD_SMALL
  localparam string BUILD_NAME = "small";
  localparam int BUILD_LAYERS = 2;
`else
  localparam string BUILD_NAME = "large";
  localparam int BUILD_LAYERS = 4;
`endif
  localparam int LEVELS = 2 * BUILD_LAYERS;
  localparam int R_BEATS = (LEVELS * (LEVELS + 1) / 2 + 3) / 4;
  localparam int CONTEXT_BEATS = 2 + R_BEATS;

  localparam int HALF_PERIOD = 5;
  localparam int STOPPED_PERIODS = 3;
  localparam int WATCHDOG_EDGES = 3000;
  localparam int APB_WAIT_LIMIT = 8;

  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_STATUS = 12'h00C;
  localparam logic [31:0] ID_VALUE = 32'h4E4B0102;
  localparam logic [31:0] STATUS_RESET = 32'h0000_4008;

  // context: two 16-QAM layers, K 4, pruning off, diagonal R
  localparam logic [7:0] TAG = 8'd5;
  localparam int LAYERS = 2;
  localparam int ROWS = 2 * LAYERS;
  localparam int BITS = 2;
  localparam int K = 4;
  localparam int NVR = 1000;
  localparam int CLIP = 100;
  localparam int SHIFT = 10;
  localparam int DIAGONAL = 1000;

  // Rows 3 and 0 lie one and two LSBs past a midpoint, so their neighbours join the list at
  // metric distances of 63 and 125, and one LLR stays below the clip.
  localparam int SYMBOL[ROWS] = '{3, -1, 1, -3};
  localparam int Z[ROWS] = '{2002, -1040, 1300, -2001};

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

  // outputs as they stood just before each rising edge
  clocking ports @(posedge clk);
    input prdata, pready, pslverr, ctx_tready, vec_tready, llr_tvalid, llr_tdata, llr_tuser, llr_tlast, irq;
  endclocking

  int checks = 0;
  int errors = 0;
  int edge_index = 0;
  int after_release = -1;
  string reset_name = "power-up";

  task automatic check(bit condition, string what);
    checks++;
    if (!condition) begin
      errors++;
      $error("edge %0d: %s", edge_index, what);
    end
  endtask

  // clock and watchdog
  // Stopping takes effect one time unit into the high phase, so that rst_n can fall two units
  // after the last edge with the clock already low.
  bit clock_run = 1'b0;

  always begin
    wait (clock_run);
    edge_index++;
    if (edge_index > WATCHDOG_EDGES) begin
      $fatal(1, "watchdog: %0d edges passed, the test hangs (%0d checks, %0d errors)", WATCHDOG_EDGES, checks,
             errors);
    end
    clk = 1'b1;
    #1;
    if (clock_run) begin
      #(HALF_PERIOD - 1);
      clk = 1'b0;
      #HALF_PERIOD;
    end else begin
      clk = 1'b0;
    end
  end

  // pready after each release
  always @(ports) begin
    if (rst_n) begin
      after_release++;
      if (after_release == 0) begin
        $display("%s: E0 at edge %0d, time %0t", reset_name, edge_index, $time);
        check(ports.pready === 1'b0, $sformatf("%s: pready is %b at E0", reset_name, ports.pready));
        check(!$isunknown({ports.ctx_tready, ports.vec_tready, ports.llr_tvalid, ports.pslverr, ports.irq}),
              $sformatf("%s: a port is unknown at E0", reset_name));
      end else begin
        check(ports.pready === 1'b1, $sformatf("%s: pready is %b at edge %0d after E0", reset_name, ports.pready,
                                               after_release));
      end
    end
  end

  // expected beat from the specification
  // R is diagonal, so a path's metric is the sum of its rows' terms, and the K smallest of all
  // paths form the final list as long as the K + 1 smallest metrics differ. The Babai path is
  // then the first of them.
  localparam int PATHS = 1 << (BITS * ROWS);
  localparam int EDGE_POINT = (1 << BITS) - 1;

  logic [255:0] expected_data;
  logic [47:0] expected_user;

  function automatic int path_symbol(int path, int row);
    return 2 * ((path >> (BITS * row)) % (1 << BITS)) - EDGE_POINT;
  endfunction

  function automatic longint path_metric(int path);
    longint metric = 0;
    for (int row = 0; row < ROWS; row++) begin
      longint residual = Z[row] - DIAGONAL * path_symbol(path, row);
      metric += (residual * residual) >> 6;
    end
    return metric;
  endfunction

  function automatic logic label_bit(int symbol, int position);
    int index = (symbol + EDGE_POINT) / 2;
    logic [BITS-1:0] label = ~BITS'(index ^ (index >> 1));
    return label[BITS-1-position];
  endfunction

  function automatic void make_expected();
    int best[K+1];
    bit taken[PATHS];
    longint metric_hard;

    for (int path = 0; path < PATHS; path++) taken[path] = 1'b0;
    for (int rank = 0; rank <= K; rank++) begin
      best[rank] = -1;
      for (int path = 0; path < PATHS; path++) begin
        if (!taken[path] && (best[rank] < 0 || path_metric(path) < path_metric(best[rank]))) best[rank] = path;
      end
      taken[best[rank]] = 1'b1;
      if (rank > 0 && path_metric(best[rank]) == path_metric(best[rank-1])) begin
        $fatal(1, "stimulus: paths of rank %0d and %0d tie, so the list is not fixed", rank - 1, rank);
      end
    end
    for (int row = 0; row < ROWS; row++) begin
      if (path_symbol(best[0], row) != SYMBOL[row]) $fatal(1, "stimulus: row %0d is not nearest its symbol", row);
    end

    expected_data = '0;
    expected_user = '0;
    expected_user[39:32] = TAG;
    metric_hard = path_metric(best[0]);
    for (int layer = 0; layer < LAYERS; layer++) begin
      for (int bit_index = 0; bit_index < 2 * BITS; bit_index++) begin
        int row = 2 * layer + bit_index % 2;
        logic hard = label_bit(path_symbol(best[0], row), bit_index / 2);
        longint metric_other = -1;
        longint magnitude = CLIP;

        for (int rank = K - 1; rank > 0; rank--) begin
          if (label_bit(path_symbol(best[rank], row), bit_index / 2) != hard) metric_other = path_metric(best[rank]);
        end
        if (metric_other >= 0) begin
          magnitude = ((metric_other - metric_hard) * NVR + (1 << (SHIFT - 1))) >> SHIFT;
          if (magnitude < 1) magnitude = 1;
          if (magnitude > CLIP) magnitude = CLIP;
        end
        expected_data[8*(8*layer+bit_index)+:8] = hard ? 8'(-magnitude) : 8'(magnitude);
        expected_user[8*layer+bit_index] = hard;
      end
    end
  endfunction

  // hard bits of the transmitted symbols
  function automatic logic [31:0] sent_hard();
    logic [31:0] bits = '0;
    for (int layer = 0; layer < LAYERS; layer++) begin
      for (int bit_index = 0; bit_index < 2 * BITS; bit_index++) begin
        bits[8*layer+bit_index] = label_bit(SYMBOL[2*layer+bit_index%2], bit_index / 2);
      end
    end
    return bits;
  endfunction

  // stimulus
  logic [63:0] context_beat[CONTEXT_BEATS];

  function automatic void make_context();
    logic [15:0] entries[4*R_BEATS];
    int entry = 0;

    context_beat[0] = '0;
    context_beat[0][7:0] = TAG;
    context_beat[0][10:8] = 3'(LAYERS);
    context_beat[0][16:12] = 5'(K);
    for (int layer = 0; layer < BUILD_LAYERS; layer++) context_beat[0][20+3*layer+:3] = 3'(BITS);
    context_beat[0][47:32] = 16'(NVR);
    context_beat[0][55:48] = 8'(CLIP);
    context_beat[0][61:56] = 6'(SHIFT);
    context_beat[1] = {8{8'h40}};

    for (int index = 0; index < 4 * R_BEATS; index++) entries[index] = '0;
    for (int row = 0; row < LEVELS; row++) begin
      for (int column = row; column < LEVELS; column++) begin
        if (column == row) entries[entry] = 16'(DIAGONAL);
        entry++;
      end
    end
    for (int beat = 0; beat < R_BEATS; beat++) begin
      context_beat[2+beat] = {entries[4*beat+3], entries[4*beat+2], entries[4*beat+1], entries[4*beat]};
    end
  endfunction

  // streams, driven after an edge and sampled at the next
  task automatic send_context();
    for (int beat = 0; beat < CONTEXT_BEATS; beat++) begin
      ctx_tvalid <= 1'b1;
      ctx_tdata <= context_beat[beat];
      ctx_tlast <= beat == CONTEXT_BEATS - 1;
      do @(ports); while (ports.ctx_tready !== 1'b1);
    end
    ctx_tvalid <= 1'b0;
    ctx_tlast <= 1'b0;
  endtask

  task automatic send_vector();
    logic [127:0] data = '0;

    for (int row = 0; row < ROWS; row++) data[16*row+:16] = 16'(Z[row]);
    vec_tvalid <= 1'b1;
    vec_tdata <= data;
    vec_tuser <= TAG;
    vec_tlast <= 1'b1;
    do @(ports); while (ports.vec_tready !== 1'b1);
    vec_tvalid <= 1'b0;
    vec_tlast <= 1'b0;
  endtask

  // llr_tready rises after the edge that shows llr_tvalid and is high at exactly one edge
  task automatic take_beat(string which, output logic [255:0] data, output logic [47:0] user);
    do @(ports); while (ports.llr_tvalid !== 1'b1);
    llr_tready <= 1'b1;
    @(ports);
    llr_tready <= 1'b0;
    data = ports.llr_tdata;
    user = ports.llr_tuser;
    check(ports.llr_tvalid === 1'b1, $sformatf("%s: llr_tvalid fell before the beat was taken", which));
    check(ports.llr_tlast === 1'b1, $sformatf("%s: llr_tlast is %b", which, ports.llr_tlast));
    check(user[31:0] === sent_hard(), $sformatf("%s: hard bits %h, the sent symbols give %h", which, user[31:0],
                                                sent_hard()));
    check(data === expected_data && user === expected_user,
          $sformatf("%s: beat %h user %h, expected %h user %h", which, data, user, expected_data, expected_user));
  endtask

  task automatic traffic(string which, output logic [255:0] data, output logic [47:0] user);
    send_context();
    send_vector();
    take_beat(which, data, user);
  endtask

  // APB reads
  task automatic apb_setup(logic [11:0] address);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= 1'b0;
    paddr <= address;
  endtask

  task automatic apb_finish(logic [11:0] address, logic [31:0] expected, string which);
    int waits = 0;

    penable <= 1'b1;
    @(ports);
    while (ports.pready !== 1'b1 && waits < APB_WAIT_LIMIT) begin
      waits++;
      @(ports);
    end
    check(waits == 0, $sformatf("%s: read of %h took %0d wait states", which, address, waits));
    check(ports.prdata === expected && ports.pslverr === 1'b0,
          $sformatf("%s: read of %h gave %h pslverr %b, expected %h", which, address, ports.prdata, ports.pslverr,
                    expected));
    psel <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic read_register(logic [11:0] address, logic [31:0] expected, string which);
    apb_setup(address);
    @(ports);
    apb_finish(address, expected, which);
  endtask

  task automatic check_quiet(string which);
    check(ctx_tready === 1'b0 && vec_tready === 1'b0 && llr_tvalid === 1'b0 && pready === 1'b0,
          $sformatf("%s: in reset ctx_tready %b vec_tready %b llr_tvalid %b pready %b", which, ctx_tready,
                    vec_tready, llr_tvalid, pready));
  endtask

  // Release with the clock low and an ID read set up, then start the clock. The setup phase is
  // sampled at E0 and the access must complete at the next edge.
  task automatic release_and_read(string which, int low_before_e0);
    reset_name = which;
    after_release = -1;
    rst_n = 1'b1;
    apb_setup(REG_ID);
    #low_before_e0;
    clock_run <= 1'b1;
    @(ports);
    apb_finish(REG_ID, ID_VALUE, which);
  endtask

  // reset with the clock stopped, called in the time step of a rising edge
  task automatic stopped_clock_reset(string which);
    clock_run = 1'b0;
    #2;
    check(clk === 1'b0, $sformatf("%s: the clock is high when rst_n falls", which));
    rst_n = 1'b0;
    #1;
    check_quiet(which);
    #(2 * HALF_PERIOD * STOPPED_PERIODS - 2 - HALF_PERIOD);
    check_quiet(which);
    release_and_read(which, HALF_PERIOD);
  endtask

  logic [255:0] data_before;
  logic [47:0] user_before;
  logic [255:0] data_after;
  logic [47:0] user_after;

  initial begin
    make_context();
    make_expected();
    $display("%s build: expected beat %h user %h", BUILD_NAME, expected_data, expected_user);

    // power-up: rst_n is seen high first, then pulled low before any edge
    #0;
    rst_n = 1'b0;
    #1;
    check_quiet("power-up");
    #2;
    check_quiet("power-up");
    release_and_read("power-up", 2);
    read_register(REG_STATUS, STATUS_RESET, "power-up");

    // idle edges with no stream traffic, then a reset with the clock stopped
    repeat (20) @(ports);
    stopped_clock_reset("reset when idle");
    read_register(REG_STATUS, STATUS_RESET, "reset when idle");

    // traffic whose beat is taken at the last edge before the reset
    traffic("before the reset", data_before, user_before);
    $display("before the reset: beat taken at edge %0d", edge_index);
    stopped_clock_reset("reset after a beat");
    read_register(REG_STATUS, STATUS_RESET, "reset after a beat");

    // the same traffic again
    traffic("after the reset", data_after, user_after);
    check(data_after === data_before && user_after === user_before,
          "the beat after the reset differs from the one before");
    repeat (4) @(ports);

    $display("reset test, %s build: %0d checks, %0d errors, %0d edges", BUILD_NAME, checks, errors, edge_index);
    if (errors != 0) $fatal(1, "reset test failed");
    $finish;
  end

endmodule
