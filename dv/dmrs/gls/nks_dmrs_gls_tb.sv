`timescale 1ns / 1ps

module nks_dmrs_gls_tb;

  localparam int PHASES = 3;
  localparam int RESET_CYCLES = 8;
  localparam int QUIET_CYCLES = 256;
  localparam int MAX_JOB_BEATS = 1024;
  localparam int MAX_SAMPLE_BEATS = 16384;
  localparam int MAX_OUTPUT_BEATS = 4096;
  localparam int MAX_ACCESSES = 128;
  localparam int APB_WAIT_LIMIT = 8;
  localparam int CHANNEL_BEATS = 7;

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

  always #1.0 clk = ~clk;

  // stimulus and expected beats, phase p from index base[p]
  logic [63:0] job_data[MAX_JOB_BEATS];
  logic job_last[MAX_JOB_BEATS];
  int sample_after[MAX_SAMPLE_BEATS];
  logic [255:0] sample_data[MAX_SAMPLE_BEATS];
  logic [7:0] sample_tag[MAX_SAMPLE_BEATS];
  logic sample_last[MAX_SAMPLE_BEATS];
  logic [63:0] exp_chan_data[MAX_OUTPUT_BEATS];
  logic exp_chan_last[MAX_OUTPUT_BEATS];
  logic [63:0] exp_rep_data[MAX_OUTPUT_BEATS];
  logic exp_rep_last[MAX_OUTPUT_BEATS];
  int job_base[PHASES+2];
  int sample_base[PHASES+2];
  int chan_base[PHASES+2];
  int rep_base[PHASES+2];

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
  int first_job_edge = 0;
  int first_job_end_edge = 0;
  int first_sample_edge = 0;
  int control_unknown = 0;
  int idle_unknown = 0;
  int idle_unknown_edge = 0;
  int prdata_unknown = 0;

  // transfers of the current phase
  int phase = 1;
  int job_sent = 0;
  int sample_sent = 0;
  int chan_received = 0;
  int rep_received = 0;
  int chan_checked = 0;
  int rep_checked = 0;
  bit abort = 1'b0;

  // irq is compared from two cycles after a register write, and left free while faults arrive
  logic irq_expect = 1'b0;
  int irq_settled_edge = 0;
  bit irq_free = 1'b0;
  int irq_high = 0;

  real job_valid_rate;
  real sample_valid_rate;
  real chan_ready_rate;
  real rep_ready_rate;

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

  task automatic check_room(int count, int limit, string path);
    if (count == limit) $fatal(1, "%s reaches the limit of %0d items", path, limit);
  endtask

  task automatic load_phase(string dir, int index);
    int file;
    int last;
    int tag;
    int after;
    logic [255:0] data;
    string path;

    job_base[index+1] = job_base[index];
    path = {dir, "/job.txt"};
    open_file(path, file);
    while ($fscanf(file, "%d %h", last, data) == 2) begin
      job_last[job_base[index+1]] = last[0];
      job_data[job_base[index+1]] = data[63:0];
      job_base[index+1]++;
      check_room(job_base[index+1], MAX_JOB_BEATS, path);
    end
    $fclose(file);

    sample_base[index+1] = sample_base[index];
    path = {dir, "/sample.txt"};
    open_file(path, file);
    while ($fscanf(file, "%d %d %h %h", after, last, tag, data) == 4) begin
      sample_after[sample_base[index+1]] = after;
      sample_last[sample_base[index+1]] = last[0];
      sample_tag[sample_base[index+1]] = tag[7:0];
      sample_data[sample_base[index+1]] = data;
      sample_base[index+1]++;
      check_room(sample_base[index+1], MAX_SAMPLE_BEATS, path);
    end
    $fclose(file);

    chan_base[index+1] = chan_base[index];
    path = {dir, "/expected_chan.txt"};
    open_file(path, file);
    while ($fscanf(file, "%d %h", last, data) == 2) begin
      exp_chan_last[chan_base[index+1]] = last[0];
      exp_chan_data[chan_base[index+1]] = data[63:0];
      chan_base[index+1]++;
      check_room(chan_base[index+1], MAX_OUTPUT_BEATS, path);
    end
    $fclose(file);

    rep_base[index+1] = rep_base[index];
    path = {dir, "/expected_rep.txt"};
    open_file(path, file);
    while ($fscanf(file, "%d %h", last, data) == 2) begin
      exp_rep_last[rep_base[index+1]] = last[0];
      exp_rep_data[rep_base[index+1]] = data[63:0];
      rep_base[index+1]++;
      check_room(rep_base[index+1], MAX_OUTPUT_BEATS, path);
    end
    $fclose(file);

    if (job_base[index+1] == job_base[index] || sample_base[index+1] == sample_base[index]
        || chan_base[index+1] == chan_base[index] || rep_base[index+1] == rep_base[index]) begin
      $fatal(1, "stimulus in %s is incomplete: %0d job and %0d sample beats, %0d and %0d expected beats", dir,
             job_base[index+1] - job_base[index], sample_base[index+1] - sample_base[index],
             chan_base[index+1] - chan_base[index], rep_base[index+1] - rep_base[index]);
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
    return chan_received == chan_base[phase_index+1] - chan_base[phase_index]
        && rep_received == rep_base[phase_index+1] - rep_base[phase_index];
  endfunction

  // port checks, sampled half a cycle before each rising edge
  always @(negedge clk) begin
    int next_edge;
    int index;
    next_edge = edge_index + 1;
    checks++;
    if (!rst_n) begin
      if (job_tready !== 1'b0) fail($sformatf("job_tready is %b in reset", job_tready));
      if (smp_tready !== 1'b0) fail($sformatf("smp_tready is %b in reset", smp_tready));
      if (chan_tvalid !== 1'b0) fail($sformatf("chan_tvalid is %b in reset", chan_tvalid));
      if (rep_tvalid !== 1'b0) fail($sformatf("rep_tvalid is %b in reset", rep_tvalid));
      if (pready !== 1'b0) fail($sformatf("pready is %b in reset", pready));
      if (irq !== 1'b0) fail($sformatf("irq is %b in reset", irq));
    end else if (released) begin
      if ($isunknown({job_tready, smp_tready, chan_tvalid, chan_tlast, rep_tvalid, rep_tlast})
          || $isunknown({pready, pslverr, irq})) begin
        control_unknown++;
        fail($sformatf({"unknown: job_tready %b smp_tready %b chan_tvalid %b chan_tlast %b rep_tvalid %b ",
                        "rep_tlast %b pready %b pslverr %b irq %b"}, job_tready, smp_tready, chan_tvalid,
                       chan_tlast, rep_tvalid, rep_tlast, pready, pslverr, irq));
      end
      if ($isunknown(prdata)) prdata_unknown++;

      // payloads are only defined under TVALID, as the stream rules allow
      if (chan_tvalid === 1'b1 && $isunknown(chan_tdata)) fail("unknown channel payload under chan_tvalid");
      if (rep_tvalid === 1'b1 && $isunknown(rep_tdata)) fail("unknown report payload under rep_tvalid");
      if ((chan_tvalid !== 1'b1 && $isunknown(chan_tdata)) || (rep_tvalid !== 1'b1 && $isunknown(rep_tdata))) begin
        idle_unknown++;
        idle_unknown_edge = next_edge;
      end

      // first edge after the release
      if (next_edge == first_edge) begin
        if (pready !== 1'b0) fail("pready is high before the first edge after reset");
        if (job_tready === 1'b1 && job_tvalid) fail("job beat accepted at the first edge after reset");
        if (smp_tready === 1'b1 && smp_tvalid) fail("sample beat accepted at the first edge after reset");
        if (chan_tvalid !== 1'b0 || rep_tvalid !== 1'b0) fail("an output is valid at the first edge after reset");
      end else if (pready !== 1'b1) begin
        fail($sformatf("pready is %b after the first edge after reset", pready));
      end

      if (irq === 1'b1) irq_high++;
      if (!irq_free && next_edge >= irq_settled_edge && irq !== irq_expect) begin
        fail($sformatf("irq is %b, expected %b", irq, irq_expect));
      end

      // transfers at the coming edge
      if (job_tvalid && job_tready === 1'b1) begin
        if (first_job_edge == 0) first_job_edge = next_edge;
        if (first_job_end_edge == 0 && job_tlast) first_job_end_edge = next_edge;
        job_sent++;
      end
      if (smp_tvalid && smp_tready === 1'b1) begin
        if (first_sample_edge == 0) first_sample_edge = next_edge;
        sample_sent++;
      end
      if (chan_tvalid === 1'b1 && chan_tready) begin
        index = chan_base[phase] + chan_received;
        if (index >= chan_base[phase+1]) begin
          fail($sformatf("phase %0d: channel beat beyond the %0d expected", phase, chan_received));
        end else begin
          chan_checked++;
          if (chan_tdata !== exp_chan_data[index] || chan_tlast !== exp_chan_last[index]) begin
            fail($sformatf("phase %0d channel beat %0d (packet %0d beat %0d): got %h %b, expected %h %b", phase,
                           chan_received, chan_received / CHANNEL_BEATS,
                           chan_received % CHANNEL_BEATS, chan_tdata, chan_tlast,
                           exp_chan_data[index], exp_chan_last[index]));
          end
        end
        chan_received++;
      end
      if (rep_tvalid === 1'b1 && rep_tready) begin
        index = rep_base[phase] + rep_received;
        if (index >= rep_base[phase+1]) begin
          fail($sformatf("phase %0d: report beat beyond the %0d expected", phase, rep_received));
        end else begin
          rep_checked++;
          if (rep_tdata !== exp_rep_data[index] || rep_tlast !== exp_rep_last[index]) begin
            fail($sformatf("phase %0d report beat %0d: got %h %b, expected %h %b", phase, rep_received, rep_tdata,
                           rep_tlast, exp_rep_data[index], exp_rep_last[index]));
          end
        end
        rep_received++;
      end
    end
  end

  // output readies are drawn every cycle, also in reset
  always @(posedge clk) begin
    edge_index++;
    chan_tready <= chance(chan_ready_rate);
    rep_tready <= chance(rep_ready_rate);
    if (cycle_limit != 0 && edge_index > cycle_limit) begin
      $error("edge limit of %0d reached in phase %0d with %0d job, %0d sample, %0d channel and %0d report beats",
             cycle_limit, phase, job_sent, sample_sent, chan_received, rep_received);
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
    if (!irq_free && apb_irq[index] !== irq_expect) begin
      irq_expect = apb_irq[index];
      irq_settled_edge = edge_seen + 2;
    end
  endtask

  task automatic apb_list(int list, int first);
    for (int index = apb_base[list] + first; index < apb_base[list+1]; index++) apb_access(index, 0, 0);
  endtask

  // inputs: random idle cycles before each beat, unless the first beat is held from reset
  task automatic send_jobs(int phase_index, bit hold_first);
    for (int index = job_base[phase_index]; index < job_base[phase_index+1] && !abort; index++) begin
      if (!(hold_first && index == job_base[phase_index])) begin
        while (!chance(job_valid_rate) && !abort) @(posedge clk);
      end
      job_tvalid <= 1'b1;
      job_tdata <= job_data[index];
      job_tlast <= job_last[index];
      do @(negedge clk); while (job_tready !== 1'b1 && !abort);
      @(posedge clk);
      job_tvalid <= 1'b0;
      job_tdata <= {$urandom, $urandom};
      job_tlast <= 1'($urandom);
    end
  endtask

  // A sample beat is offered only once the job beats it depends on have transferred at an earlier edge.
  // The first beat held from reset has no job waiting, so smp_tready must hold it off on its own.
  task automatic send_samples(int phase_index, bit hold_first);
    for (int index = sample_base[phase_index]; index < sample_base[phase_index+1] && !abort; index++) begin
      if (!(hold_first && index == sample_base[phase_index])) begin
        while (job_sent < sample_after[index] && !abort) @(posedge clk);
        while (!chance(sample_valid_rate) && !abort) @(posedge clk);
      end
      smp_tvalid <= 1'b1;
      smp_tdata <= sample_data[index];
      smp_tuser <= sample_tag[index];
      smp_tlast <= sample_last[index];
      do @(negedge clk); while (smp_tready !== 1'b1 && !abort);
      @(posedge clk);
      smp_tvalid <= 1'b0;
      smp_tdata <= {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
      smp_tuser <= 8'($urandom);
      smp_tlast <= 1'($urandom);
    end
  endtask

  task automatic start_phase(int phase_index);
    phase = phase_index;
    job_sent = 0;
    sample_sent = 0;
    chan_received = 0;
    rep_received = 0;
  endtask

  task automatic drain(int phase_index);
    wait (phase_done(phase_index));
    repeat (QUIET_CYCLES) @(posedge clk);
    $display("phase %0d: %0d of %0d channel beats, %0d of %0d report beats", phase_index, chan_received,
             chan_base[phase_index+1] - chan_base[phase_index], rep_received,
             rep_base[phase_index+1] - rep_base[phase_index]);
  endtask

  task automatic check_first_transfers(string which);
    checks++;
    $display("%s: E0 at edge %0d, first job beat at %0d, first job packet ended at %0d, first sample beat at %0d",
             which, first_edge, first_job_edge, first_job_end_edge, first_sample_edge);
    if (first_job_edge <= first_edge) fail($sformatf("%s: first job beat at edge %0d", which, first_job_edge));
    if (first_sample_edge <= first_job_end_edge) begin
      fail($sformatf("%s: first sample beat at edge %0d, its job packet ended at %0d", which, first_sample_edge,
                     first_job_end_edge));
    end
  endtask

  initial begin
    string dir;
    int seed;
    int reset_after;

    if (!$value$plusargs("vectors=%s", dir)) $fatal(1, "+vectors=DIR is missing");
    if (!$value$plusargs("seed=%d", seed)) $fatal(1, "+seed=N is missing");
    void'($urandom(seed));
    job_base[1] = 0;
    sample_base[1] = 0;
    chan_base[1] = 0;
    rep_base[1] = 0;
    apb_base[0] = 0;
    for (int index = 1; index <= PHASES; index++) load_phase($sformatf("%s/phase%0d", dir, index), index);
    for (int index = 0; index <= PHASES; index++) load_accesses($sformatf("%s/apb%0d.txt", dir, index), index);
    cycle_limit = 100 * (sample_base[PHASES+1] - sample_base[1]) + 20000;
    job_valid_rate = draw_rate(0.3);
    sample_valid_rate = draw_rate(0.3);
    chan_ready_rate = draw_rate(0.2);
    rep_ready_rate = draw_rate(0.2);
    $display("seed %0d: job valid %.2f, sample valid %.2f, channel ready %.2f, report ready %.2f", seed,
             job_valid_rate, sample_valid_rate, chan_ready_rate, rep_ready_rate);

    // clocks run from the unknown power-up state before the reset is asserted between edges
    repeat (PRE_RESET_CYCLES) @(posedge clk);
    #0.5;
    $display("control outputs before the reset are %s",
             $isunknown({job_tready, smp_tready, chan_tvalid, chan_tlast, rep_tvalid, rep_tlast, pready, pslverr,
                         irq}) ? "unknown" : "known");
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

    // a header fault and an early TLAST with the interrupt masked, then the fault bits and the interrupt
    start_phase(1);
    fork
      send_jobs(1, 1'b0);
      send_samples(1, 1'b0);
    join
    drain(1);
    check_first_transfers("first reset");
    apb_list(1, 0);

    // reset in mid-traffic, after a random share of the channel beats
    start_phase(2);
    reset_after = $urandom_range((chan_base[3] - chan_base[2]) * 3 / 4, (chan_base[3] - chan_base[2]) / 4);
    fork
      send_jobs(2, 1'b0);
      send_samples(2, 1'b0);
      begin
        wait (chan_received >= reset_after);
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
    $display("phase 2: %0d of %0d channel beats, %0d of %0d report beats, %0d of %0d sample beats before the reset",
             chan_received, chan_base[3] - chan_base[2], rep_received, rep_base[3] - rep_base[2], sample_sent,
             sample_base[3] - sample_base[2]);
    start_phase(3);
    first_job_edge = 0;
    first_job_end_edge = 0;
    first_sample_edge = 0;
    released = 1'b0;
    job_tvalid <= 1'b0;
    smp_tvalid <= 1'b0;

    // both inputs offered through the release, an access set up at E0, and faults with the interrupt enabled
    repeat (RESET_CYCLES) @(posedge clk);
    abort = 1'b0;
    fork
      send_jobs(3, 1'b1);
      send_samples(3, 1'b1);
      begin
        #0.5;
        first_edge = edge_index + 1;
        rst_n = 1'b1;
        released = 1'b1;
        apb_access(apb_base[2], 0, first_edge + 1);
        apb_list(2, 1);
        irq_free = 1'b1;
      end
    join
    drain(3);
    check_first_transfers("second reset");
    irq_free = 1'b0;
    irq_expect = apb_irq[apb_base[3]];
    irq_settled_edge = 0;
    apb_list(3, 0);

    $display("irq high at %0d sampled edges", irq_high);
    $display("payload unknown with TVALID low at %0d sampled edges, the last at edge %0d", idle_unknown,
             idle_unknown_edge);
    $display("prdata unknown at %0d sampled edges", prdata_unknown);
    $display("control outputs unknown at %0d sampled edges after the first release", control_unknown);
    checks += chan_checked + rep_checked;
    $display("gate-level test seed %0d: %0d channel and %0d report beats checked, %0d checks, %0d errors, %0d cycles",
             seed, chan_checked, rep_checked, checks, errors, edge_index);
    if (errors != 0) $error("gate-level test failed");
    $finish;
  end

endmodule
