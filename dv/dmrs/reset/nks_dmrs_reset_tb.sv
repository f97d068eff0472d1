module nks_dmrs_reset_tb;

  localparam int HALF_PERIOD = 5;
  localparam int RESET_HALF = 15;
  localparam int MAX_BEATS = 4096;
  localparam int IDLE_EDGES = 20;
  localparam int QUIET_EDGES = 64;
  localparam int APB_WAIT_LIMIT = 4;
  localparam int ACCESS_EDGE_LIMIT = 16;
  localparam int VALID_PERCENT = 70;
  localparam int READY_PERCENT = 70;
  localparam int STOP_PACKET = 3;
  localparam int STOP_REPORT = 2;
  localparam logic [11:0] ID_ADDR = 12'h000;
  localparam logic [31:0] ID_VALUE = 32'h4E44_0102;

  typedef enum {
    APB_IDLE,
    APB_SETUP,
    APB_ACCESS
  } apb_e;

  typedef enum {
    STOP_NONE,
    STOP_ON_CHANNEL,
    STOP_ON_REPORT
  } stop_e;

  logic clk = 1'b0;
  logic rst_n;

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

  logic job_tvalid = 1'b0;
  logic job_tready;
  logic [63:0] job_tdata = '0;
  logic job_tlast = 1'b0;

  logic smp_tvalid = 1'b0;
  logic smp_tready;
  logic [255:0] smp_tdata = '0;
  logic [7:0] smp_tuser = '0;
  logic smp_tlast = 1'b0;

  logic chan_tvalid;
  logic chan_tready = 1'b0;
  logic [63:0] chan_tdata;
  logic chan_tlast;

  logic rep_tvalid;
  logic rep_tready = 1'b0;
  logic [63:0] rep_tdata;
  logic rep_tlast;

  logic irq;

  nks_dmrs_top u_dut (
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
      .job_tvalid(job_tvalid),
      .job_tready(job_tready),
      .job_tdata(job_tdata),
      .job_tlast(job_tlast),
      .smp_tvalid(smp_tvalid),
      .smp_tready(smp_tready),
      .smp_tdata(smp_tdata),
      .smp_tuser(smp_tuser),
      .smp_tlast(smp_tlast),
      .chan_tvalid(chan_tvalid),
      .chan_tready(chan_tready),
      .chan_tdata(chan_tdata),
      .chan_tlast(chan_tlast),
      .rep_tvalid(rep_tvalid),
      .rep_tready(rep_tready),
      .rep_tdata(rep_tdata),
      .rep_tlast(rep_tlast),
      .irq(irq)
  );

  // stimulus and expected beats written by the model
  logic [63:0] job_data[MAX_BEATS];
  logic job_last[MAX_BEATS];
  int sample_after[MAX_BEATS];
  logic [255:0] sample_data[MAX_BEATS];
  logic [7:0] sample_tag[MAX_BEATS];
  logic sample_last[MAX_BEATS];
  logic [63:0] exp_chan_data[MAX_BEATS];
  logic exp_chan_last[MAX_BEATS];
  logic [63:0] exp_rep_data[MAX_BEATS];
  logic exp_rep_last[MAX_BEATS];
  int job_total;
  int sample_total;
  int chan_total;
  int rep_total;

  int errors = 0;
  int checks = 0;
  int edges = 0;
  int resets = 0;
  int e0_edge = 0;
  string reset_label;

  // streams since their last restart
  bit traffic = 1'b0;
  int job_sent;
  int sample_sent;
  int chan_seen;
  int rep_seen;
  int chan_packets;
  int rep_packets;
  int chan_checked = 0;
  int rep_checked = 0;

  // handshakes at the coming edge
  bit job_take;
  bit sample_take;

  apb_e apb_state = APB_IDLE;
  int apb_waits;
  int accesses_done = 0;

  stop_e stop_on = STOP_NONE;
  bit stop_after_edge = 1'b0;

  function automatic void check(bit condition, string what);
    checks++;
    if (!condition) begin
      errors++;
      $error("%s", what);
    end
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  // file loading
  function automatic int open_file(string path);
    int file;
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot read %s", path);
    return file;
  endfunction

  function automatic int load_beats(string path, ref logic [63:0] data[MAX_BEATS], ref logic last[MAX_BEATS]);
    int file;
    int count;
    int flag;
    logic [63:0] word;
    file = open_file(path);
    count = 0;
    while ($fscanf(file, "%d %h", flag, word) == 2) begin
      if (count == MAX_BEATS) $fatal(1, "%s holds more than %0d beats", path, MAX_BEATS);
      data[count] = word;
      last[count] = flag[0];
      count++;
    end
    if (!$feof(file)) $fatal(1, "%s has an unreadable line after beat %0d", path, count);
    $fclose(file);
    if (count == 0) $fatal(1, "%s holds no beat", path);
    return count;
  endfunction

  function automatic void load_samples(string path);
    int file;
    int after;
    int flag;
    logic [7:0] tag;
    logic [255:0] data;
    file = open_file(path);
    sample_total = 0;
    while ($fscanf(file, "%d %d %h %h", after, flag, tag, data) == 4) begin
      if (sample_total == MAX_BEATS) $fatal(1, "%s holds more than %0d beats", path, MAX_BEATS);
      sample_after[sample_total] = after;
      sample_last[sample_total] = flag[0];
      sample_tag[sample_total] = tag;
      sample_data[sample_total] = data;
      sample_total++;
    end
    if (!$feof(file)) $fatal(1, "%s has an unreadable line after beat %0d", path, sample_total);
    $fclose(file);
    if (sample_total == 0) $fatal(1, "%s holds no beat", path);
  endfunction

  // ports before each edge, with the clock low
  task automatic sample_ports();
    int next_edge;
    next_edge = edges + 1;

    check(!$isunknown({job_tready, smp_tready, chan_tvalid, rep_tvalid, pready}),
          $sformatf("unknown control output before edge %0d", next_edge));
    if (next_edge == e0_edge) begin
      check(pready === 1'b0, $sformatf("%s: pready is %b at E0", reset_label, pready));
      check(!(job_tvalid && job_tready === 1'b1), $sformatf("%s: job beat taken at E0", reset_label));
      check(!(smp_tvalid && smp_tready === 1'b1), $sformatf("%s: sample beat taken at E0", reset_label));
    end else begin
      check(pready === 1'b1, $sformatf("%s: pready is %b at edge E0+%0d", reset_label, pready, next_edge - e0_edge));
    end

    job_take = job_tvalid && job_tready === 1'b1;
    sample_take = smp_tvalid && smp_tready === 1'b1;

    if (chan_tvalid === 1'b1 && chan_tready) begin
      if (chan_seen >= chan_total) begin
        check(1'b0, $sformatf("channel beat beyond the %0d expected at edge %0d", chan_total, next_edge));
      end else begin
        chan_checked++;
        check(chan_tdata === exp_chan_data[chan_seen] && chan_tlast === exp_chan_last[chan_seen],
              $sformatf("channel beat %0d: got %h %b, expected %h %b", chan_seen, chan_tdata, chan_tlast,
                        exp_chan_data[chan_seen], exp_chan_last[chan_seen]));
      end
      chan_seen++;
      if (chan_tlast === 1'b1) begin
        chan_packets++;
        if (stop_on == STOP_ON_CHANNEL && chan_packets == STOP_PACKET) stop_after_edge = 1'b1;
      end
    end

    if (rep_tvalid === 1'b1 && rep_tready) begin
      if (rep_seen >= rep_total) begin
        check(1'b0, $sformatf("report beat beyond the %0d expected at edge %0d", rep_total, next_edge));
      end else begin
        rep_checked++;
        check(rep_tdata === exp_rep_data[rep_seen] && rep_tlast === exp_rep_last[rep_seen],
              $sformatf("report beat %0d: got %h %b, expected %h %b", rep_seen, rep_tdata, rep_tlast,
                        exp_rep_data[rep_seen], exp_rep_last[rep_seen]));
      end
      rep_seen++;
      if (rep_tlast === 1'b1) begin
        rep_packets++;
        if (stop_on == STOP_ON_REPORT && rep_packets == STOP_REPORT) stop_after_edge = 1'b1;
      end
    end

    if (apb_state == APB_ACCESS) begin
      if (pready === 1'b1) begin
        check(prdata === ID_VALUE && pslverr === 1'b0,
              $sformatf("%s: ID read gave %h pslverr %b, expected %h pslverr 0", reset_label, prdata, pslverr,
                        ID_VALUE));
        check(apb_waits == 0, $sformatf("%s: ID read set up at E0 took %0d wait states", reset_label, apb_waits));
        accesses_done++;
      end else begin
        apb_waits++;
      end
    end
  endtask

  // inputs, one time unit after the edge
  task automatic drive_inputs();
    bit offer;

    if (job_take) job_sent++;
    if (job_take || !job_tvalid) begin
      if (traffic && job_sent < job_total && chance(VALID_PERCENT)) begin
        job_tvalid = 1'b1;
        job_tdata  = job_data[job_sent];
        job_tlast  = job_last[job_sent];
      end else begin
        job_tvalid = 1'b0;
        job_tdata  = {$urandom, $urandom};
        job_tlast  = 1'($urandom);
      end
    end

    // a sample beat waits for the job beats that precede it to transfer at an earlier edge
    if (sample_take) sample_sent++;
    if (sample_take || !smp_tvalid) begin
      offer = traffic && sample_sent < sample_total && job_sent >= sample_after[sample_sent];
      if (offer && chance(VALID_PERCENT)) begin
        smp_tvalid = 1'b1;
        smp_tdata  = sample_data[sample_sent];
        smp_tuser  = sample_tag[sample_sent];
        smp_tlast  = sample_last[sample_sent];
      end else begin
        smp_tvalid = 1'b0;
        smp_tdata  = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
        smp_tuser  = 8'($urandom);
        smp_tlast  = 1'($urandom);
      end
    end

    chan_tready = chance(READY_PERCENT);
    rep_tready  = chance(READY_PERCENT);

    unique case (apb_state)
      APB_SETUP: begin
        penable   = 1'b1;
        apb_state = APB_ACCESS;
      end
      APB_ACCESS: begin
        if (pready === 1'b1 || apb_waits > APB_WAIT_LIMIT) begin
          psel = 1'b0;
          penable = 1'b0;
          apb_state = APB_IDLE;
        end
      end
      default: ;
    endcase
  endtask

  // one period, entered and left with the clock low
  task automatic cycle();
    #1;
    sample_ports();
    #2 clk = 1'b1;
    edges++;
    if (edges == e0_edge) $display("%s: E0 at %t, edge %0d", reset_label, $time, edges);
    #1 drive_inputs();
    #(HALF_PERIOD - 1) clk = 1'b0;
    #2;
  endtask

  task automatic finish_run();
    $display("nks_dmrs reset test: %0d resets, %0d channel and %0d report beats checked, %0d checks, %0d errors",
             resets, chan_checked, rep_checked, checks, errors);
    if (errors != 0) $fatal(1, "nks_dmrs reset test failed");
    $finish;
  endtask

  task automatic watchdog(string what);
    check(1'b0, $sformatf("watchdog: %s at edge %0d", what, edges));
    finish_run();
  endtask

  function automatic void restart_streams();
    job_sent = 0;
    sample_sent = 0;
    chan_seen = 0;
    rep_seen = 0;
    chan_packets = 0;
    rep_packets = 0;
  endfunction

  task automatic check_reset_levels();
    check({job_tready, smp_tready, chan_tvalid, rep_tvalid, pready} === 5'b0,
          $sformatf("%s: job_tready %b smp_tready %b chan_tvalid %b rep_tvalid %b pready %b in reset", reset_label,
                    job_tready, smp_tready, chan_tvalid, rep_tvalid, pready));
  endtask

  // rst_n rises with the clock low, an ID read is set up for E0 and the job stream may offer its first beat
  task automatic release_reset(bit offer);
    rst_n = 1'b1;
    resets++;
    e0_edge = edges + 1;
    restart_streams();
    traffic = offer;
    if (offer) begin
      job_tvalid = 1'b1;
      job_tdata  = job_data[0];
      job_tlast  = job_last[0];
    end
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = ID_ADDR;
    pwdata = $urandom;
    pstrb = 4'h0;
    pprot = 3'($urandom);
    apb_state = APB_SETUP;
    apb_waits = 0;
  endtask

  // entered two time units after a falling edge; no rising edge comes until E0
  task automatic stopped_reset(string label, bit offer);
    reset_label = label;
    rst_n = 1'b0;
    traffic = 1'b0;
    job_tvalid = 1'b0;
    smp_tvalid = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    apb_state = APB_IDLE;
    #RESET_HALF check_reset_levels();
    #RESET_HALF release_reset(offer);
  endtask

  task automatic finish_access();
    int done;
    done = accesses_done;
    for (int edge_count = 0; accesses_done == done; edge_count++) begin
      if (edge_count == ACCESS_EDGE_LIMIT) watchdog($sformatf("%s: the ID read did not complete", reset_label));
      cycle();
    end
  endtask

  task automatic traffic_until_stop(stop_e kind, int limit);
    restart_streams();
    traffic = 1'b1;
    stop_on = kind;
    stop_after_edge = 1'b0;
    for (int edge_count = 0; !stop_after_edge; edge_count++) begin
      if (edge_count == limit) watchdog("no output beat with TLAST to reset after");
      cycle();
    end
    stop_on = STOP_NONE;
    $display("traffic cut after %0d channel and %0d report beats", chan_seen, rep_seen);
  endtask

  task automatic traffic_to_end(int limit);
    traffic = 1'b1;
    for (int edge_count = 0; chan_seen < chan_total || rep_seen < rep_total; edge_count++) begin
      if (edge_count == limit) begin
        watchdog($sformatf("%s: %0d of %0d channel and %0d of %0d report beats", reset_label, chan_seen, chan_total,
                           rep_seen, rep_total));
      end
      cycle();
    end
    repeat (QUIET_EDGES) cycle();
    traffic = 1'b0;
    check(accesses_done == resets, $sformatf("%s: the ID read did not complete", reset_label));
    $display("%s: traffic after the reset gave %0d channel and %0d report beats", reset_label, chan_seen, rep_seen);
  endtask

  initial begin
    string dir;
    int limit;

    $timeformat(-9, 0, " ns", 0);
    if (!$value$plusargs("vectors=%s", dir)) $fatal(1, "+vectors=DIR is missing");
    job_total = load_beats({dir, "/job.txt"}, job_data, job_last);
    load_samples({dir, "/sample.txt"});
    chan_total = load_beats({dir, "/expected_chan.txt"}, exp_chan_data, exp_chan_last);
    rep_total = load_beats({dir, "/expected_rep.txt"}, exp_rep_data, exp_rep_last);
    limit = 50 * sample_total + 2000;
    $display("%0d job, %0d sample, %0d channel and %0d report beats", job_total, sample_total, chan_total, rep_total);

    // power-up: rst_n is shown high at time zero so that its fall reaches the registers
    reset_label = "power-up";
    rst_n = 1'b1;
    #0 rst_n = 1'b0;
    #RESET_HALF check_reset_levels();
    #(RESET_HALF - 3) release_reset(1'b0);
    finish_access();

    // idle edges, then a reset with no traffic since the last one
    repeat (IDLE_EDGES) cycle();
    stopped_reset("reset after idle edges", 1'b0);
    finish_access();

    // the last edge before the reset takes the last beat of a channel packet
    traffic_until_stop(STOP_ON_CHANNEL, limit);
    stopped_reset("reset after a channel packet", 1'b1);
    traffic_to_end(limit);

    // the last edge before the reset takes the last beat of a report
    traffic_until_stop(STOP_ON_REPORT, limit);
    stopped_reset("reset after a report", 1'b1);
    traffic_to_end(limit);

    finish_run();
  end

endmodule
