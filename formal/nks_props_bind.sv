module nks_out_props
  import nks_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input nks_beat_t beat_i,
    input logic llr_tvalid,
    input logic llr_tready,
    input logic [LLR_DATA_W-1:0] llr_tdata,
    input logic [LLR_USER_W-1:0] llr_tuser,
    input logic llr_tlast,
    input logic credit_o,
    input logic release_o,
    input logic [SLOT_W-1:0] release_slot_o,
    input logic [OUT_DEPTH-1:0] occupied_q
);

  localparam int COUNT_W = VID_W + 1;
  localparam logic [COUNT_W-1:0] DEPTH = COUNT_W'(OUT_DEPTH);
  localparam int WORD_W = LLR_DATA_W + LLR_USER_W + 1;

  logic [COUNT_W-1:0] written_q;
  logic [COUNT_W-1:0] presented_q;
  logic [COUNT_W-1:0] accepted_q;
  logic [COUNT_W-1:0] credited_q;
  logic valid_q;
  logic taken_q;
  logic [WORD_W-1:0] shadow_q[OUT_DEPTH];
  logic taken;
  logic presented;
  logic waiting;
  logic [COUNT_W-1:0] read_count;
  logic [COUNT_W-1:0] port_sequence;
  logic [COUNT_W-1:0] occupancy;
  logic [WORD_W-1:0] word;

  assign taken = llr_tvalid && llr_tready;
  assign presented = llr_tvalid && (!valid_q || taken_q);
  assign read_count = presented_q + COUNT_W'(presented);
  assign port_sequence = read_count - 1'b1;
  assign waiting = written_q != read_count;
  assign word = {llr_tdata, llr_tuser, llr_tlast};

  always_comb begin
    occupancy = '0;
    for (int entry = 0; entry < OUT_DEPTH; entry++) begin
      occupancy = occupancy + COUNT_W'(occupied_q[entry]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
      presented_q <= '0;
      accepted_q <= '0;
      credited_q <= '0;
      valid_q <= 1'b0;
      taken_q <= 1'b0;
    end else begin
      written_q <= written_q + COUNT_W'(beat_i.valid);
      presented_q <= read_count;
      accepted_q <= accepted_q + COUNT_W'(taken);
      credited_q <= credited_q + COUNT_W'(credit_o);
      valid_q <= llr_tvalid;
      taken_q <= taken;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_i.valid) shadow_q[beat_i.vid] <= {beat_i.data, beat_i.user, beat_i.last};
  end

  // checks start at the first edge after reset, since the clock may stand still through it
  logic checks_on_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) checks_on_q <= 1'b0;
    else checks_on_q <= 1'b1;
  end

  // order and count
  out_beat_in_vid_order :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    llr_tvalid |-> word == shadow_q[port_sequence[VID_W-1:0]]);

  out_write_in_vid_order :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    beat_i.valid |-> beat_i.vid == written_q[VID_W-1:0]);

  out_unread_writes_fit :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    written_q - read_count <= DEPTH);

  out_occupancy_is_unread_writes :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    occupancy == written_q - read_count);

  out_one_beat_at_port :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    read_count - accepted_q == COUNT_W'(llr_tvalid));

  // credits
  out_credits_match_free_entries :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    written_q - credited_q == occupancy + COUNT_W'(llr_tvalid) + COUNT_W'(credit_o));

  out_credit_per_beat :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) credit_o == taken_q);

  out_release_on_bound_write :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    release_o == (beat_i.valid && beat_i.bound) && (!release_o || release_slot_o == beat_i.slot));

  // handshake and progress
  out_stalled_beat_held :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    llr_tvalid && !llr_tready |=> llr_tvalid && $stable(
      word
  ));

  out_waiting_beat_presented :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    waiting && (llr_tready || !llr_tvalid) |=> presented);

  out_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !llr_tvalid);

endmodule

module nks_ring_props
  import nks_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic alloc_i,
    input logic [SLOT_W-1:0] alloc_ptr_o,
    input logic bind_i,
    input logic [SLOT_W-1:0] bind_slot_i,
    input logic release_i,
    input logic [SLOT_W-1:0] release_slot_i,
    input logic [SLOTS-1:0] live_o,
    input logic [SLOTS-1:0] ready_o,
    input logic [SLOTS-1:0][1:0] state,
    input logic [SLOTS-1:0] pending_q
);

  localparam int COUNT_W = VID_W + 1;
  localparam logic [1:0] STATE_FREE = 2'd0;
  localparam logic [1:0] STATE_CLOSED = 2'd3;

  logic [COUNT_W-1:0] in_flight_q [SLOTS];
  logic [ SLOT_W-1:0] allocated_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < SLOTS; s++) in_flight_q[s] <= '0;
      allocated_q <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        in_flight_q[s] <= in_flight_q[s] + COUNT_W'(bind_i && bind_slot_i == SLOT_W'(s))
            - COUNT_W'(release_i && release_slot_i == SLOT_W'(s));
      end
      if (alloc_i) allocated_q <= allocated_q + 1'b1;
    end
  end

  logic checks_on_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) checks_on_q <= 1'b0;
    else checks_on_q <= 1'b1;
  end

  // ownership and freeing
  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    ring_free_slot_owns_nothing :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
      state[s] == STATE_FREE |-> in_flight_q[s] == '0);

    ring_alloc_owns_nothing :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
      alloc_i && alloc_ptr_o == SLOT_W'(s) |-> in_flight_q[s] == '0);

    ring_idle_closed_slot_freed :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
      state[s] == STATE_CLOSED && in_flight_q[s] == '0 && !pending_q[s]
          |=> state[s] == STATE_FREE);
  end

  ring_bind_only_live :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    bind_i |-> live_o[bind_slot_i]);

  for (genvar s = 0; s < SLOTS; s++) begin : g_ready
    ring_ready_when_loaded :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
      ready_o[s] == (state[s] != STATE_FREE && !pending_q[s]));
  end

  ring_alloc_in_ring_order :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) alloc_ptr_o == allocated_q);

endmodule

module nks_admit_props
  import nks_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic adm_valid,
    input logic credit_i,
    input logic [$clog2(OUT_DEPTH+1)-1:0] free_credits_o,
    input logic admit,
    input logic head_valid,
    input logic head_unmatched,
    input logic [SLOT_W-1:0] head_slot,
    input logic vec_tready,
    input logic [TAG_W-1:0] vec_tuser,
    input logic vec_tlast,
    input logic [SLOTS-1:0][TAG_W-1:0] slot_tag,
    input logic [SLOT_W-1:0] oldest_i,
    input logic [SLOTS-1:0] live_i,
    input logic [SLOTS-1:0] ready_i,
    input logic bind_o,
    input logic [SLOT_W-1:0] bind_slot_o,
    input logic close_o,
    input logic [SLOT_W:0] close_count_o,
    input logic err_unmatched_o
);

  localparam int COUNT_W = VID_W + 1;
  localparam int CREDIT_W = $clog2(OUT_DEPTH + 1);
  localparam logic [COUNT_W-1:0] DEPTH = COUNT_W'(OUT_DEPTH);

  logic [COUNT_W-1:0] admitted_q;
  logic [COUNT_W-1:0] returned_q;
  logic [2:0] since_admit_q;
  logic [2:0] waited_q;
  logic head_ready;
  logic [SLOTS-1:0] tag_live;
  logic [SLOTS-1:0] tag_before_target;

  assign head_ready = head_valid && (head_unmatched || ready_i[head_slot]) && free_credits_o != '0;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      tag_live[s] = live_i[s] && slot_tag[s] == vec_tuser;
      tag_before_target[s] = tag_live[s]
          && SLOT_W'(SLOT_W'(s) - oldest_i) < SLOT_W'(bind_slot_o - oldest_i);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admitted_q <= '0;
      returned_q <= '0;
      since_admit_q <= 3'd7;
      waited_q <= '0;
    end else begin
      admitted_q <= admitted_q + COUNT_W'(adm_valid);
      returned_q <= returned_q + COUNT_W'(credit_i);
      if (adm_valid) since_admit_q <= 3'd1;
      else if (since_admit_q != 3'd7) since_admit_q <= since_admit_q + 1'b1;
      if (head_ready && !admit) waited_q <= waited_q + 1'b1;
      else waited_q <= '0;
    end
  end

  logic checks_on_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) checks_on_q <= 1'b0;
    else checks_on_q <= 1'b1;
  end

  // binding at the handshake
  admit_bind_oldest_live_tag :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    bind_o |-> tag_live[bind_slot_o] && tag_before_target == '0);

  admit_unmatched_without_live_tag :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    err_unmatched_o |-> tag_live == '0);

  admit_no_vector_without_live_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    live_i == '0 |-> !vec_tready);

  admit_last_closes_bound_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    bind_o && vec_tlast |-> close_o
        && close_count_o == {1'b0, SLOT_W'(bind_slot_o - oldest_i)} + 1'b1);

  admit_only_loaded :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    admit |-> head_unmatched || ready_i[head_slot]);

  // spacing, credits and progress
  admit_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    adm_valid |-> since_admit_q >= 3'(PERIOD));

  admit_credits_in_range :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    free_credits_o <= CREDIT_W'(OUT_DEPTH));

  admit_credits_match_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    COUNT_W'(free_credits_o) == DEPTH - (admitted_q - returned_q) - COUNT_W'(adm_valid));

  admit_ready_head_admitted :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) waited_q < 3'(PERIOD));

endmodule

module nks_ctx_props
  import nks_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ctx_tready,
    input logic vec_tready,
    input logic pready,
    input logic adm_valid
);

  logic reset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_q <= 1'b1;
    else reset_q <= 1'b0;
  end

  ctx_streams_closed_in_reset :
  assert property (@(posedge clk) !rst_n || reset_q |-> !ctx_tready && !vec_tready);

  ctx_quiet_in_reset :
  assert property (@(posedge clk) !rst_n || reset_q |-> !pready && !adm_valid);

  ctx_apb_ready_after_first_edge :
  assert property (@(posedge clk) rst_n && !reset_q |-> pready);

endmodule

module nks_merge_props
  import nks_pkg::*;
#(
    parameter int K_MAX = 16
) (
    input logic clk,
    input logic rst_n,
    input nks_kids_t kids_i,
    input logic slot_last,
    input nks_node_t node_o,
    input nks_tok_t tok_o,
    input logic [1:0] bank_fill,
    input logic [1:0] bank_retire,
    input logic [1:0][1:0] bank_state
);

  localparam logic [1:0] BANK_IDLE = 2'd0;
  localparam logic [1:0] BANK_FILL = 2'd1;

  logic previous_live_q;
  metric_t previous_metric_q;
  logic [K_W-1:0] burst_k_q;
  logic [K_W-1:0] survivors_q;
  logic [K_W-1:0] survivors;
  logic [K_W-1:0] burst_k;

  assign burst_k   = tok_o.valid ? tok_o.k : burst_k_q;
  assign survivors = (node_o.first ? '0 : survivors_q) + K_W'(node_o.valid && node_o.live);

  // smallest first child of each parent burst, matched to its survivor burst
  metric_t burst_min_q[2];
  metric_t candidate;
  logic fill_side_q;
  logic out_side_q;

  assign candidate = kids_i.node.live ? kids_i.key : METRIC_MAX;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_side_q <= 1'b0;
      out_side_q  <= 1'b0;
    end else begin
      if (kids_i.node.valid && slot_last) fill_side_q <= !fill_side_q;
      if (node_o.valid && node_o.first) out_side_q <= !out_side_q;
    end
  end

  always_ff @(posedge clk) begin
    if (kids_i.node.valid && (kids_i.node.first || candidate < burst_min_q[fill_side_q])) begin
      burst_min_q[fill_side_q] <= candidate;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      previous_live_q <= 1'b0;
      previous_metric_q <= '0;
      burst_k_q <= '0;
      survivors_q <= '0;
    end else if (node_o.valid) begin
      previous_live_q <= node_o.live;
      previous_metric_q <= node_o.metric;
      burst_k_q <= burst_k;
      survivors_q <= survivors;
    end
  end

  logic checks_on_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) checks_on_q <= 1'b0;
    else checks_on_q <= 1'b1;
  end

  merge_survivors_sorted :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    node_o.valid && !node_o.first && node_o.live |-> previous_live_q
        && node_o.metric >= previous_metric_q);

  merge_first_is_smallest :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    node_o.valid && node_o.first && node_o.live |-> node_o.metric == burst_min_q[out_side_q]);

  merge_at_most_k :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    node_o.valid |-> survivors <= burst_k && survivors <= K_W'(K_MAX));

  merge_one_bank_retires :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    !(bank_retire[0] && bank_retire[1]));

  for (genvar b = 0; b < 2; b++) begin : g_bank
    merge_fill_into_free_bank :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
      bank_fill[b] |-> bank_state[b] == BANK_IDLE || bank_state[b] == BANK_FILL);
  end

endmodule

bind nks_out nks_out_props u_out_props (
    .clk(clk),
    .rst_n(rst_n),
    .beat_i(beat_i),
    .llr_tvalid(llr_tvalid),
    .llr_tready(llr_tready),
    .llr_tdata(llr_tdata),
    .llr_tuser(llr_tuser),
    .llr_tlast(llr_tlast),
    .credit_o(credit_o),
    .release_o(release_o),
    .release_slot_o(release_slot_o),
    .occupied_q(occupied_q)
);

bind nks_ctx_ring nks_ring_props u_ring_props (
    .clk(clk),
    .rst_n(rst_n),
    .alloc_i(alloc_i),
    .alloc_ptr_o(alloc_ptr_o),
    .bind_i(bind_i),
    .bind_slot_i(bind_slot_i),
    .release_i(release_i),
    .release_slot_i(release_slot_i),
    .live_o(live_o),
    .ready_o(ready_o),
    .state({
      state_q[7], state_q[6], state_q[5], state_q[4], state_q[3], state_q[2], state_q[1], state_q[0]
    }),
    .pending_q(pending_q)
);

bind nks_admit nks_admit_props u_admit_props (
    .clk(clk),
    .rst_n(rst_n),
    .adm_valid(adm_o.valid),
    .credit_i(credit_i),
    .free_credits_o(free_credits_o),
    .admit(admit),
    .head_valid(filled_q[0]),
    .head_unmatched(head.unmatched),
    .head_slot(head.slot),
    .vec_tready(vec_tready),
    .vec_tuser(vec_tuser),
    .vec_tlast(vec_tlast),
    .slot_tag({
      slot_i[7].tag,
      slot_i[6].tag,
      slot_i[5].tag,
      slot_i[4].tag,
      slot_i[3].tag,
      slot_i[2].tag,
      slot_i[1].tag,
      slot_i[0].tag
    }),
    .oldest_i(oldest_i),
    .live_i(live_i),
    .ready_i(ready_i),
    .bind_o(bind_o),
    .bind_slot_o(bind_slot_o),
    .close_o(close_o),
    .close_count_o(close_count_o),
    .err_unmatched_o(err_unmatched_o)
);

bind nks_ctx nks_ctx_props u_ctx_props (
    .clk(clk),
    .rst_n(rst_n),
    .ctx_tready(ctx_tready),
    .vec_tready(vec_tready),
    .pready(pready),
    .adm_valid(adm_o.valid)
);

bind nks_merge nks_merge_props #(
    .K_MAX(int'(CFG.k_max))
) u_merge_props (
    .clk(clk),
    .rst_n(rst_n),
    .kids_i(kids_i),
    .slot_last(slot_last),
    .node_o(node_o),
    .tok_o(tok_o),
    .bank_fill({g_bank[1].u_bank.fill_valid, g_bank[0].u_bank.fill_valid}),
    .bank_retire(bank_retire),
    .bank_state({g_bank[1].u_bank.state_q, g_bank[0].u_bank.state_q})
);
