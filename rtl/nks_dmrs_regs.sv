module nks_dmrs_regs
  import nks_dmrs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [          31:0] pwdata,
    input  logic [           3:0] pstrb,
    input  logic [           2:0] pprot,
    output logic [          31:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    output logic enable_o,

    input logic [ERR_COUNT-1:0] err_set_i,
    input logic                 job_written_i,
    input logic                 block_written_i,
    input logic [SAT_ADD_W-1:0] sat_add_i,

    input logic [ QUEUE_W-1:0] queued_i,
    input logic [CREDIT_W-1:0] chan_free_i,
    input logic [REPORT_W-1:0] report_free_i,
    input logic                busy_i,

    output logic irq_o
);

  localparam int WORD_W = APB_ADDR_W - 2;
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;

  localparam logic [31:0] BUILD_VALUE = {
    12'b0, 4'(REPORT_DEPTH), 4'(CHAN_CREDITS), 4'(JOB_DEPTH), 4'(ANTENNAS), 4'(LAYERS)
  };

  logic unused;
  assign unused = ^pprot;

  // address decode
  logic [WORD_W-1:0] word;
  logic hit_id;
  logic hit_build;
  logic hit_ctrl;
  logic hit_status;
  logic hit_err;
  logic hit_mask;
  logic hit_jobs;
  logic hit_blocks;
  logic hit_saturated;
  logic mapped;
  logic read_only;
  logic access;
  logic write;

  assign word = paddr[APB_ADDR_W-1:2];
  assign hit_id = word == REG_ID[APB_ADDR_W-1:2];
  assign hit_build = word == REG_BUILD[APB_ADDR_W-1:2];
  assign hit_ctrl = word == REG_CTRL[APB_ADDR_W-1:2];
  assign hit_status = word == REG_STATUS[APB_ADDR_W-1:2];
  assign hit_err = word == REG_ERR[APB_ADDR_W-1:2];
  assign hit_mask = word == REG_IRQ_MASK[APB_ADDR_W-1:2];
  assign hit_jobs = word == REG_JOB_COUNT[APB_ADDR_W-1:2];
  assign hit_blocks = word == REG_BLOCK_COUNT[APB_ADDR_W-1:2];
  assign hit_saturated = word == REG_SAT_COUNT[APB_ADDR_W-1:2];

  assign mapped = hit_id || hit_build || hit_ctrl || hit_status || hit_err || hit_mask
      || hit_jobs || hit_blocks || hit_saturated;
  assign read_only = hit_id || hit_build || hit_status || hit_jobs || hit_blocks || hit_saturated;

  // pready is a flop, so an access phase that spans the end of reset waits one cycle
  logic pready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pready_q <= 1'b0;
    else pready_q <= 1'b1;
  end

  assign pready  = pready_q;
  assign access  = psel && penable && pready_q;
  assign write   = access && pwrite && mapped && !read_only;
  assign pslverr = access && (!mapped || (pwrite && read_only));

  // writable fields, all in byte 0
  logic enable_q;
  logic [ERR_COUNT-1:0] err_q;
  logic [ERR_COUNT-1:0] mask_q;
  logic irq_q;

  logic byte0;
  logic count_clear;
  logic enable_d;
  logic [ERR_COUNT-1:0] err_d;
  logic [ERR_COUNT-1:0] mask_d;
  logic [ERR_COUNT-1:0] err_clear;

  assign byte0 = write && pstrb[0];
  assign count_clear = byte0 && hit_ctrl && pwdata[CTRL_CLEAR_BIT];

  always_comb begin
    enable_d  = enable_q;
    mask_d    = mask_q;
    err_clear = '0;

    if (byte0) begin
      if (hit_ctrl) enable_d = pwdata[CTRL_ENABLE_BIT];
      if (hit_mask) mask_d = pwdata[ERR_COUNT-1:0];
      if (hit_err) err_clear = pwdata[ERR_COUNT-1:0];
    end

    // a fault in the cycle of its clear keeps the bit set
    err_d = (err_q & ~err_clear) | err_set_i;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b1;
      err_q <= '0;
      mask_q <= '0;
      irq_q <= 1'b0;
    end else begin
      enable_q <= enable_d;
      err_q <= err_d;
      mask_q <= mask_d;
      irq_q <= |(err_d & mask_d);
    end
  end

  assign enable_o = enable_q;
  assign irq_o = irq_q;

  // event counters
  // The clear takes effect first, so an event in the clear cycle is counted. The clear selects
  // after the adder, because it is decoded from paddr late in the cycle.
  function automatic logic [COUNT_W-1:0] count_next(logic [COUNT_W-1:0] count, logic clear,
                                                    logic [SAT_ADD_W-1:0] add);
    logic [COUNT_W:0] sum;
    sum = {1'b0, count} + (COUNT_W + 1)'(add);
    if (clear) return COUNT_W'(add);
    return sum[COUNT_W] ? COUNT_MAX : sum[COUNT_W-1:0];
  endfunction

  logic [COUNT_W-1:0] jobs_q;
  logic [COUNT_W-1:0] blocks_q;
  logic [COUNT_W-1:0] saturated_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jobs_q <= '0;
      blocks_q <= '0;
      saturated_q <= '0;
    end else begin
      jobs_q <= count_next(jobs_q, count_clear, SAT_ADD_W'(job_written_i));
      blocks_q <= count_next(blocks_q, count_clear, SAT_ADD_W'(block_written_i));
      saturated_q <= count_next(saturated_q, count_clear, sat_add_i);
    end
  end

  // read data
  logic [31:0] status_value;

  always_comb begin
    status_value = '0;
    status_value[2:0] = 3'(queued_i);
    status_value[11:8] = 4'(chan_free_i);
    status_value[19:16] = 4'(report_free_i);
    status_value[24] = busy_i;
  end

  always_comb begin
    prdata = '0;
    if (psel && !pwrite) begin
      unique case (1'b1)
        hit_id: prdata = ID_VALUE;
        hit_build: prdata = BUILD_VALUE;
        hit_ctrl: prdata = 32'(enable_q);
        hit_status: prdata = status_value;
        hit_err: prdata = 32'(err_q);
        hit_mask: prdata = 32'(mask_q);
        hit_jobs: prdata = jobs_q;
        hit_blocks: prdata = blocks_q;
        hit_saturated: prdata = saturated_q;
        default: prdata = '0;
      endcase
    end
  end

`ifndef SYNTHESIS

  // checks start at the first edge after reset, since the clock may stand still through it
  logic checks_on_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) checks_on_q <= 1'b0;
    else checks_on_q <= 1'b1;
  end

  if (LAYERS > 15 || ANTENNAS > 15 || JOB_DEPTH > 7 || CHAN_CREDITS > 15 || REPORT_DEPTH > 15)
  begin : g_field_check
    $error("BUILD or STATUS fields too narrow for the configuration");
  end

  quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pready);

  // the flag is sampled in the body as well, because an event-driven simulator
  // does not disable the attempt at the first edge after reset
  ready_after_first_edge :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) checks_on_q && $past(
      rst_n
  ) |-> pready);

  error_only_in_access :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) pslverr |-> psel && penable);

  no_write_on_error :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) pslverr |-> !write);

  error_on_bad_access :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    access && (!mapped || (pwrite && read_only)) |-> pslverr);

  unmapped_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    psel && !pwrite && !mapped |-> prdata == '0);

  for (genvar b = 0; b < ERR_COUNT; b++) begin : g_err_check
    fault_sets_error :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) err_set_i[b] |=> err_q[b]);

    error_clears_only_by_write :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
      err_q[b] && !(byte0 && hit_err && pwdata[b]) |=> err_q[b]);

    error_sets_only_by_fault :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
      !err_q[b] && !err_set_i[b] |=> !err_q[b]);
  end

  irq_matches_status :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) irq_o == |(err_q & mask_q));

  enable_follows_write :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    byte0 && hit_ctrl |=> enable_o == $past(
      pwdata[CTRL_ENABLE_BIT]
  ));

  sat_add_in_range :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    32'(sat_add_i) <= LAYERS * ANTENNAS);

  counters_saturate :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    !count_clear && saturated_q == COUNT_MAX |=> saturated_q == COUNT_MAX);

  counters_never_fall :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    !count_clear |=> jobs_q >= $past(
      jobs_q
  ) && blocks_q >= $past(
      blocks_q
  ) && saturated_q >= $past(
      saturated_q
  ));

  logic [3*COUNT_W-1:0] counts;
  logic [3*COUNT_W-1:0] events;

  assign counts = {jobs_q, blocks_q, saturated_q};
  assign events = {COUNT_W'(job_written_i), COUNT_W'(block_written_i), COUNT_W'(sat_add_i)};

  clear_keeps_event :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    count_clear |=> counts == $past(
      events
  ));

  status_in_range :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    32'(queued_i) <= JOB_DEPTH && 32'(chan_free_i) <= CHAN_CREDITS
        && 32'(report_free_i) <= REPORT_DEPTH);

  logic [APB_ADDR_W+36:0] request;
  assign request = {paddr, pwrite, pwrite ? {pstrb, pwdata} : 36'b0};

  logic setup;
  assign setup = psel && !penable;

  logic wait_state;
  assign wait_state = psel && penable && !pready;

  access_follows_setup :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) setup |=> psel && penable);

  request_held :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) setup |=> $stable(request));

  access_held_in_wait :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    wait_state |=> psel && penable && $stable(
      request
  ));

`endif

endmodule
