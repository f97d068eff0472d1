module nks_dmrs_despread_props
  import nks_dmrs_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic enable_i,
    input logic smp_tvalid_i,
    input logic smp_tready_o,
    input logic [SMP_USER_W-1:0] smp_tuser_i,
    input logic smp_tlast_i,
    input nks_dmrs_job_t [JOB_DEPTH-1:0] queue_job_i,
    input logic [JOB_DEPTH-1:0] queue_valid_i,
    input logic take_o,
    input logic drop_o,
    input logic chan_credit_i,
    input logic report_credit_i,
    input logic admit_valid_o,
    input nks_dmrs_token_t token,
    input logic orphan_error_o,
    input logic [CREDIT_W-1:0] chan_free_o,
    input logic [REPORT_W-1:0] report_free_o,
    input logic [$clog2(JOB_DEPTH+1)-1:0] records_q,
    input logic push,
    input logic block_write,
    input logic buffer_taken
);

  localparam int INDEX_W = 3;
  localparam int SLOTS = 1 << INDEX_W;
  localparam int BEAT_W = 5;
  localparam int SINCE_W = 5;
  localparam int WAIT_W = 5;
  localparam int ADMISSION_DELAY = 8;
  localparam int OWED_W = 8;

  typedef enum logic [1:0] {
    SHADOW_IDLE,
    SHADOW_RECEIVE,
    SHADOW_DISCARD
  } shadow_e;

  // checks start at the first edge after reset, since the clock may stand still through it
  logic checks_on_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) checks_on_q <= 1'b0;
    else checks_on_q <= 1'b1;
  end

  // pairing decisions on the waiting jobs at the edge
  logic live;
  logic accept;
  logic pop;
  logic [JOB_DEPTH-1:0] match;
  logic head_match;
  logic younger_match;

  assign live = checks_on_q && enable_i;
  assign accept = smp_tvalid_i && smp_tready_o;
  assign pop = take_o || drop_o;

  always_comb begin
    for (int e = 0; e < JOB_DEPTH; e++) match[e] = queue_valid_i[e] && queue_job_i[e].tag == smp_tuser_i;
  end

  assign head_match = match[0];
  assign younger_match = |match[JOB_DEPTH-1:1];

  // shadow of the packet in progress
  shadow_e state_q;
  logic [SMP_USER_W-1:0] tag_q;
  logic [INDEX_W-1:0] packet_slot_q;
  logic [BEAT_W-1:0] beat_q;
  logic [BLOCKS_W-1:0] block_q;
  logic [BLOCKS_W-1:0] count_q;
  logic double_q;
  logic faulty_q;

  // jobs that have left the queue, until their last token, by pop number
  logic [SLOTS-1:0][TAG_W-1:0] job_tag_q;
  logic [SLOTS-1:0][BLOCKS_W-1:0] job_count_q;
  logic [SLOTS-1:0] job_header_q;
  logic [SLOTS-1:0] job_ended_q;
  logic [SLOTS-1:0] job_dropped_q;
  logic [SLOTS-1:0][BLOCKS_W-1:0] job_good_q;
  logic [SLOTS-1:0] job_framing_q;
  logic [SLOTS-1:0] job_tag_fault_q;
  logic [INDEX_W-1:0] popped_q;

  logic idle;
  logic cut;
  logic block_done;
  logic packet_done;

  assign idle = state_q == SHADOW_IDLE;
  assign cut = live && smp_tvalid_i && !idle && smp_tuser_i != tag_q;
  assign block_done = beat_q == (double_q ? BEAT_W'(2 * SUBCARRIERS - 1) : BEAT_W'(SUBCARRIERS - 1));
  assign packet_done = block_done && block_q == count_q - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SHADOW_IDLE;
      tag_q <= '0;
      packet_slot_q <= '0;
      beat_q <= '0;
      block_q <= '0;
      count_q <= '0;
      double_q <= 1'b0;
      faulty_q <= 1'b0;
      job_tag_q <= '0;
      job_count_q <= '0;
      job_header_q <= '0;
      job_ended_q <= '0;
      job_dropped_q <= '0;
      job_good_q <= '0;
      job_framing_q <= '0;
      job_tag_fault_q <= '0;
      popped_q <= '0;
    end else begin
      if (pop) begin
        popped_q <= popped_q + 1'b1;
        job_tag_q[popped_q] <= queue_job_i[0].tag;
        job_count_q[popped_q] <= queue_job_i[0].count;
        job_header_q[popped_q] <= queue_job_i[0].header_fault;
        job_dropped_q[popped_q] <= drop_o;
        job_ended_q[popped_q] <= drop_o;
        job_good_q[popped_q] <= '0;
        job_framing_q[popped_q] <= drop_o;
        job_tag_fault_q[popped_q] <= 1'b0;
      end

      unique case (state_q)
        SHADOW_IDLE: begin
          if (accept) begin
            tag_q <= smp_tuser_i;
            packet_slot_q <= popped_q;
            beat_q <= BEAT_W'(1);
            block_q <= '0;
            count_q <= queue_job_i[0].count;
            double_q <= queue_job_i[0].double_symbol;
            faulty_q <= head_match && queue_job_i[0].header_fault;
            if (smp_tlast_i) begin
              state_q <= SHADOW_IDLE;
              if (head_match) begin
                job_ended_q[popped_q] <= 1'b1;
                job_framing_q[popped_q] <= !queue_job_i[0].header_fault;
              end
            end else begin
              state_q <= (head_match && !queue_job_i[0].header_fault) ? SHADOW_RECEIVE : SHADOW_DISCARD;
            end
          end
        end
        SHADOW_RECEIVE: begin
          if (cut) begin
            state_q <= SHADOW_IDLE;
            job_ended_q[packet_slot_q] <= 1'b1;
            job_tag_fault_q[packet_slot_q] <= 1'b1;
          end else if (accept) begin
            beat_q <= block_done ? '0 : beat_q + 1'b1;
            if (block_done) begin
              block_q <= block_q + 1'b1;
              job_good_q[packet_slot_q] <= block_q + 1'b1;
            end
            if (packet_done || smp_tlast_i) begin
              state_q <= (packet_done && !smp_tlast_i) ? SHADOW_DISCARD : SHADOW_IDLE;
              faulty_q <= 1'b0;
              job_ended_q[packet_slot_q] <= 1'b1;
              job_framing_q[packet_slot_q] <= packet_done != smp_tlast_i;
            end
          end
        end
        default: begin
          if (cut || (accept && smp_tlast_i)) begin
            state_q  <= SHADOW_IDLE;
            faulty_q <= 1'b0;
            if (faulty_q) begin
              job_ended_q[packet_slot_q] <= 1'b1;
              if (cut) job_tag_fault_q[packet_slot_q] <= 1'b1;
            end
          end
        end
      endcase
    end
  end

  // tokens expected in job order and block order
  logic [INDEX_W-1:0] token_job_q;
  logic [BLOCKS_W-1:0] token_block_q;
  logic owing;
  logic [FAULT_W-1:0] expected_faults;

  assign owing = popped_q != token_job_q;

  always_comb begin
    expected_faults = '0;
    expected_faults[FAULT_HEADER] = job_header_q[token_job_q];
    expected_faults[FAULT_FRAMING] = job_framing_q[token_job_q];
    expected_faults[FAULT_TAG] = job_tag_fault_q[token_job_q];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_job_q   <= '0;
      token_block_q <= '0;
    end else if (admit_valid_o) begin
      token_job_q   <= token_job_q + INDEX_W'(token.job_last);
      token_block_q <= token.job_last ? '0 : token_block_q + 1'b1;
    end
  end

  // credits and report entries held by admitted tokens
  logic token_credit;
  logic token_entry;
  logic [OWED_W-1:0] chan_owed_q;
  logic [OWED_W-1:0] report_owed_q;

  assign token_credit = admit_valid_o && token.kind != TOKEN_REPORT;
  assign token_entry  = admit_valid_o && token.job_first;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chan_owed_q   <= '0;
      report_owed_q <= '0;
    end else begin
      chan_owed_q   <= chan_owed_q + OWED_W'(token_credit) - OWED_W'(chan_credit_i);
      report_owed_q <= report_owed_q + OWED_W'(token_entry) - OWED_W'(report_credit_i);
    end
  end

  // admission spacing and the wait of a token that may be admitted
  logic [SINCE_W-1:0] since_q;
  logic [WAIT_W-1:0] waited_q;
  logic token_ready;
  logic admissible;
  logic orphan_q;

  always_comb begin
    token_ready = 1'b0;
    if (owing) begin
      if (job_header_q[token_job_q]) token_ready = job_ended_q[token_job_q];
      else if (token_block_q < job_good_q[token_job_q]) token_ready = 1'b1;
      else token_ready = job_ended_q[token_job_q];
    end
  end

  assign admissible = token_ready && since_q >= SINCE_W'(WINDOW - 2) && !admit_valid_o
      && (job_header_q[token_job_q] || 32'(chan_owed_q) < CHAN_CREDITS)
      && (token_block_q != '0 || 32'(report_owed_q) < REPORT_DEPTH);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_q  <= '1;
      waited_q <= '0;
      orphan_q <= 1'b0;
    end else begin
      if (admit_valid_o) since_q <= '0;
      else if (since_q != '1) since_q <= since_q + 1'b1;
      waited_q <= admissible ? waited_q + 1'b1 : '0;
      orphan_q <= accept && idle && !head_match;
    end
  end

  // pairing
  despread_take_by_rule :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    take_o == (accept && idle && head_match));

  despread_close_by_rule :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    drop_o |-> idle && smp_tvalid_i && !accept && !head_match && younger_match);

  despread_wait_for_job :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    idle && smp_tvalid_i && (!queue_valid_i[0] || (younger_match && !head_match)) |-> !smp_tready_o);

  despread_cut_not_taken :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) cut |-> !accept);

  despread_orphan_error :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) orphan_error_o == orphan_q);

  despread_pop_once :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    pop |-> queue_valid_i[0] && !(take_o && drop_o));

  // tokens in order, each block of each job once
  despread_token_of_oldest_job :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    admit_valid_o |-> owing && token.job.tag == job_tag_q[token_job_q]
        && token.job.header_fault == job_header_q[token_job_q]);

  despread_token_in_block_order :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    admit_valid_o |-> token.block == token_block_q && token.job_first == (token_block_q == '0));

  despread_token_count :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    admit_valid_o |-> (job_header_q[token_job_q] ? token.kind == TOKEN_REPORT && token.job_last
        : token.kind != TOKEN_REPORT
          && token.job_last == (token_block_q == job_count_q[token_job_q] - 1'b1)));

  despread_token_kind :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    admit_valid_o && token.kind != TOKEN_REPORT |-> (token.kind == TOKEN_BLOCK
        ? token_block_q < job_good_q[token_job_q] && !job_dropped_q[token_job_q]
        : job_ended_q[token_job_q] && token_block_q >= job_good_q[token_job_q]));

  despread_token_faults :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    admit_valid_o && token.job_last |-> token.faults == expected_faults);

  // credits, report entries and accumulators
  despread_channel_credits :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    32'(chan_free_o) + 32'(chan_owed_q) + 32'(token_credit) == CHAN_CREDITS);

  despread_report_entries :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    32'(report_free_o) + 32'(report_owed_q) + 32'(token_entry) == REPORT_DEPTH);

  despread_records :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) 32'(records_q) <= JOB_DEPTH);

  despread_record_room :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) push |-> 32'(records_q) < JOB_DEPTH);

  despread_free_accumulator :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) block_write |-> !buffer_taken);

  // progress
  despread_admission_delay :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) 32'(waited_q) <= ADMISSION_DELAY);

endmodule

module nks_dmrs_out_props
  import nks_dmrs_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic beat_valid_i,
    input nks_dmrs_beat_t beat_i,
    input logic done_valid_i,
    input nks_dmrs_done_t done_i,
    input logic chan_tvalid_o,
    input logic [CHAN_DATA_W-1:0] chan_tdata_o,
    input logic chan_tlast_o,
    input logic chan_tready_i,
    input logic rep_tvalid_o,
    input logic [REP_DATA_W-1:0] rep_tdata_o,
    input logic rep_tlast_o,
    input logic rep_tready_i,
    input logic chan_credit_o,
    input logic report_credit_o,
    input logic beat_write,
    input logic [$clog2(CHAN_DEPTH)-1:0] write_addr,
    input logic chan_read,
    input logic [$clog2(CHAN_DEPTH)-1:0] read_addr,
    input logic [$clog2(CHAN_DEPTH+1)-1:0] chan_ready,
    input logic row_write,
    input logic [$clog2(REPORT_DEPTH)-1:0] row_write_addr,
    input logic row_read,
    input logic [$clog2(REPORT_DEPTH)-1:0] row_read_addr,
    input logic [REPORT_W-1:0] rep_ready
);

  localparam int NUMBER_W = 32;
  localparam int CHAN_AW = $clog2(CHAN_DEPTH);
  localparam int REP_AW = $clog2(REPORT_DEPTH);
  localparam logic [CHAN_BEAT_W-1:0] LAST_BEAT = CHAN_BEAT_W'(CHAN_BEATS - 1);
  localparam logic [REP_BEAT_W-1:0] REP_LAST_BEAT = REP_BEAT_W'(REP_BEATS - 1);

  logic checks_on_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) checks_on_q <= 1'b0;
    else checks_on_q <= 1'b1;
  end

  // a copy of every packet written, by packet number, and the base tag of every report
  logic [CHAN_DATA_W-1:0] copy_q[CHAN_CREDITS][CHAN_BEATS];
  logic [TAG_W-1:0] report_tag_q[REPORT_DEPTH];
  logic [NUMBER_W-1:0] packets_q;
  logic [NUMBER_W-1:0] reports_q;
  logic job_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packets_q  <= '0;
      reports_q  <= '0;
      job_open_q <= 1'b0;
    end else if (done_valid_i) begin
      if (done_i.kind != TOKEN_REPORT) packets_q <= packets_q + 1'b1;
      if (!job_open_q) reports_q <= reports_q + 1'b1;
      job_open_q <= !done_i.job_last;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid_i) begin
      copy_q[(packets_q+NUMBER_W'(done_valid_i && done_i.kind != TOKEN_REPORT))%CHAN_CREDITS][beat_i.beat]
          <= beat_i.data;
    end
    if (done_valid_i && !job_open_q) report_tag_q[reports_q[REP_AW-1:0]] <= done_i.tag;
  end

  // ports
  logic chan_taken;
  logic rep_taken;
  logic [NUMBER_W-1:0] port_packet_q;
  logic [CHAN_BEAT_W-1:0] port_beat_q;
  logic [NUMBER_W-1:0] port_report_q;
  logic [REP_BEAT_W-1:0] rep_beat_q;
  logic [NUMBER_W-1:0] formed_q;
  logic [NUMBER_W-1:0] waiting;

  assign chan_taken = chan_tvalid_o && chan_tready_i;
  assign rep_taken = rep_tvalid_o && rep_tready_i;
  assign waiting = formed_q - port_packet_q * CHAN_BEATS - NUMBER_W'(port_beat_q) - NUMBER_W'(chan_taken);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_packet_q <= '0;
      port_beat_q <= '0;
      port_report_q <= '0;
      rep_beat_q <= '0;
      formed_q <= '0;
    end else begin
      if (chan_taken) begin
        port_beat_q <= (port_beat_q == LAST_BEAT) ? '0 : port_beat_q + 1'b1;
        if (port_beat_q == LAST_BEAT) port_packet_q <= port_packet_q + 1'b1;
      end
      if (rep_taken) begin
        rep_beat_q <= (rep_beat_q == REP_LAST_BEAT) ? '0 : rep_beat_q + 1'b1;
        if (rep_beat_q == REP_LAST_BEAT) port_report_q <= port_report_q + 1'b1;
      end
      if (done_valid_i && done_i.kind != TOKEN_REPORT) formed_q <= formed_q + CHAN_BEATS;
    end
  end

  // occupancy of every buffer word and report row
  logic [CHAN_DEPTH-1:0] word_full_q;
  logic [REPORT_DEPTH-1:0] row_full_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_full_q <= '0;
      row_full_q  <= '0;
    end else begin
      for (int w = 0; w < CHAN_DEPTH; w++) begin
        if (beat_write && write_addr == CHAN_AW'(w)) word_full_q[w] <= 1'b1;
        else if (chan_read && read_addr == CHAN_AW'(w)) word_full_q[w] <= 1'b0;
      end
      for (int r = 0; r < REPORT_DEPTH; r++) begin
        if (row_write && row_write_addr == REP_AW'(r)) row_full_q[r] <= 1'b1;
        else if (row_read && row_read_addr == REP_AW'(r)) row_full_q[r] <= 1'b0;
      end
    end
  end

  // order
  out_packet_order :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    chan_tvalid_o |-> chan_tdata_o == copy_q[port_packet_q%CHAN_CREDITS][port_beat_q]
        && chan_tlast_o == (port_beat_q == LAST_BEAT));

  out_report_order :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    rep_tvalid_o |-> rep_tlast_o == (rep_beat_q == REP_LAST_BEAT)
        && (rep_beat_q != '0 || rep_tdata_o[TAG_W-1:0] == report_tag_q[port_report_q[REP_AW-1:0]]));

  // no overflow
  out_write_free_word :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    beat_write |-> !word_full_q[write_addr]);

  out_read_full_word :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) chan_read |-> word_full_q[read_addr]);

  out_write_free_row :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    row_write |-> !row_full_q[row_write_addr]);

  out_read_full_row :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    row_read |-> row_full_q[row_read_addr]);

  out_within_credits :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    32'(chan_ready) <= CHAN_DEPTH && 32'(rep_ready) <= REPORT_DEPTH);

  // the flag is sampled in the body as well, because an event-driven simulator
  // does not disable the attempt at the first edge after reset
  out_credit_after_last :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    checks_on_q |-> chan_credit_o == $past(chan_taken && chan_tlast_o)
        && report_credit_o == $past(rep_taken && rep_tlast_o));

  // progress
  out_formed_beat_shown :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    waiting != '0 && !waiting[NUMBER_W-1] && (!chan_tvalid_o || chan_tready_i) |=> chan_tvalid_o);

endmodule

module nks_dmrs_top_props
  import nks_dmrs_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic admit_valid,
    input nks_dmrs_token_t token,
    input logic chan_tvalid,
    input logic chan_tready,
    input logic [CHAN_DATA_W-1:0] chan_tdata,
    input logic chan_tlast
);

  localparam int ENTRIES = 8;
  localparam int ENTRY_W = $clog2(ENTRIES);

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [LAYERS_W-1:0] layers;
  } expected_t;

  logic checks_on_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) checks_on_q <= 1'b0;
    else checks_on_q <= 1'b1;
  end

  // packets owed by admitted tokens, in admission order
  expected_t expected_q[ENTRIES];
  logic [ENTRY_W:0] count_q;
  logic [ENTRY_W-1:0] head_q;
  logic first_q;
  logic packet_token;
  logic packet_end;
  expected_t incoming;

  assign packet_token = admit_valid && token.kind != TOKEN_REPORT;
  assign packet_end = chan_tvalid && chan_tready && chan_tlast;
  assign incoming = '{
          tag: token.job.tag + TAG_W'(token.block),
          layers: token.kind == TOKEN_BLOCK ? token.job.layers : '0
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      head_q  <= '0;
      first_q <= 1'b1;
    end else begin
      count_q <= count_q + (ENTRY_W + 1)'(packet_token) - (ENTRY_W + 1)'(packet_end);
      if (packet_end) head_q <= head_q + 1'b1;
      if (chan_tvalid && chan_tready) first_q <= chan_tlast;
    end
  end

  always_ff @(posedge clk) begin
    if (packet_token) expected_q[head_q+ENTRY_W'(count_q)] <= incoming;
  end

  // one packet per block token, in admission order, with the block's tag
  top_packet_of_token :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) chan_tvalid |-> count_q != '0);

  top_packet_order :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    chan_tvalid && first_q |-> chan_tdata[CH_TAG_LSB+:TAG_W] == expected_q[head_q].tag
        && chan_tdata[CH_LAYERS_LSB+:LAYERS_W] == expected_q[head_q].layers);

  top_credits_cover_packets :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) 32'(count_q) <= CHAN_CREDITS);

endmodule

bind nks_dmrs_despread nks_dmrs_despread_props u_despread_props (
    .clk(clk),
    .rst_n(rst_n),
    .enable_i(enable_i),
    .smp_tvalid_i(smp_tvalid_i),
    .smp_tready_o(smp_tready_o),
    .smp_tuser_i(smp_tuser_i),
    .smp_tlast_i(smp_tlast_i),
    .queue_job_i(queue_job_i),
    .queue_valid_i(queue_valid_i),
    .take_o(take_o),
    .drop_o(drop_o),
    .chan_credit_i(chan_credit_i),
    .report_credit_i(report_credit_i),
    .admit_valid_o(admit_valid_o),
    .token(admit_o.token),
    .orphan_error_o(orphan_error_o),
    .chan_free_o(chan_free_o),
    .report_free_o(report_free_o),
    .records_q(records_q),
    .push(push),
    .block_write(data_beat && block_start),
    .buffer_taken(held_q[wr_buffer_q] || complete_q[wr_buffer_q])
);

bind nks_dmrs_out nks_dmrs_out_props u_out_props (
    .clk(clk),
    .rst_n(rst_n),
    .beat_valid_i(beat_valid_i),
    .beat_i(beat_i),
    .done_valid_i(done_valid_i),
    .done_i(done_i),
    .chan_tvalid_o(chan_tvalid_o),
    .chan_tdata_o(chan_tdata_o),
    .chan_tlast_o(chan_tlast_o),
    .chan_tready_i(chan_tready_i),
    .rep_tvalid_o(rep_tvalid_o),
    .rep_tdata_o(rep_tdata_o),
    .rep_tlast_o(rep_tlast_o),
    .rep_tready_i(rep_tready_i),
    .chan_credit_o(chan_credit_o),
    .report_credit_o(report_credit_o),
    .beat_write(beat_valid_q),
    .write_addr(write_addr),
    .chan_read(chan_read),
    .read_addr(read_addr_q),
    .chan_ready(chan_ready_q),
    .row_write(row_valid_q),
    .row_write_addr(rep_write_q),
    .row_read(rep_start),
    .row_read_addr(rep_read_q),
    .rep_ready(rep_ready_q)
);

bind nks_dmrs_top nks_dmrs_top_props u_top_props (
    .clk(clk),
    .rst_n(rst_n),
    .admit_valid(admit_valid),
    .token(admit.token),
    .chan_tvalid(chan_tvalid),
    .chan_tready(chan_tready),
    .chan_tdata(chan_tdata),
    .chan_tlast(chan_tlast)
);
