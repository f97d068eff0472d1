module nks_dmrs_top
  import nks_dmrs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [11:0] paddr,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    input  logic [ 2:0] pprot,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,

    input  logic        job_tvalid,
    output logic        job_tready,
    input  logic [63:0] job_tdata,
    input  logic        job_tlast,

    input  logic         smp_tvalid,
    output logic         smp_tready,
    input  logic [255:0] smp_tdata,
    input  logic [  7:0] smp_tuser,
    input  logic         smp_tlast,

    output logic        chan_tvalid,
    input  logic        chan_tready,
    output logic [63:0] chan_tdata,
    output logic        chan_tlast,

    output logic        rep_tvalid,
    input  logic        rep_tready,
    output logic [63:0] rep_tdata,
    output logic        rep_tlast,

    output logic irq
);

  // registers
  logic enable;
  logic [ERR_COUNT-1:0] err_set;
  logic job_written;
  logic block_written;
  logic [SAT_ADD_W-1:0] sat_add;
  logic [QUEUE_W-1:0] queued;
  logic [CREDIT_W-1:0] chan_free;
  logic [REPORT_W-1:0] report_free;
  logic busy;

  // job queue
  nks_dmrs_job_t [JOB_DEPTH-1:0] queue_job;
  nks_dmrs_cinit_t [JOB_DEPTH-1:0] queue_cinit;
  logic [JOB_DEPTH-1:0] queue_valid;
  logic [JOB_DEPTH-1:0] queue_cinit_ready;
  logic header_error;

  // only the head's c_init goes to the generators
  logic unused;
  assign unused = ^{queue_cinit[JOB_DEPTH-1:1], queue_cinit_ready[JOB_DEPTH-1:1]};

  // sequences
  logic take;
  logic drop;
  logic advance;
  logic next_ready;
  nks_dmrs_chunk_t head_chunk;
  nks_dmrs_chunk_t chunk;

  // despreading and admission
  logic admit_valid;
  nks_dmrs_admit_t admit;
  logic framing_error;
  logic orphan_error;
  logic tag_error;
  logic chan_credit;
  logic report_credit;

  // noise and smoothing
  logic block_valid;
  nks_dmrs_block_t block;
  logic beat_valid;
  nks_dmrs_beat_t beat;
  logic done_valid;
  nks_dmrs_done_t done;

  // unit activity
  logic job_busy;
  logic seq_busy;
  logic despread_busy;
  logic noise_busy;
  logic smooth_busy;
  logic out_busy;

  nks_dmrs_regs u_regs (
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
      .enable_o(enable),
      .err_set_i(err_set),
      .job_written_i(job_written),
      .block_written_i(block_written),
      .sat_add_i(sat_add),
      .queued_i(queued),
      .chan_free_i(chan_free),
      .report_free_i(report_free),
      .busy_i(busy),
      .irq_o(irq)
  );

  nks_dmrs_job u_job (
      .clk(clk),
      .rst_n(rst_n),
      .enable_i(enable),
      .job_tvalid_i(job_tvalid),
      .job_tdata_i(job_tdata),
      .job_tlast_i(job_tlast),
      .job_tready_o(job_tready),
      .queue_job_o(queue_job),
      .queue_cinit_o(queue_cinit),
      .queue_valid_o(queue_valid),
      .queue_cinit_ready_o(queue_cinit_ready),
      .pop_i(take || drop),
      .queued_o(queued),
      .header_error_o(header_error),
      .busy_o(job_busy)
  );

  nks_dmrs_seq u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .head_job_i(queue_job[0]),
      .head_cinit_i(queue_cinit[0]),
      .head_valid_i(queue_valid[0]),
      .head_cinit_ready_i(queue_cinit_ready[0]),
      .take_i(take),
      .drop_i(drop),
      .advance_i(advance),
      .next_ready_o(next_ready),
      .head_chunk_o(head_chunk),
      .chunk_o(chunk),
      .busy_o(seq_busy)
  );

  nks_dmrs_despread u_despread (
      .clk(clk),
      .rst_n(rst_n),
      .enable_i(enable),
      .smp_tvalid_i(smp_tvalid),
      .smp_tdata_i(smp_tdata),
      .smp_tuser_i(smp_tuser),
      .smp_tlast_i(smp_tlast),
      .smp_tready_o(smp_tready),
      .queue_job_i(queue_job),
      .queue_valid_i(queue_valid),
      .next_ready_i(next_ready),
      .head_chunk_i(head_chunk),
      .chunk_i(chunk),
      .take_o(take),
      .drop_o(drop),
      .advance_o(advance),
      .chan_credit_i(chan_credit),
      .report_credit_i(report_credit),
      .admit_valid_o(admit_valid),
      .admit_o(admit),
      .framing_error_o(framing_error),
      .orphan_error_o(orphan_error),
      .tag_error_o(tag_error),
      .chan_free_o(chan_free),
      .report_free_o(report_free),
      .busy_o(despread_busy)
  );

  nks_dmrs_noise u_noise (
      .clk(clk),
      .rst_n(rst_n),
      .admit_valid_i(admit_valid),
      .admit_i(admit),
      .block_valid_o(block_valid),
      .block_o(block),
      .busy_o(noise_busy)
  );

  nks_dmrs_smooth u_smooth (
      .clk(clk),
      .rst_n(rst_n),
      .block_valid_i(block_valid),
      .block_i(block),
      .beat_valid_o(beat_valid),
      .beat_o(beat),
      .done_valid_o(done_valid),
      .done_o(done),
      .busy_o(smooth_busy)
  );

  nks_dmrs_out u_out (
      .clk(clk),
      .rst_n(rst_n),
      .beat_valid_i(beat_valid),
      .beat_i(beat),
      .done_valid_i(done_valid),
      .done_i(done),
      .chan_tvalid_o(chan_tvalid),
      .chan_tdata_o(chan_tdata),
      .chan_tlast_o(chan_tlast),
      .chan_tready_i(chan_tready),
      .rep_tvalid_o(rep_tvalid),
      .rep_tdata_o(rep_tdata),
      .rep_tlast_o(rep_tlast),
      .rep_tready_i(rep_tready),
      .chan_credit_o(chan_credit),
      .report_credit_o(report_credit),
      .job_written_o(job_written),
      .block_written_o(block_written),
      .sat_add_o(sat_add),
      .busy_o(out_busy)
  );

  // error bits and STATUS busy
  always_comb begin
    err_set = '0;
    err_set[ERR_HEADER] = header_error;
    err_set[ERR_FRAMING] = framing_error;
    err_set[ERR_ORPHAN] = orphan_error;
    err_set[ERR_TAG] = tag_error;
  end

  assign busy = job_busy || seq_busy || despread_busy || noise_busy || smooth_busy || out_busy;

`ifndef SYNTHESIS

  // checks start at the first edge after reset, since the clock may stand still through it
  logic checks_on_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) checks_on_q <= 1'b0;
    else checks_on_q <= 1'b1;
  end

  quiet_in_reset :
  assert property (@(posedge clk)
    !rst_n |-> !job_tready && !smp_tready && !chan_tvalid && !rep_tvalid && !pready);

  take_or_drop :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) !(take && drop));

  pop_only_valid_head :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    take || drop |-> queue_valid[0]);

`endif

endmodule
