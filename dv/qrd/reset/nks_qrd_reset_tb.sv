module nks_qrd_reset_tb;

  localparam int PERIOD = 10;
  localparam int STOPPED_PERIODS = 3;
  localparam int IDLE_EDGES = 20;
  localparam int QUIET_EDGES = 100;
  localparam int PHASES = 4;
  localparam int MAX_ITEMS = 4096;
  localparam int WATCHDOG_EDGES = 5000;
  localparam int APB_WAIT_LIMIT = 4;
  localparam int READY_PERCENT = 70;
  localparam int FOCUS_EDGES = 16;

  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_CTRL = 12'h008;
  localparam logic [11:0] REG_STATUS = 12'h00C;
  localparam logic [11:0] REG_LLR_FRAC = 12'h018;

  typedef enum int {
    STOP_NONE,
    STOP_CTX,
    STOP_VEC,
    STOP_ORD
  } stop_t;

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

  // stimulus and expected beats of every phase, phase p from index first[p]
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
  int chan_first[PHASES+2];
  int rx_first[PHASES+2];
  int ctx_first[PHASES+2];
  int vec_first[PHASES+2];
  int ord_first[PHASES+2];

  int errors = 0;
  int checks = 0;
  int beats_checked = 0;
  int rising_edges = 0;
  int since_release = 0;
  int watch_edges = 0;
  int resets = 0;

  int phase = 0;
  stop_t stop_on = STOP_NONE;
  int ctx_seen = 0;
  int vec_seen = 0;
  int ord_seen = 0;
  int packets_seen = 0;

  task automatic fail(string what);
    errors++;
    $error("edge %0d (E0 + %0d): %s", rising_edges, since_release - 1, what);
  endtask

  // clock
  // A stop request ends the high phase one unit after the edge, so that rst_n can fall with the clock low.
  bit clock_running = 1'b0;
  bit clock_stop = 1'b0;

  always begin
    wait (clock_running);
    #(PERIOD / 2);
    rising_edges++;
    clk = 1'b1;
    #1;
    if (clock_stop) begin
      clk = 1'b0;
      clock_running = 1'b0;
      clock_stop = 1'b0;
    end else begin
      #(PERIOD / 2 - 1) clk = 1'b0;
    end
  end

  // stimulus files
  task automatic open_file(string path, output int file);
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot read %s", path);
  endtask

  task automatic close_file(int file, string path, ref int first[PHASES+2]);
    if (!$feof(file)) $fatal(1, "%s has a line that cannot be read", path);
    $fclose(file);
    for (int p = 1; p <= PHASES; p++) begin
      if (first[p+1] == 0) $fatal(1, "%s has nothing for phase %0d", path, p);
      first[p+1] += first[p];
    end
  endtask

  task automatic count_item(int p, int index, string path, ref int first[PHASES+2]);
    if (p < 1 || p > PHASES) $fatal(1, "%s names phase %0d", path, p);
    if (p < PHASES && first[p+2] != 0) $fatal(1, "%s is not in phase order", path);
    if (index >= MAX_ITEMS) $fatal(1, "%s holds more than %0d lines", path, MAX_ITEMS);
    first[p+1]++;
  endtask

  task automatic load(string dir);
    int file;
    int p;
    int last;
    int tag;
    int index;
    logic [255:0] data;
    string path;

    path = {dir, "/channel.txt"};
    open_file(path, file);
    index = 0;
    while ($fscanf(file, "%d %d %h\n", p, last, data) == 3) begin
      count_item(p, index, path, chan_first);
      chan_last[index] = last[0];
      chan_data[index] = data[63:0];
      index++;
    end
    close_file(file, path, chan_first);

    path = {dir, "/receive.txt"};
    open_file(path, file);
    index = 0;
    while ($fscanf(file, "%d %d %h %h\n", p, last, tag, data) == 4) begin
      count_item(p, index, path, rx_first);
      rx_last[index] = last[0];
      rx_tag[index] = tag[7:0];
      rx_data[index] = data;
      index++;
    end
    close_file(file, path, rx_first);

    path = {dir, "/expected_ctx.txt"};
    open_file(path, file);
    index = 0;
    while ($fscanf(file, "%d %d %h\n", p, last, data) == 3) begin
      count_item(p, index, path, ctx_first);
      exp_ctx_last[index] = last[0];
      exp_ctx_data[index] = data[63:0];
      index++;
    end
    close_file(file, path, ctx_first);

    path = {dir, "/expected_vec.txt"};
    open_file(path, file);
    index = 0;
    while ($fscanf(file, "%d %d %h %h\n", p, last, tag, data) == 4) begin
      count_item(p, index, path, vec_first);
      exp_vec_last[index] = last[0];
      exp_vec_tag[index] = tag[7:0];
      exp_vec_data[index] = data[127:0];
      index++;
    end
    close_file(file, path, vec_first);

    path = {dir, "/expected_ord.txt"};
    open_file(path, file);
    index = 0;
    while ($fscanf(file, "%d %h\n", p, data) == 2) begin
      count_item(p, index, path, ord_first);
      exp_ord_data[index] = data[15:0];
      index++;
    end
    close_file(file, path, ord_first);

    if (vec_first[PHASES+1] != rx_first[PHASES+1]) begin
      $fatal(1, "%s: %0d vectors sent, %0d expected", dir, rx_first[PHASES+1], vec_first[PHASES+1]);
    end
  endtask

  // output beats against the model, sampled at the edge that takes them
  task automatic take_ctx();
    int index;
    index = ctx_first[phase] + ctx_seen;
    beats_checked++;
    if (phase == 0 || index >= ctx_first[phase+1]) begin
      fail($sformatf("context beat %h with no beat expected", ctx_tdata));
    end else begin
      if (ctx_tdata !== exp_ctx_data[index] || ctx_tlast !== exp_ctx_last[index]) begin
        fail($sformatf("phase %0d context beat %0d: got %h %b, expected %h %b", phase, ctx_seen, ctx_tdata, ctx_tlast,
                       exp_ctx_data[index], exp_ctx_last[index]));
      end
      if (exp_ctx_last[index]) packets_seen++;
      if (stop_on == STOP_CTX && index == ctx_first[phase+1] - 1) clock_stop = 1'b1;
    end
    ctx_seen++;
  endtask

  task automatic take_vec();
    int index;
    index = vec_first[phase] + vec_seen;
    beats_checked++;
    if (phase == 0 || index >= vec_first[phase+1]) begin
      fail($sformatf("vector beat %h with no beat expected", vec_tdata));
    end else begin
      if (vec_tdata !== exp_vec_data[index] || vec_tuser !== exp_vec_tag[index]
          || vec_tlast !== exp_vec_last[index]) begin
        fail($sformatf("phase %0d vector %0d: got %h %h %b, expected %h %h %b", phase, vec_seen, vec_tdata, vec_tuser,
                       vec_tlast, exp_vec_data[index], exp_vec_tag[index], exp_vec_last[index]));
      end
      if (stop_on == STOP_VEC && index == vec_first[phase+1] - 1) clock_stop = 1'b1;
    end
    vec_seen++;
  endtask

  task automatic take_ord();
    int index;
    index = ord_first[phase] + ord_seen;
    beats_checked++;
    if (phase == 0 || index >= ord_first[phase+1]) begin
      fail($sformatf("order beat %h with no beat expected", ord_tdata));
    end else begin
      if (ord_tdata !== exp_ord_data[index]) begin
        fail($sformatf("phase %0d order beat %0d: got %h, expected %h", phase, ord_seen, ord_tdata,
                       exp_ord_data[index]));
      end
      if (stop_on == STOP_ORD && index == ord_first[phase+1] - 1) clock_stop = 1'b1;
    end
    ord_seen++;
  endtask

  function automatic bit phase_done();
    return ctx_seen == ctx_first[phase+1] - ctx_first[phase] && vec_seen == vec_first[phase+1] - vec_first[phase]
        && ord_seen == ord_first[phase+1] - ord_first[phase];
  endfunction

  function automatic bit final_next();
    case (stop_on)
      STOP_CTX: return ctx_seen == ctx_first[phase+1] - ctx_first[phase] - 1;
      STOP_VEC: return vec_seen == vec_first[phase+1] - vec_first[phase] - 1;
      STOP_ORD: return ord_seen == ord_first[phase+1] - ord_first[phase] - 1;
      default: return 1'b0;
    endcase
  endfunction

  // The last beat of the stopping output is held back until it is valid. The inputs then start no new beat, and
  // once they are idle, or after FOCUS_EDGES, only that beat is made ready, so that it is the only output transfer
  // at the edge before the reset. A vector can wait for the held context beat, so the inputs may still offer one.
  bit hold_inputs = 1'b0;
  int focus = 0;
  int focus_edges = 0;
  logic [1:0] inputs_at_stop = '0;

  // monitor, reading the values from before the edge
  always @(posedge clk) begin
    logic [2:0] ready;
    logic [2:0] target;
    logic [2:0] valid;
    logic [2:0] taken;
    logic [1:0] offered;
    logic [1:0] accepted;

    ready = {$urandom_range(99) < READY_PERCENT, $urandom_range(99) < READY_PERCENT,
             $urandom_range(99) < READY_PERCENT};
    valid = {ord_tvalid === 1'b1, vec_tvalid === 1'b1, ctx_tvalid === 1'b1};
    taken = valid & {ord_tready, vec_tready, ctx_tready};
    target = stop_on == STOP_CTX ? 3'b001 : stop_on == STOP_VEC ? 3'b010 : stop_on == STOP_ORD ? 3'b100 : 3'b000;
    offered = {rx_tvalid === 1'b1, chan_tvalid === 1'b1};
    accepted = offered & {rx_tready === 1'b1, chan_tready === 1'b1};
    if (rst_n) begin
      since_release++;
      watch_edges++;
      if (watch_edges > WATCHDOG_EDGES) begin
        $fatal(1, "watchdog: %0d edges in phase %0d with %0d context, %0d vector and %0d order beats taken",
               WATCHDOG_EDGES, phase, ctx_seen, vec_seen, ord_seen);
      end

      checks++;
      if (since_release == 1 && pready !== 1'b0) fail($sformatf("pready is %b at E0", pready));
      if (since_release > 1 && pready !== 1'b1) fail($sformatf("pready is %b after E0", pready));

      if (taken[0]) take_ctx();
      if (taken[1]) take_vec();
      if (taken[2]) take_ord();
      if (clock_stop) inputs_at_stop = accepted;

      if (final_next()) begin
        ready = ready & ~target;
        if (focus == 0 && (valid & ~taken & target) != '0) begin
          focus = 1;
          focus_edges = 0;
          hold_inputs <= 1'b1;
        end else if (focus == 1) begin
          focus_edges++;
          if ((offered & ~accepted) == '0 || focus_edges >= FOCUS_EDGES) focus = 2;
        end
        if (focus == 2) ready = target;
      end
    end
    ctx_tready <= ready[0];
    vec_tready <= ready[1];
    ord_tready <= ready[2];
  end

  // inputs, offered without gaps
  task automatic send_channel(int p);
    for (int index = chan_first[p]; index < chan_first[p+1]; index++) begin
      chan_tdata <= chan_data[index];
      chan_tlast <= chan_last[index];
      chan_tvalid <= !hold_inputs;
      @(posedge clk);
      while (chan_tvalid !== 1'b1 || chan_tready !== 1'b1) begin
        if (chan_tvalid !== 1'b1) chan_tvalid <= !hold_inputs;
        @(posedge clk);
      end
    end
    chan_tvalid <= 1'b0;
  endtask

  task automatic send_receive(int p);
    for (int index = rx_first[p]; index < rx_first[p+1]; index++) begin
      rx_tdata <= rx_data[index];
      rx_tuser <= rx_tag[index];
      rx_tlast <= rx_last[index];
      rx_tvalid <= !hold_inputs;
      @(posedge clk);
      while (rx_tvalid !== 1'b1 || rx_tready !== 1'b1) begin
        if (rx_tvalid !== 1'b1) rx_tvalid <= !hold_inputs;
        @(posedge clk);
      end
    end
    rx_tvalid <= 1'b0;
  endtask

  // one phase of traffic, ended by the handshake that stops the clock or by its last beat
  task automatic run_phase(int p, stop_t stop);
    phase = p;
    stop_on = stop;
    ctx_seen = 0;
    vec_seen = 0;
    ord_seen = 0;
    packets_seen = 0;
    watch_edges = 0;
    focus = 0;
    hold_inputs = 1'b0;
    inputs_at_stop = '0;
    fork
      send_channel(p);
      send_receive(p);
    join_none
    if (stop == STOP_NONE) begin
      wait (phase_done());
      repeat (QUIET_EDGES) @(posedge clk);
    end else begin
      wait (!clock_running);
    end
    disable fork;
    chan_tvalid <= 1'b0;
    rx_tvalid <= 1'b0;

    $display("phase %0d: %s at edge %0d, time %0t, with %0d of %0d context beats (%0d packets), %0d of %0d vectors",
             p, stop == STOP_NONE ? "drained" : "clock stopped", rising_edges, $time, ctx_seen,
             ctx_first[p+1] - ctx_first[p], packets_seen, vec_seen, vec_first[p+1] - vec_first[p]);
    $display("phase %0d: %0d of %0d order beats, input transfers at the last edge: channel %b, receive %b", p,
             ord_seen, ord_first[p+1] - ord_first[p], inputs_at_stop[0], inputs_at_stop[1]);
    checks++;
    if (packets_seen == 0) fail($sformatf("phase %0d: no whole context packet before it ended", p));
    if (stop == STOP_NONE && !phase_done()) fail($sformatf("phase %0d: beats missing", p));
  endtask

  task automatic check_quiet(string name, string when);
    checks++;
    if ({chan_tready, rx_tready, ctx_tvalid, vec_tvalid, ord_tvalid, pready} !== 6'b0) begin
      fail($sformatf("%s, %s: chan_tready %b rx_tready %b ctx_tvalid %b vec_tvalid %b ord_tvalid %b pready %b", name,
                     when, chan_tready, rx_tready, ctx_tvalid, vec_tvalid, ord_tvalid, pready));
    end
  endtask

  // Reset with the clock stopped low, released with the clock low, then a read whose setup phase is at E0.
  task automatic stopped_reset(string name, logic [11:0] addr, logic [31:0] value);
    int waits;
    time e0_time;
    int e0_edge;

    if (clock_running || clk !== 1'b0) $fatal(1, "%s: the clock is not stopped", name);
    rst_n = 1'b0;
    phase = 0;
    resets++;
    #1 check_quiet(name, "after rst_n fell");
    #(STOPPED_PERIODS * PERIOD - 1) check_quiet(name, "before the release");
    rst_n = 1'b1;
    since_release = 0;
    watch_edges = 0;

    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= 1'b0;
    paddr <= addr;
    clock_running = 1'b1;
    @(posedge clk);
    e0_time = $time;
    e0_edge = rising_edges;
    penable <= 1'b1;
    waits = 0;
    do begin
      @(posedge clk);
      waits++;
    end while (pready !== 1'b1 && waits < APB_WAIT_LIMIT);
    checks++;
    if (pready !== 1'b1) begin
      fail($sformatf("%s: the read of %h set up at E0 did not complete", name, addr));
    end else if (prdata !== value || pslverr !== 1'b0) begin
      fail($sformatf("%s: the read of %h set up at E0 gave %h pslverr %b, expected %h", name, addr, prdata, pslverr,
                     value));
    end
    psel <= 1'b0;
    penable <= 1'b0;
    $display("%s: E0 at edge %0d, time %0t, read of %h completed at E0 + %0d", name, e0_edge, e0_time, addr, waits);
  endtask

  initial begin
    string dir;

    if (!$value$plusargs("vectors=%s", dir)) $fatal(1, "+vectors=DIR is missing");
    load(dir);

    // rst_n starts high and falls at time zero, once every process waits on its edge
    #0;
    stopped_reset("power-up", REG_ID, 32'h4E51_0102);

    repeat (IDLE_EDGES - 1) @(posedge clk);
    clock_stop = 1'b1;
    wait (!clock_running);
    #1 stopped_reset("reset after idle edges", REG_STATUS, 32'h0010_400C);

    run_phase(1, STOP_CTX);
    #1 stopped_reset("reset after a context TLAST beat", REG_CTRL, 32'h0000_0001);

    run_phase(2, STOP_VEC);
    #1 stopped_reset("reset after a vector beat", REG_LLR_FRAC, 32'h0000_0002);

    run_phase(3, STOP_ORD);
    #1 stopped_reset("reset after an order beat", REG_ID, 32'h4E51_0102);

    run_phase(4, STOP_NONE);

    $display("reset event test: %0d resets, %0d beats checked, %0d checks, %0d errors", resets, beats_checked,
             checks + beats_checked, errors);
    if (errors != 0) $fatal(1, "reset event test failed");
    $finish;
  end

endmodule
