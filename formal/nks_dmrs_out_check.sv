module nks_dmrs_out_check
  import nks_dmrs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic beat_request,
    input logic [CHAN_BEAT_W-1:0] beat_pick,
    input logic done_request,
    input logic done_poison,
    input logic done_last,

    input logic chan_tready,
    input logic rep_tready
);

  localparam int NUMBER_W = 8;
  localparam int CHAN_AW = $clog2(CHAN_DEPTH);
  localparam int REP_AW = $clog2(REPORT_DEPTH);
  localparam int BEATS_W = NUMBER_W + CHAN_BEAT_W;
  localparam logic [CHAN_BEAT_W-1:0] LAST_BEAT = CHAN_BEAT_W'(CHAN_BEATS - 1);
  localparam logic [REP_BEAT_W-1:0] REP_LAST_BEAT = REP_BEAT_W'(REP_BEATS - 1);

  typedef logic [NUMBER_W-1:0] number_t;

  // start in reset
  logic initial_q = 1'b1;

  always_ff @(posedge clk) initial_q <= 1'b0;

  always_comb begin
    if (initial_q) assume (!rst_n);
  end

  // smoothing model
  // A job is one or more packets or one report-only token, and its first token holds a report
  // entry as admission reserves it.
  logic [CHAN_BEATS-1:0] written_q;
  number_t packets_q;
  number_t jobs_q;
  logic job_open_q;
  number_t chan_owed_q;
  number_t report_owed_q;
  logic chan_credit;
  logic report_credit;

  logic chan_room;
  logic report_room;
  logic beat_valid;
  nks_dmrs_beat_t beat;
  logic done_valid;
  nks_dmrs_done_t done;
  logic packet_token;
  logic first_beat;

  assign chan_room = 32'(chan_owed_q) < CHAN_CREDITS;
  assign report_room = 32'(report_owed_q) < REPORT_DEPTH;
  assign first_beat = written_q == '0;
  assign beat_valid = rst_n && beat_request && 32'(beat_pick) < CHAN_BEATS && !written_q[beat_pick]
      && (!first_beat || (chan_room && (job_open_q || report_room)));
  assign packet_token = written_q == '1;
  assign done_valid = rst_n && done_request
      && (packet_token || (first_beat && !beat_valid && !job_open_q && report_room));

  always_comb begin
    beat = '0;
    beat.beat = beat_pick;
    beat.last = beat_pick == LAST_BEAT;
    beat.data[NUMBER_W+7:0] = {packets_q, 8'(beat_pick)};
    done = '0;
    done.kind = packet_token ? (done_poison ? TOKEN_POISON : TOKEN_BLOCK) : TOKEN_REPORT;
    done.job_last = !packet_token || done_last;
    done.tag = TAG_W'(jobs_q);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
      packets_q <= '0;
      jobs_q <= '0;
      job_open_q <= 1'b0;
      chan_owed_q <= '0;
      report_owed_q <= '0;
    end else begin
      written_q <= (done_valid ? '0 : written_q) | (beat_valid ? CHAN_BEATS'(1) << beat_pick : '0);
      if (done_valid && packet_token) packets_q <= packets_q + 1'b1;
      if (done_valid) begin
        job_open_q <= !done.job_last;
        if (done.job_last) jobs_q <= jobs_q + 1'b1;
      end
      chan_owed_q <= chan_owed_q + NUMBER_W'(beat_valid && first_beat) - NUMBER_W'(chan_credit);
      report_owed_q <= report_owed_q
          + NUMBER_W'((beat_valid && first_beat && !job_open_q) || (done_valid && !packet_token))
          - NUMBER_W'(report_credit);
    end
  end

  // unit under test
  logic chan_tvalid;
  logic [CHAN_DATA_W-1:0] chan_tdata;
  logic chan_tlast;
  logic rep_tvalid;
  logic [REP_DATA_W-1:0] rep_tdata;
  logic rep_tlast;
  logic job_written;
  logic block_written;
  logic [SAT_ADD_W-1:0] sat_add;
  logic busy;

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
      .busy_o(busy)
  );

  // ports
  logic chan_taken;
  logic rep_taken;
  number_t port_packet_q;
  logic [CHAN_BEAT_W-1:0] port_beat_q;
  number_t port_job_q;
  logic [REP_BEAT_W-1:0] rep_beat_q;
  logic [BEATS_W-1:0] formed_q;
  logic [BEATS_W-1:0] accepted_q;
  logic [BEATS_W-1:0] waiting;

  assign chan_taken = chan_tvalid && chan_tready;
  assign rep_taken = rep_tvalid && rep_tready;
  assign waiting = formed_q - accepted_q - BEATS_W'(chan_taken);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_packet_q <= '0;
      port_beat_q <= '0;
      port_job_q <= '0;
      rep_beat_q <= '0;
      formed_q <= '0;
      accepted_q <= '0;
    end else begin
      accepted_q <= accepted_q + BEATS_W'(chan_taken);
      if (chan_taken) begin
        port_beat_q <= (port_beat_q == LAST_BEAT) ? '0 : port_beat_q + 1'b1;
        if (port_beat_q == LAST_BEAT) port_packet_q <= port_packet_q + 1'b1;
      end
      if (rep_taken) begin
        rep_beat_q <= (rep_beat_q == REP_LAST_BEAT) ? '0 : rep_beat_q + 1'b1;
        if (rep_beat_q == REP_LAST_BEAT) port_job_q <= port_job_q + 1'b1;
      end
      if (done_valid && packet_token) formed_q <= formed_q + BEATS_W'(CHAN_BEATS);
    end
  end

  // occupancy of every buffer word and report row
  logic [CHAN_DEPTH-1:0] word_full_q;
  logic [REPORT_DEPTH-1:0] row_full_q;
  logic chan_credit_q;
  logic report_credit_q;
  logic present_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_full_q <= '0;
      row_full_q <= '0;
      chan_credit_q <= 1'b0;
      report_credit_q <= 1'b0;
      present_q <= 1'b0;
    end else begin
      for (int w = 0; w < CHAN_DEPTH; w++) begin
        if (u_out.beat_valid_q && u_out.write_addr == CHAN_AW'(w)) word_full_q[w] <= 1'b1;
        else if (u_out.chan_read && u_out.read_addr_q == CHAN_AW'(w)) word_full_q[w] <= 1'b0;
      end
      for (int r = 0; r < REPORT_DEPTH; r++) begin
        if (u_out.row_valid_q && u_out.rep_write_q == REP_AW'(r)) row_full_q[r] <= 1'b1;
        else if (u_out.rep_start && u_out.rep_read_q == REP_AW'(r)) row_full_q[r] <= 1'b0;
      end
      chan_credit_q <= chan_taken && chan_tlast;
      report_credit_q <= rep_taken && rep_tlast;
      present_q <= waiting != '0 && !waiting[BEATS_W-1] && (!chan_tvalid || chan_tready);
    end
  end

`ifdef NKS_DMRS_OUT_ORDER
  // packets in order
  always_comb begin
    if (rst_n) begin
      if (chan_tvalid) begin
        assert (chan_tdata[NUMBER_W+7:0] == {port_packet_q, 8'(port_beat_q)});
        assert (chan_tlast == (port_beat_q == LAST_BEAT));
      end
      if (rep_tvalid) assert (rep_tlast == (rep_beat_q == REP_LAST_BEAT));
    end
  end

  // occupancy and credits
  always_comb begin
    if (rst_n) begin
      if (u_out.beat_valid_q) assert (!word_full_q[u_out.write_addr]);
      if (u_out.chan_read) assert (word_full_q[u_out.read_addr_q]);
      if (u_out.row_valid_q) assert (!row_full_q[u_out.rep_write_q]);
      if (u_out.rep_start) assert (row_full_q[u_out.rep_read_q]);
      assert (32'(u_out.chan_ready_q) <= CHAN_DEPTH);
      assert (32'(u_out.rep_ready_q) <= REPORT_DEPTH);
      assert (chan_credit == chan_credit_q);
      assert (report_credit == report_credit_q);
    end
  end
`endif

`ifdef NKS_DMRS_OUT_REPORTS
  // reports in job order, with the base tag of the job's first token
  always_comb begin
    if (rst_n && rep_tvalid) begin
      if (rep_beat_q == '0) assert (rep_tdata[TAG_W-1:0] == TAG_W'(port_job_q));
    end
  end
`endif

`ifdef NKS_DMRS_OUT_PROGRESS
  // a formed beat that waits is shown in the cycle after the port is free
  always_comb begin
    if (rst_n && present_q) assert (chan_tvalid);
  end
`endif

`ifdef NKS_DMRS_OUT_COVER
  always_comb begin
    if (rst_n) begin
      cover (chan_taken && chan_tlast && port_packet_q == NUMBER_W'(2));
      cover (rep_taken && rep_tlast && port_job_q == NUMBER_W'(1));
      cover (chan_owed_q == NUMBER_W'(3) && chan_tvalid && !chan_tready);
    end
  end
`endif

endmodule
