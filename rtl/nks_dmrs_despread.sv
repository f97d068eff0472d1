module nks_dmrs_despread
  import nks_dmrs_pkg::*;
#(
    parameter type job_t   = nks_dmrs_job_t,
    parameter type chunk_t = nks_dmrs_chunk_t,
    parameter type admit_t = nks_dmrs_admit_t
) (
    input logic clk,
    input logic rst_n,

    input logic enable_i,

    input  logic                  smp_tvalid_i,
    output logic                  smp_tready_o,
    input  logic [SMP_DATA_W-1:0] smp_tdata_i,
    input  logic [SMP_USER_W-1:0] smp_tuser_i,
    input  logic                  smp_tlast_i,

    input job_t [JOB_DEPTH-1:0] queue_job_i,
    input logic [JOB_DEPTH-1:0] queue_valid_i,

    input logic   next_ready_i,
    input chunk_t head_chunk_i,
    input chunk_t chunk_i,

    output logic take_o,
    output logic drop_o,
    output logic advance_o,

    input logic chan_credit_i,
    input logic report_credit_i,

    output logic   admit_valid_o,
    output admit_t admit_o,

    output logic framing_error_o,
    output logic orphan_error_o,
    output logic tag_error_o,

    output logic [CREDIT_W-1:0] chan_free_o,
    output logic [REPORT_W-1:0] report_free_o,
    output logic                busy_o
);

  localparam int BUFFERS = 2;
  localparam int SUBCARRIER_W = $clog2(SUBCARRIERS);
  localparam int RECORDS = JOB_DEPTH;
  localparam int RECORD_W = $clog2(RECORDS);
  localparam int RECORD_COUNT_W = $clog2(RECORDS + 1);
  localparam int GAP_W = $clog2(WINDOW);

  typedef enum logic [1:0] {
    FRAME_IDLE,
    FRAME_RECEIVE,
    FRAME_DISCARD
  } frame_e;

  logic live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) live_q <= 1'b0;
    else live_q <= 1'b1;
  end

  // packet state
  frame_e frame_q;
  logic [TAG_W-1:0] tag_q;
  logic tail_q;
  logic faulty_q;
  logic [SUBCARRIER_W-1:0] subcarrier_q;
  logic symbol_q;
  logic [BLOCKS_W-1:0] block_q;
  logic [BLOCKS_W-1:0] count_q;
  logic double_q;
  logic wr_buffer_q;
  logic rd_buffer_q;
  logic [BUFFERS-1:0] held_q;
  logic [BUFFERS-1:0] complete_q;
  logic [RECORD_COUNT_W-1:0] records_q;

  // first beat against the waiting jobs
  logic [JOB_DEPTH-1:0] tag_match;
  logic head_match;
  logic younger_match;
  logic head_faulty;

  always_comb begin
    for (int i = 0; i < JOB_DEPTH; i++) begin
      tag_match[i] = queue_valid_i[i] && queue_job_i[i].tag == smp_tuser_i;
    end
  end

  assign head_match = tag_match[0];
  assign younger_match = |tag_match[JOB_DEPTH-1:1];
  assign head_faulty = queue_job_i[0].header_fault;

  // handshake
  logic live;
  logic idle;
  logic same_tag;
  logic block_start;
  logic block_end;
  logic packet_end;
  logic record_room;
  logic smp_ready;

  assign live = live_q && enable_i;
  assign idle = frame_q == FRAME_IDLE;
  assign same_tag = smp_tuser_i == tag_q;
  assign block_start = subcarrier_q == '0 && !symbol_q;
  assign block_end = subcarrier_q == SUBCARRIER_W'(SUBCARRIERS - 1) && symbol_q == double_q;
  assign packet_end = block_end && block_q == count_q - 1'b1;
  assign record_room = records_q != RECORD_COUNT_W'(RECORDS);

  always_comb begin
    smp_ready = 1'b0;
    if (live) begin
      unique case (frame_q)
        FRAME_IDLE: begin
          if (queue_valid_i[0] && head_match) begin
            smp_ready = record_room && (head_faulty || (next_ready_i && !held_q[wr_buffer_q]));
          end else if (queue_valid_i[0]) begin
            smp_ready = !younger_match;
          end
        end
        FRAME_RECEIVE: smp_ready = same_tag && (!block_start || !held_q[wr_buffer_q]);
        default: smp_ready = same_tag;
      endcase
    end
  end

  assign smp_tready_o = smp_ready;

  logic accept;
  logic take;
  logic start;
  logic orphan;
  logic close;
  logic cut;
  logic cut_receive;
  logic data_beat;
  logic discard_beat;

  assign accept = smp_tvalid_i && smp_ready;
  assign take = accept && idle && head_match;
  assign start = take && !head_faulty;
  assign orphan = accept && idle && !head_match;
  assign close = live && idle && smp_tvalid_i && queue_valid_i[0] && !head_match && younger_match
      && record_room;
  // a beat with another tag ends the packet in the cycle it is shown and is held there, so it
  // meets the job queue as a first beat in the next cycle.
  assign cut = live && smp_tvalid_i && !idle && !same_tag;
  assign cut_receive = cut && frame_q == FRAME_RECEIVE;
  assign data_beat = start || (accept && frame_q == FRAME_RECEIVE);
  assign discard_beat = accept && frame_q == FRAME_DISCARD;

  // end of a job's packet
  logic job_end;
  logic framing;
  logic abandon;
  logic faulty_end;
  logic tag_fault;
  logic record_end;
  logic [BLOCKS_W-1:0] end_good;
  logic [FAULT_W-1:0] end_faults;

  assign job_end = (data_beat && (smp_tlast_i || packet_end)) || cut_receive;
  assign framing = data_beat && smp_tlast_i != packet_end;
  assign abandon = (data_beat && smp_tlast_i && !block_end) || (cut_receive && !block_start);
  assign faulty_end = faulty_q && ((discard_beat && smp_tlast_i) || cut);
  assign tag_fault = cut_receive || (faulty_q && cut);
  assign record_end = (job_end && !start) || faulty_end;
  assign end_good = block_q + BLOCKS_W'(data_beat && block_end);

  always_comb begin
    end_faults = '0;
    end_faults[FAULT_FRAMING] = framing;
    end_faults[FAULT_TAG] = tag_fault;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_q  <= FRAME_IDLE;
      tag_q    <= '0;
      tail_q   <= 1'b0;
      faulty_q <= 1'b0;
    end else if (take || orphan) begin
      frame_q <= smp_tlast_i ? FRAME_IDLE : (start ? FRAME_RECEIVE : FRAME_DISCARD);
      tag_q <= smp_tuser_i;
      tail_q <= 1'b0;
      faulty_q <= take && head_faulty && !smp_tlast_i;
    end else if (cut || (discard_beat && smp_tlast_i)) begin
      frame_q  <= FRAME_IDLE;
      faulty_q <= 1'b0;
    end else if (job_end) begin
      // a last expected beat without TLAST leaves a tail that is dropped up to its TLAST
      frame_q <= smp_tlast_i ? FRAME_IDLE : FRAME_DISCARD;
      tail_q  <= !smp_tlast_i;
    end
  end

  // position in the packet
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      subcarrier_q <= '0;
      symbol_q <= 1'b0;
      block_q <= '0;
    end else if (job_end) begin
      subcarrier_q <= '0;
      symbol_q <= 1'b0;
      block_q <= '0;
    end else if (data_beat) begin
      if (subcarrier_q == SUBCARRIER_W'(SUBCARRIERS - 1)) begin
        subcarrier_q <= '0;
        symbol_q <= !block_end;
        if (block_end) block_q <= block_q + 1'b1;
      end else begin
        subcarrier_q <= subcarrier_q + 1'b1;
      end
    end
  end

  // current job
  logic type2_q;
  logic [LAYERS-1:0] layer_mask_q;
  logic [LAYERS-1:0][GROUP_W-1:0] layer_group_q;
  logic [LAYERS-1:0] layer_wf_q;
  logic [LAYERS-1:0] layer_wt_q;
  logic [GROUPS-1:0] group_used_q;
  logic [ANTENNAS-1:0] antenna_mask_q;
  logic [LAYERS-1:0] head_layer_mask;
  logic [ANTENNAS-1:0] head_antenna_mask;

  always_comb begin
    for (int l = 0; l < LAYERS; l++) begin
      head_layer_mask[l] = LAYERS_W'(l) < queue_job_i[0].layers;
    end
    for (int a = 0; a < ANTENNAS; a++) begin
      head_antenna_mask[a] = ANT_W'(a) < queue_job_i[0].antennas;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q  <= '0;
      double_q <= 1'b0;
    end else if (start) begin
      count_q  <= queue_job_i[0].count;
      double_q <= queue_job_i[0].double_symbol;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      type2_q <= queue_job_i[0].type2;
      layer_mask_q <= head_layer_mask;
      layer_group_q <= queue_job_i[0].layer_group;
      layer_wf_q <= queue_job_i[0].layer_wf;
      layer_wt_q <= queue_job_i[0].layer_wt;
      group_used_q <= queue_job_i[0].group_used;
      antenna_mask_q <= head_antenna_mask;
    end
  end

  // block sums
  logic done_valid;
  logic done_buffer;
  logic sums_busy;
  nks_dmrs_despread_t read_sums;
  nks_dmrs_energy_t read_energy;
  logic read_buffer_q;

  nks_dmrs_despread_sums #(
      .chunk_t(chunk_t)
  ) u_sums (
      .clk(clk),
      .rst_n(rst_n),
      .beat_valid_i(data_beat),
      .beat_data_i(smp_tdata_i),
      .beat_chunk_i(start ? head_chunk_i : chunk_i),
      .beat_subcarrier_i(subcarrier_q),
      .beat_symbol_i(symbol_q),
      .beat_buffer_i(wr_buffer_q),
      .beat_first_i(block_start),
      .beat_last_i(block_end),
      .type2_i(start ? queue_job_i[0].type2 : type2_q),
      .layer_mask_i(start ? head_layer_mask : layer_mask_q),
      .layer_group_i(start ? queue_job_i[0].layer_group : layer_group_q),
      .layer_wf_i(start ? queue_job_i[0].layer_wf : layer_wf_q),
      .layer_wt_i(start ? queue_job_i[0].layer_wt : layer_wt_q),
      .group_used_i(start ? queue_job_i[0].group_used : group_used_q),
      .antenna_mask_i(start ? head_antenna_mask : antenna_mask_q),
      .done_valid_o(done_valid),
      .done_buffer_o(done_buffer),
      .read_buffer_i(read_buffer_q),
      .sums_o(read_sums),
      .energy_o(read_energy),
      .busy_o(sums_busy)
  );

  // jobs that owe tokens, oldest first
  logic [RECORD_W-1:0] record_wr_q;
  logic [RECORD_W-1:0] record_rd_q;
  logic [RECORD_W-1:0] record_young;
  job_t record_job_q[RECORDS];
  logic [RECORDS-1:0] record_ended_q;
  logic [BLOCKS_W-1:0] record_good_q[RECORDS];
  logic [FAULT_W-1:0] record_faults_q[RECORDS];
  logic push;
  logic pop;
  logic [FAULT_W-1:0] push_faults;

  assign push = take || close;
  assign record_young = record_wr_q - 1'b1;

  always_comb begin
    push_faults = '0;
    push_faults[FAULT_HEADER] = head_faulty;
    push_faults[FAULT_FRAMING] = close || framing;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_wr_q <= '0;
      record_rd_q <= '0;
      records_q <= '0;
      record_ended_q <= '0;
      for (int r = 0; r < RECORDS; r++) begin
        record_good_q[r]   <= '0;
        record_faults_q[r] <= '0;
      end
    end else begin
      if (push) begin
        record_ended_q[record_wr_q] <= close || smp_tlast_i;
        record_good_q[record_wr_q] <= '0;
        record_faults_q[record_wr_q] <= push_faults;
        record_wr_q <= record_wr_q + 1'b1;
      end else if (record_end) begin
        record_ended_q[record_young]  <= 1'b1;
        record_good_q[record_young]   <= end_good;
        record_faults_q[record_young] <= record_faults_q[record_young] | end_faults;
      end
      if (pop) record_rd_q <= record_rd_q + 1'b1;
      records_q <= records_q + RECORD_COUNT_W'(push) - RECORD_COUNT_W'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push) record_job_q[record_wr_q] <= queue_job_i[0];
  end

  // next token of the oldest record
  job_t head_job;
  logic head_ended;
  logic [BLOCKS_W-1:0] head_good;
  logic [BLOCKS_W-1:0] next_block_q;
  logic buffer_ready;
  nks_dmrs_kind_e kind;
  logic token_ready;
  logic job_first;
  logic job_last;
  logic last_block;
  logic block_last;

  assign head_job = record_job_q[record_rd_q];
  assign head_ended = record_ended_q[record_rd_q];
  assign head_good = record_good_q[record_rd_q];
  // sums are complete as the block's last beat reaches the energy accumulators
  assign buffer_ready = complete_q[rd_buffer_q] || (done_valid && done_buffer == rd_buffer_q);
  assign last_block = next_block_q == head_job.count - 1'b1;
  assign job_first = next_block_q == '0;

  always_comb begin
    if (head_job.header_fault) begin
      kind = TOKEN_REPORT;
      token_ready = head_ended;
    end else if (!head_ended || next_block_q < head_good) begin
      kind = TOKEN_BLOCK;
      token_ready = buffer_ready;
    end else begin
      kind = TOKEN_POISON;
      token_ready = 1'b1;
    end
    job_last = kind == TOKEN_REPORT || last_block;
    block_last = kind != TOKEN_REPORT && (last_block
        || (kind == TOKEN_BLOCK && head_ended && next_block_q + 1'b1 == head_good));
  end

  // admission
  logic admit;
  logic admit_block;
  logic takes_credit;
  logic [GAP_W-1:0] gap_q;
  logic [CREDIT_W-1:0] chan_free_q;
  logic [REPORT_W-1:0] report_free_q;

  assign takes_credit = kind != TOKEN_REPORT;
  assign admit = records_q != '0 && token_ready && gap_q == '0
      && (!takes_credit || chan_free_q != '0) && (!job_first || report_free_q != '0);
  assign admit_block = admit && kind == TOKEN_BLOCK;
  assign pop = admit && job_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_q <= '0;
      chan_free_q <= CREDIT_W'(CHAN_CREDITS);
      report_free_q <= REPORT_W'(REPORT_DEPTH);
      next_block_q <= '0;
    end else begin
      if (admit) gap_q <= GAP_W'(WINDOW - 1);
      else if (gap_q != '0) gap_q <= gap_q - 1'b1;

      chan_free_q   <= chan_free_q - CREDIT_W'(admit && takes_credit) + CREDIT_W'(chan_credit_i);
      report_free_q <= report_free_q - REPORT_W'(admit && job_first) + REPORT_W'(report_credit_i);

      if (admit) next_block_q <= job_last ? '0 : next_block_q + 1'b1;
    end
  end

  // accumulator buffers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_buffer_q <= 1'b0;
      rd_buffer_q <= 1'b0;
      held_q <= '0;
      complete_q <= '0;
    end else begin
      for (int b = 0; b < BUFFERS; b++) begin
        if (abandon && wr_buffer_q == 1'(b)) held_q[b] <= 1'b0;
        else if (data_beat && block_start && wr_buffer_q == 1'(b)) held_q[b] <= 1'b1;
        else if (admit_block && rd_buffer_q == 1'(b)) held_q[b] <= 1'b0;

        if (admit_block && rd_buffer_q == 1'(b)) complete_q[b] <= 1'b0;
        else if (done_valid && done_buffer == 1'(b)) complete_q[b] <= 1'b1;
      end
      if (data_beat && block_end) wr_buffer_q <= !wr_buffer_q;
      if (admit_block) rd_buffer_q <= !rd_buffer_q;
    end
  end

  // admitted token
  logic admit_q;
  nks_dmrs_token_t token_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admit_q <= 1'b0;
      read_buffer_q <= 1'b0;
    end else begin
      admit_q <= admit;
      if (admit) read_buffer_q <= rd_buffer_q;
    end
  end

  always_ff @(posedge clk) begin
    if (admit) begin
      token_q.kind <= kind;
      token_q.job_first <= job_first;
      token_q.job_last <= job_last;
      token_q.block_last <= block_last;
      token_q.block <= next_block_q;
      token_q.faults <= record_faults_q[record_rd_q];
      token_q.job <= head_job;
    end
  end

  always_comb begin
    admit_o = '0;
    admit_o.token = token_q;
    if (token_q.kind == TOKEN_BLOCK) begin
      admit_o.sums   = read_sums;
      admit_o.energy = read_energy;
    end
  end

  assign admit_valid_o = admit_q;

  // errors
  logic framing_error_q;
  logic orphan_error_q;
  logic tag_error_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      framing_error_q <= 1'b0;
      orphan_error_q  <= 1'b0;
      tag_error_q     <= 1'b0;
    end else begin
      framing_error_q <= close || framing;
      orphan_error_q  <= orphan;
      tag_error_q     <= tag_fault;
    end
  end

  assign take_o = take;
  assign drop_o = close;
  assign advance_o = data_beat && block_end;
  assign framing_error_o = framing_error_q;
  assign orphan_error_o = orphan_error_q;
  assign tag_error_o = tag_error_q;
  assign chan_free_o = chan_free_q;
  assign report_free_o = report_free_q;
  assign busy_o = frame_q == FRAME_RECEIVE || (frame_q == FRAME_DISCARD && !tail_q)
      || held_q != '0 || records_q != '0 || admit_q || sums_busy;

  // entries behind the head are matched by tag only
  logic unused;

  always_comb begin
    unused = 1'b0;
    for (int i = 1; i < JOB_DEPTH; i++) unused ^= ^queue_job_i[i];
  end

`ifndef SYNTHESIS

  // checks start at the first edge after reset, since the clock may stand still through it
  logic checks_on_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) checks_on_q <= 1'b0;
    else checks_on_q <= 1'b1;
  end

  quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !smp_tready_o);

  logic [SMP_DATA_W+SMP_USER_W:0] smp_beat;
  logic smp_stall;

  assign smp_beat  = {smp_tdata_i, smp_tuser_i, smp_tlast_i};
  assign smp_stall = smp_tvalid_i && !smp_tready_o;

  sample_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) smp_stall |=> smp_tvalid_i);

  sample_beat_held :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) smp_stall |=> $stable(
      smp_beat
  ));

  queue_entries_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    ((queue_valid_i >> 1) & ~queue_valid_i) == '0);

  take_with_prepared_job :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    take_o && !queue_job_i[0].header_fault |-> next_ready_i);

  pop_of_waiting_job :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    take_o || drop_o |-> queue_valid_i[0]);

  take_or_drop :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) !(take_o && drop_o));

  record_bounds :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    records_q <= RECORD_COUNT_W'(RECORDS));

  push_with_room :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) push |-> record_room);

  admission_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    admit_valid_o |=> !admit_valid_o [* WINDOW - 1]);

  channel_credit_bounds :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    chan_free_q <= CREDIT_W'(CHAN_CREDITS));

  report_credit_bounds :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    report_free_q <= REPORT_W'(REPORT_DEPTH));

  no_channel_credit_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    chan_credit_i && !(admit && takes_credit) |-> chan_free_q < CREDIT_W'(CHAN_CREDITS));

  no_report_credit_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    report_credit_i && !(admit && job_first) |-> report_free_q < REPORT_W'(REPORT_DEPTH));

  admit_with_channel_credit :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    admit && takes_credit |-> chan_free_q != '0);

  admit_with_report_entry :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    admit && job_first |-> report_free_q != '0);

  block_into_free_buffer :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    data_beat && block_start |-> !held_q[wr_buffer_q] && !complete_q[wr_buffer_q]);

  block_continues_in_buffer :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    data_beat && !block_start |-> held_q[wr_buffer_q]);

  complete_only_held :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    (complete_q & ~held_q) == '0);

  position_in_packet :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    frame_q == FRAME_RECEIVE |-> block_q < count_q);

  // a block's last beat has been taken before its token is admitted
  logic [BUFFERS-1:0] filled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filled_q <= '0;
    end else begin
      for (int b = 0; b < BUFFERS; b++) begin
        if (admit_block && rd_buffer_q == 1'(b)) filled_q[b] <= 1'b0;
        else if (data_beat && block_end && wr_buffer_q == 1'(b)) filled_q[b] <= 1'b1;
      end
    end
  end

  block_after_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    admit_block |-> filled_q[rd_buffer_q]);

  // tokens of a job run in block order and jobs follow one another
  logic order_open_q;
  logic [BLOCKS_W-1:0] order_block_q;
  logic [TAG_W-1:0] order_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_open_q  <= 1'b0;
      order_block_q <= '0;
      order_tag_q   <= '0;
    end else if (admit_valid_o) begin
      order_open_q  <= !admit_o.token.job_last;
      order_block_q <= admit_o.token.block;
      order_tag_q   <= admit_o.token.job.tag;
    end
  end

  token_starts_job :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    admit_valid_o |-> admit_o.token.job_first == !order_open_q);

  token_follows_block :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    admit_valid_o && order_open_q |-> admit_o.token.block == order_block_q + 1'b1
        && admit_o.token.job.tag == order_tag_q);

  last_token_ends_job :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    admit_valid_o && admit_o.token.kind != TOKEN_REPORT
        |-> admit_o.token.job_last == (admit_o.token.block == admit_o.token.job.count - 1'b1));

`endif

endmodule
