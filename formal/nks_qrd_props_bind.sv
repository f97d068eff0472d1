module nks_qrd_ring_props
  import nks_qrd_pkg::*;
#(
    parameter int RING_SLOTS = SLOTS,
    parameter int OPEN_LIMIT = DET_SLOTS,
    parameter int VECTOR_CREDITS = VEC_DEPTH,
    localparam int PENDING_W = $clog2(RX_DEPTH + VECTOR_CREDITS + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic enable_i,
    input logic rx_tvalid_i,
    input logic rx_tready_o,
    input logic [RX_DATA_W-1:0] rx_tdata_i,
    input logic [RX_USER_W-1:0] rx_tuser_i,
    input logic rx_tlast_i,
    input logic alloc_valid_i,
    input logic [TAG_W-1:0] alloc_tag_i,
    input logic alloc_ready_o,
    input logic [SLOT_W-1:0] alloc_slot_o,
    input logic [SEQ_W-1:0] alloc_seq_o,
    input logic head_valid_o,
    input nks_qrd_bind_t head_o,
    input logic head_pop_i,
    input logic [RING_SLOTS-1:0] slot_left_o,
    input logic left_valid_i,
    input logic [SLOT_W-1:0] left_slot_i,
    input logic zdone_valid_i,
    input logic [SLOT_W-1:0] zdone_slot_i,
    input logic barrier_valid_o,
    input logic [SEQ_W-1:0] barrier_seq_o,
    input logic stale_err_o,
    input logic unmatched_err_o,
    input logic [3:0] free_slots_o,
    input logic [RING_SLOTS-1:0] allocated_q,
    input logic [RING_SLOTS-1:0] open_q,
    input logic [RING_SLOTS-1:0] left_q,
    input logic [RING_SLOTS-1:0] closing,
    input logic [PENDING_W-1:0] pending_q[RING_SLOTS],
    input logic found,
    input logic [SLOT_W-1:0] target
);

  localparam int NUMBER_W = 32;
  localparam int PENDING_MAX = RX_DEPTH + VECTOR_CREDITS;
  localparam int OPEN_W = $clog2(RING_SLOTS + 1);
  localparam int QUEUED_W = $clog2(RX_DEPTH + 1);
  localparam int QUEUE_INDEX_W = $clog2(RX_DEPTH);

  // shadow slots, ordered by allocation number instead of ring position
  logic [RING_SLOTS-1:0] shadow_allocated_q;
  logic [RING_SLOTS-1:0] shadow_open_q;
  logic [RING_SLOTS-1:0] shadow_left_q;
  logic [TAG_W-1:0] tag_q[RING_SLOTS];
  logic [NUMBER_W-1:0] number_q[RING_SLOTS];
  logic [NUMBER_W-1:0] bound_q[RING_SLOTS];
  logic [NUMBER_W-1:0] allocations_q;
  logic [SLOT_W-1:0] next_slot_q;

  // binding rules on the shadow states at the start of the cycle
  logic push;
  logic [NUMBER_W-1:0] age[RING_SLOTS];
  logic [RING_SLOTS-1:0] match;
  logic [OPEN_W-1:0] open_count;
  logic oldest_valid;
  logic [SLOT_W-1:0] oldest_slot;
  logic [NUMBER_W-1:0] oldest_age;
  logic younger_found;
  logic [SLOT_W-1:0] younger_slot;
  logic [NUMBER_W-1:0] younger_age;
  logic expected_found;
  logic expected_stale;
  logic [SLOT_W-1:0] expected_target;
  logic [RING_SLOTS-1:0] close_set;
  logic expected_ready;

  assign push = rx_tvalid_i && rx_tready_o;

  always_comb begin
    open_count   = '0;
    oldest_valid = 1'b0;
    oldest_slot  = '0;
    oldest_age   = '0;
    for (int s = 0; s < RING_SLOTS; s++) begin
      age[s] = allocations_q - number_q[s];
      match[s] = shadow_open_q[s] && tag_q[s] == rx_tuser_i;
      open_count = open_count + OPEN_W'(shadow_open_q[s]);
      if (shadow_open_q[s] && (!oldest_valid || age[s] > oldest_age)) begin
        oldest_valid = 1'b1;
        oldest_slot  = SLOT_W'(s);
        oldest_age   = age[s];
      end
    end

    younger_found = 1'b0;
    younger_slot  = '0;
    younger_age   = '0;
    for (int s = 0; s < RING_SLOTS; s++) begin
      if (match[s] && SLOT_W'(s) != oldest_slot && (!younger_found || age[s] > younger_age)) begin
        younger_found = 1'b1;
        younger_slot  = SLOT_W'(s);
        younger_age   = age[s];
      end
    end

    if (oldest_valid && match[oldest_slot]) begin
      expected_found  = 1'b1;
      expected_stale  = 1'b0;
      expected_target = oldest_slot;
    end else if (younger_found) begin
      expected_found  = 1'b1;
      expected_stale  = 1'b1;
      expected_target = younger_slot;
    end else begin
      expected_found  = 1'b0;
      expected_stale  = 1'b0;
      expected_target = '0;
    end

    for (int s = 0; s < RING_SLOTS; s++) begin
      close_set[s] = push && expected_found
          && ((expected_stale && shadow_open_q[s] && age[s] > younger_age)
          || (expected_target == SLOT_W'(s) && rx_tlast_i));
    end
  end

  assign expected_ready = enable_i && !shadow_allocated_q[next_slot_q]
      && open_count < OPEN_W'(OPEN_LIMIT);

  // receive buffer
  nks_qrd_bind_t queued_q[RX_DEPTH];
  logic [QUEUED_W-1:0] queued_count_q;
  nks_qrd_bind_t incoming;

  always_comb begin
    incoming = '0;
    incoming.slot = expected_target;
    incoming.unmatched = !expected_found;
    incoming.tag = rx_tuser_i;
    incoming.last = rx_tlast_i;
    incoming.data = rx_tdata_i;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued_count_q <= '0;
    end else begin
      queued_count_q <= queued_count_q + QUEUED_W'(push) - QUEUED_W'(head_pop_i);
    end
  end

  always_ff @(posedge clk) begin
    if (head_pop_i) queued_q[0] <= queued_q[1];
    if (push) queued_q[QUEUE_INDEX_W'(queued_count_q-QUEUED_W'(head_pop_i))] <= incoming;
  end

  // shadow slot states
  logic [RING_SLOTS-1:0] freeing;

  always_comb begin
    for (int s = 0; s < RING_SLOTS; s++) begin
      freeing[s] = shadow_allocated_q[s] && !shadow_open_q[s] && shadow_left_q[s]
          && bound_q[s] == '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_allocated_q <= '0;
      shadow_open_q <= '0;
      shadow_left_q <= '0;
      for (int s = 0; s < RING_SLOTS; s++) begin
        tag_q[s] <= '0;
        number_q[s] <= '0;
        bound_q[s] <= '0;
      end
      allocations_q <= '0;
      next_slot_q   <= '0;
    end else begin
      for (int s = 0; s < RING_SLOTS; s++) begin
        if (alloc_valid_i && next_slot_q == SLOT_W'(s)) begin
          shadow_allocated_q[s] <= 1'b1;
          shadow_open_q[s] <= 1'b1;
          shadow_left_q[s] <= 1'b0;
          tag_q[s] <= alloc_tag_i;
          number_q[s] <= allocations_q;
        end else begin
          if (freeing[s]) begin
            shadow_allocated_q[s] <= 1'b0;
            shadow_left_q[s] <= 1'b0;
          end
          if (close_set[s]) shadow_open_q[s] <= 1'b0;
          if (left_valid_i && left_slot_i == SLOT_W'(s)) shadow_left_q[s] <= 1'b1;
        end
        bound_q[s] <= bound_q[s]
            + NUMBER_W'(push && expected_found && expected_target == SLOT_W'(s))
            - NUMBER_W'(zdone_valid_i && zdone_slot_i == SLOT_W'(s));
      end
      if (alloc_valid_i) begin
        allocations_q <= allocations_q + 1'b1;
        next_slot_q   <= (next_slot_q == SLOT_W'(RING_SLOTS - 1)) ? '0 : next_slot_q + 1'b1;
      end
    end
  end

  // checks start at the first edge after reset, since the clock may stand still through it
  logic checks_on_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) checks_on_q <= 1'b0;
    else checks_on_q <= 1'b1;
  end

  // ownership
  ring_alloc_ready_by_rule :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    alloc_ready_o == expected_ready);

  ring_alloc_in_ring_order :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    alloc_slot_o == next_slot_q && alloc_seq_o == allocations_q[SEQ_W-1:0]);

  ring_alloc_only_free :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    alloc_valid_i |-> !shadow_allocated_q[alloc_slot_o]);

  ring_open_limit :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    open_count <= OPEN_W'(OPEN_LIMIT));

  ring_states_follow_rules :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    allocated_q == shadow_allocated_q && open_q == shadow_open_q
        && (left_q & shadow_allocated_q) == shadow_left_q
        && (slot_left_o & shadow_allocated_q) == shadow_left_q);

  ring_free_slot_count :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    32'(free_slots_o) == RING_SLOTS - $countones(shadow_allocated_q));

  ring_bind_only_open :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    push && found |-> shadow_open_q[target]);

  ring_started_slot_owned :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    head_pop_i && !head_o.unmatched |-> shadow_allocated_q[head_o.slot]);

  ring_zdone_only_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    zdone_valid_i |-> 32'(zdone_slot_i) < RING_SLOTS && bound_q[zdone_slot_i] != '0);

  for (genvar s = 0; s < RING_SLOTS; s++) begin : g_slot
    ring_outstanding_count :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
      NUMBER_W'(pending_q[s]) == bound_q[s] && bound_q[s] <= NUMBER_W'(PENDING_MAX));
  end

  // binding
  ring_rx_ready_by_rule :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    rx_tready_o == (enable_i && shadow_open_q != '0 && 32'(queued_count_q) < RX_DEPTH));

  ring_bind_by_rules :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    push |-> found == expected_found && (!found || target == expected_target));

  ring_errors_by_rules :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    unmatched_err_o == (push && !expected_found) && barrier_valid_o == (push && !expected_found)
        && stale_err_o == (push && expected_stale));

  ring_barrier_number :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    barrier_valid_o |-> barrier_seq_o == allocations_q[SEQ_W-1:0]);

  ring_stale_closes_older :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    push && expected_found |-> closing == close_set);

  ring_head_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    head_valid_o == (queued_count_q != '0) && (!head_valid_o || head_o == queued_q[0]));

endmodule

module nks_qrd_out_props
  import nks_qrd_pkg::*;
#(
    parameter int RING_SLOTS = SLOTS,
    parameter int PACKET_BEATS = DET_BEATS,
    parameter int CONTEXT_ENTRIES = CTX_DEPTH,
    parameter int VECTOR_ENTRIES = VEC_DEPTH,
    parameter int ORDER_ENTRIES = ORDER_DEPTH,
    localparam int CTX_COUNT_W = $clog2(CONTEXT_ENTRIES) + 1,
    localparam int VEC_COUNT_W = $clog2(VECTOR_ENTRIES) + 1,
    localparam int ORD_COUNT_W = $clog2(ORDER_ENTRIES) + 1
) (
    input logic clk,
    input logic rst_n,
    input logic cbeat_valid_i,
    input nks_qrd_cbeat_t cbeat_i,
    input logic obeat_valid_i,
    input logic [ORD_DATA_W-1:0] obeat_data_i,
    input logic zbeat_valid_i,
    input nks_qrd_zbeat_t zbeat_i,
    input logic barrier_valid_i,
    input logic [SEQ_W-1:0] barrier_seq_i,
    input logic ctx_tvalid,
    input logic ctx_tready,
    input logic [CTX_DATA_W-1:0] ctx_tdata,
    input logic ctx_tlast,
    input logic vec_tvalid,
    input logic vec_tready,
    input logic [VEC_DATA_W-1:0] vec_tdata,
    input logic [VEC_USER_W-1:0] vec_tuser,
    input logic vec_tlast,
    input logic ord_tvalid,
    input logic ord_tready,
    input logic [ORD_DATA_W-1:0] ord_tdata,
    input logic left_valid_o,
    input logic [SLOT_W-1:0] left_slot_o,
    input logic ctx_credit_o,
    input logic vec_credit_o,
    input logic ord_credit_o,
    input logic [CTX_COUNT_W-1:0] ctx_count_q,
    input logic [VEC_COUNT_W-1:0] vec_count_q,
    input logic [ORD_COUNT_W-1:0] ord_count_q,
    input logic vec_unmatched
);

  localparam int NUMBER_W = 32;
  localparam int CTX_WORD_W = CTX_DATA_W + 1;
  localparam int VEC_WORD_W = 1 + VEC_DATA_W + VEC_USER_W + 1;
  localparam int PACKET_QUEUE = 1 << $clog2(RING_SLOTS + 1);
  localparam int BARRIER_QUEUE = 1 << $clog2(RX_DEPTH + VECTOR_ENTRIES + 1);

  typedef logic [NUMBER_W-1:0] number_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [SEQ_W-1:0]  seq;
  } packet_t;

  // beats written and read at each buffer, counting the beat at the port as read
  logic ctx_taken;
  logic vec_taken;
  logic ord_taken;
  logic ctx_valid_q;
  logic vec_valid_q;
  logic ord_valid_q;
  logic ctx_taken_q;
  logic vec_taken_q;
  logic ord_taken_q;
  logic ctx_new;
  logic vec_new;
  logic ord_new;
  number_t ctx_written_q;
  number_t vec_written_q;
  number_t ord_written_q;
  number_t ctx_presented_q;
  number_t vec_presented_q;
  number_t ord_presented_q;
  number_t ctx_read;
  number_t vec_read;
  number_t ord_read;

  assign ctx_taken = ctx_tvalid && ctx_tready;
  assign vec_taken = vec_tvalid && vec_tready;
  assign ord_taken = ord_tvalid && ord_tready;
  assign ctx_new   = ctx_tvalid && (!ctx_valid_q || ctx_taken_q);
  assign vec_new   = vec_tvalid && (!vec_valid_q || vec_taken_q);
  assign ord_new   = ord_tvalid && (!ord_valid_q || ord_taken_q);
  assign ctx_read  = ctx_presented_q + NUMBER_W'(ctx_new);
  assign vec_read  = vec_presented_q + NUMBER_W'(vec_new);
  assign ord_read  = ord_presented_q + NUMBER_W'(ord_new);

  // copies of every word written, and of each packet's slot and sequence number
  logic [CTX_WORD_W-1:0] ctx_shadow_q[CONTEXT_ENTRIES];
  logic [VEC_WORD_W-1:0] vec_shadow_q[VECTOR_ENTRIES];
  logic [ORD_DATA_W-1:0] ord_shadow_q[ORDER_ENTRIES];
  packet_t packet_q[PACKET_QUEUE];
  number_t packets_written_q;
  number_t packets_presented_q;
  number_t write_beat_q;
  number_t port_beat_q;
  number_t port_packet_q;
  number_t port_beat;
  number_t port_packet;

  assign port_beat = !ctx_new ? port_beat_q
      : (port_beat_q == NUMBER_W'(PACKET_BEATS - 1)) ? '0 : port_beat_q + 1'b1;
  assign port_packet = (ctx_new && port_beat == '0) ? packets_presented_q : port_packet_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_valid_q <= 1'b0;
      vec_valid_q <= 1'b0;
      ord_valid_q <= 1'b0;
      ctx_taken_q <= 1'b0;
      vec_taken_q <= 1'b0;
      ord_taken_q <= 1'b0;
      ctx_written_q <= '0;
      vec_written_q <= '0;
      ord_written_q <= '0;
      ctx_presented_q <= '0;
      vec_presented_q <= '0;
      ord_presented_q <= '0;
      packets_written_q <= '0;
      packets_presented_q <= '0;
      write_beat_q <= '0;
      port_beat_q <= NUMBER_W'(PACKET_BEATS - 1);
      port_packet_q <= '0;
    end else begin
      ctx_valid_q <= ctx_tvalid;
      vec_valid_q <= vec_tvalid;
      ord_valid_q <= ord_tvalid;
      ctx_taken_q <= ctx_taken;
      vec_taken_q <= vec_taken;
      ord_taken_q <= ord_taken;
      ctx_written_q <= ctx_written_q + NUMBER_W'(cbeat_valid_i);
      vec_written_q <= vec_written_q + NUMBER_W'(zbeat_valid_i);
      ord_written_q <= ord_written_q + NUMBER_W'(obeat_valid_i);
      ctx_presented_q <= ctx_read;
      vec_presented_q <= vec_read;
      ord_presented_q <= ord_read;
      if (cbeat_valid_i) begin
        write_beat_q <= (write_beat_q == NUMBER_W'(PACKET_BEATS - 1)) ? '0 : write_beat_q + 1'b1;
        if (write_beat_q == '0) packets_written_q <= packets_written_q + 1'b1;
      end
      port_beat_q   <= port_beat;
      port_packet_q <= port_packet;
      if (ctx_new && port_beat == '0) packets_presented_q <= packets_presented_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (cbeat_valid_i) begin
      ctx_shadow_q[ctx_written_q%CONTEXT_ENTRIES] <= {cbeat_i.data, cbeat_i.last};
      if (write_beat_q == '0) begin
        packet_q[packets_written_q%PACKET_QUEUE] <= '{slot: cbeat_i.slot, seq: cbeat_i.seq};
      end
    end
    if (zbeat_valid_i) begin
      vec_shadow_q[vec_written_q%VECTOR_ENTRIES] <= {
        zbeat_i.unmatched, zbeat_i.data, zbeat_i.tag, zbeat_i.last
      };
    end
    if (obeat_valid_i) ord_shadow_q[ord_written_q%ORDER_ENTRIES] <= obeat_data_i;
  end

  // barriers of the unmatched vectors not yet taken at the vector port
  logic [SEQ_W-1:0] barrier_q[BARRIER_QUEUE];
  number_t barriers_pushed_q;
  number_t barriers_popped_q;
  logic barrier_pop;
  number_t next_packet;
  logic [SEQ_W-1:0] next_seq;
  logic [SEQ_W-1:0] port_seq;
  logic [SEQ_W-1:0] next_ahead;
  logic [SEQ_W-1:0] port_ahead;
  logic [SEQ_W-1:0] following_ahead;
  logic held;
  logic barrier_waiting;
  logic barrier_after_port;

  assign barrier_pop = vec_taken && vec_unmatched;
  assign next_packet = packets_presented_q + NUMBER_W'(ctx_new && port_beat == '0);
  assign next_seq = packet_q[next_packet%PACKET_QUEUE].seq;
  assign port_seq = packet_q[port_packet%PACKET_QUEUE].seq;
  assign barrier_waiting = barriers_pushed_q != barriers_popped_q;
  assign next_ahead = next_seq - barrier_q[barriers_popped_q%BARRIER_QUEUE];
  assign port_ahead = port_seq - barrier_q[barriers_popped_q%BARRIER_QUEUE];
  assign following_ahead = port_seq - barrier_q[(barriers_popped_q+1)%BARRIER_QUEUE];

  // the next beat to leave the buffer is a first beat, and an earlier unmatched vector waits
  assign held = port_beat == NUMBER_W'(PACKET_BEATS - 1) && barrier_waiting && !next_ahead[SEQ_W-1];

  // the barrier that counts for a first beat taken now is the oldest not taken at this edge
  assign barrier_after_port = barrier_pop
      ? barriers_pushed_q - barriers_popped_q > 1 && !following_ahead[SEQ_W-1]
      : barrier_waiting && !port_ahead[SEQ_W-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      barriers_pushed_q <= '0;
      barriers_popped_q <= '0;
    end else begin
      barriers_pushed_q <= barriers_pushed_q + NUMBER_W'(barrier_valid_i);
      barriers_popped_q <= barriers_popped_q + NUMBER_W'(barrier_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (barrier_valid_i) barrier_q[barriers_pushed_q%BARRIER_QUEUE] <= barrier_seq_i;
  end

  // departures of packets, with the slot of each
  logic left_due_q;
  logic [SLOT_W-1:0] left_due_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      left_due_q <= 1'b0;
      left_due_slot_q <= '0;
    end else begin
      left_due_q <= ctx_taken && ctx_tlast;
      left_due_slot_q <= packet_q[port_packet%PACKET_QUEUE].slot;
    end
  end

  logic checks_on_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) checks_on_q <= 1'b0;
    else checks_on_q <= 1'b1;
  end

  // order: each beat leaves once, in the order written
  out_ctx_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    ctx_tvalid |-> ctx_read <= ctx_written_q
        && {ctx_tdata, ctx_tlast} == ctx_shadow_q[(ctx_read-1)%CONTEXT_ENTRIES]
        && ctx_tlast == (port_beat == NUMBER_W'(PACKET_BEATS - 1)));

  out_vec_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    vec_tvalid |-> vec_read <= vec_written_q
        && {vec_unmatched, vec_tdata, vec_tuser, vec_tlast}
        == vec_shadow_q[(vec_read-1)%VECTOR_ENTRIES]);

  out_ord_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    ord_tvalid |-> ord_read <= ord_written_q
        && ord_tdata == ord_shadow_q[(ord_read-1)%ORDER_ENTRIES]);

  out_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    NUMBER_W'(ctx_count_q) == ctx_written_q - ctx_read
        && NUMBER_W'(vec_count_q) == vec_written_q - vec_read
        && NUMBER_W'(ord_count_q) == ord_written_q - ord_read);

  // no buffer overflows under the credit rules
  out_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    (!cbeat_valid_i || 32'(ctx_count_q) + 32'(ctx_tvalid) < CONTEXT_ENTRIES)
        && (!zbeat_valid_i || 32'(vec_count_q) + 32'(vec_tvalid) < VECTOR_ENTRIES)
        && (!obeat_valid_i || 32'(ord_count_q) + 32'(ord_tvalid) < ORDER_ENTRIES)
        && (!barrier_valid_i || barriers_pushed_q - barriers_popped_q < NUMBER_W'(BARRIER_QUEUE)));

  // credits and departures follow their beats by a cycle
  out_credits_after_beats :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    ctx_credit_o == ctx_taken_q && vec_credit_o == vec_taken_q && ord_credit_o == ord_taken_q);

  out_left_after_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    left_valid_o == left_due_q && (!left_valid_o || left_slot_o == left_due_slot_q));

  // stalled beats hold their data
  out_stalled_ctx_held :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    ctx_tvalid && !ctx_tready |=> ctx_tvalid && $stable(
      ctx_tdata
  ) && $stable(
      ctx_tlast
  ));

  out_stalled_vec_held :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    vec_tvalid && !vec_tready |=> vec_tvalid && $stable(
      vec_tdata
  ) && $stable(
      vec_tuser
  ) && $stable(
      vec_tlast
  ));

  out_stalled_ord_held :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    ord_tvalid && !ord_tready |=> ord_tvalid && $stable(
      ord_tdata
  ));

  // a waiting beat is presented once the port is free, unless rule 3 holds a first beat
  out_waiting_ctx_presented :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    ctx_written_q != ctx_read && (ctx_tready || !ctx_tvalid) && !held |=> ctx_new);

  out_waiting_vec_presented :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    vec_written_q != vec_read && (vec_tready || !vec_tvalid) |=> vec_new);

  out_waiting_ord_presented :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    ord_written_q != ord_read && (ord_tready || !ord_tvalid) |=> ord_new);

  // rule 3: a first beat is taken no earlier than the edge that takes every unmatched vector
  // whose barrier is at or before its packet
  out_first_beat_after_barrier :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    ctx_taken && port_beat == '0 |-> !barrier_after_port);

  out_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !ctx_tvalid && !vec_tvalid && !ord_tvalid);

endmodule

module nks_qrd_top_props
  import nks_qrd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic alloc_valid,
    input logic [TAG_W-1:0] alloc_tag,
    input logic [SLOT_W-1:0] alloc_slot,
    input logic rx_tvalid,
    input logic rx_tready,
    input logic [RX_USER_W-1:0] rx_tuser,
    input logic rx_tlast,
    input logic barrier_valid,
    input logic head_pop,
    input logic [SLOT_W-1:0] head_slot,
    input logic ctx_tvalid,
    input logic ctx_tready,
    input logic [TAG_W-1:0] ctx_tag,
    input logic ctx_tlast,
    input logic vec_tvalid,
    input logic vec_tready,
    input logic [VEC_USER_W-1:0] vec_tuser,
    input logic vec_tlast
);

  localparam int NUMBER_W = 32;
  localparam int CONTEXT_QUEUE = 16;
  localparam int VECTOR_QUEUE = 32;

  typedef logic [NUMBER_W-1:0] number_t;

  // contexts by allocation number, and the number held by each slot
  number_t allocations_q;
  number_t packets_started_q;
  number_t packets_left_q;
  number_t number_q[SLOTS];
  logic [TAG_W-1:0] context_tag_q[CONTEXT_QUEUE];
  logic ctx_first_q;
  logic ctx_taken;

  assign ctx_taken = ctx_tvalid && ctx_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allocations_q <= '0;
      packets_started_q <= '0;
      packets_left_q <= '0;
      ctx_first_q <= 1'b1;
    end else begin
      allocations_q <= allocations_q + NUMBER_W'(alloc_valid);
      if (ctx_taken) begin
        ctx_first_q <= ctx_tlast;
        if (ctx_first_q) packets_started_q <= packets_started_q + 1'b1;
        if (ctx_tlast) packets_left_q <= packets_left_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_valid) begin
      number_q[alloc_slot] <= allocations_q;
      context_tag_q[allocations_q%CONTEXT_QUEUE] <= alloc_tag;
    end
  end

  // vectors by handshake number: tag, TLAST, barrier, and the context each one was started with
  number_t pushed_q;
  number_t started_q;
  number_t accepted_q;
  logic [TAG_W-1:0] vector_tag_q[VECTOR_QUEUE];
  logic vector_last_q[VECTOR_QUEUE];
  logic vector_unmatched_q[VECTOR_QUEUE];
  number_t vector_barrier_q[VECTOR_QUEUE];
  number_t vector_context_q[VECTOR_QUEUE];
  logic push;
  logic vec_taken;

  assign push = rx_tvalid && rx_tready;
  assign vec_taken = vec_tvalid && vec_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed_q   <= '0;
      started_q  <= '0;
      accepted_q <= '0;
    end else begin
      pushed_q   <= pushed_q + NUMBER_W'(push);
      started_q  <= started_q + NUMBER_W'(head_pop);
      accepted_q <= accepted_q + NUMBER_W'(vec_taken);
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      vector_tag_q[pushed_q%VECTOR_QUEUE] <= rx_tuser;
      vector_last_q[pushed_q%VECTOR_QUEUE] <= rx_tlast;
      vector_unmatched_q[pushed_q%VECTOR_QUEUE] <= barrier_valid;
      vector_barrier_q[pushed_q%VECTOR_QUEUE] <= allocations_q;
    end
    if (head_pop) vector_context_q[started_q%VECTOR_QUEUE] <= number_q[head_slot];
  end

  // unmatched vectors that are not taken at or before this edge, with a barrier at or before
  // the packet now at the context port
  logic barrier_blocks;

  always_comb begin
    barrier_blocks = 1'b0;
    for (int v = 0; v < VECTOR_QUEUE; v++) begin
      number_t index;
      index = accepted_q + NUMBER_W'(v) + NUMBER_W'(vec_taken);
      if (index < pushed_q && vector_unmatched_q[index%VECTOR_QUEUE]
          && vector_barrier_q[index%VECTOR_QUEUE] <= packets_started_q) begin
        barrier_blocks = 1'b1;
      end
    end
  end

  logic checks_on_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) checks_on_q <= 1'b0;
    else checks_on_q <= 1'b1;
  end

  // rule 1: packets in allocation order, vectors in handshake order, one output per input
  top_packets_in_allocation_order :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    ctx_tvalid && ctx_first_q |-> packets_started_q < allocations_q
        && ctx_tag == context_tag_q[packets_started_q%CONTEXT_QUEUE]);

  top_vectors_in_handshake_order :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    vec_tvalid |-> accepted_q < pushed_q && vec_tuser == vector_tag_q[accepted_q%VECTOR_QUEUE]
        && vec_tlast == vector_last_q[accepted_q%VECTOR_QUEUE]);

  top_vectors_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    pushed_q - accepted_q <= NUMBER_W'(RX_DEPTH + VEC_DEPTH) && accepted_q <= started_q
        && started_q <= pushed_q);

  // rule 2: a bound vector leaves only after the last beat of its context's packet
  top_vector_after_its_context :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    vec_taken && !vector_unmatched_q[accepted_q%VECTOR_QUEUE]
        |-> vector_context_q[accepted_q%VECTOR_QUEUE] < packets_left_q);

  // rule 3: a packet allocated with or after an unmatched vector's handshake starts no earlier
  // than the edge that takes the vector
  top_context_after_unmatched_vector :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    ctx_taken && ctx_first_q |-> !barrier_blocks);

endmodule

bind nks_qrd_ring nks_qrd_ring_props #(
    .RING_SLOTS(RING_SLOTS),
    .OPEN_LIMIT(OPEN_LIMIT),
    .VECTOR_CREDITS(VECTOR_CREDITS)
) u_ring_props (
    .clk(clk),
    .rst_n(rst_n),
    .enable_i(enable_i),
    .rx_tvalid_i(rx_tvalid_i),
    .rx_tready_o(rx_tready_o),
    .rx_tdata_i(rx_tdata_i),
    .rx_tuser_i(rx_tuser_i),
    .rx_tlast_i(rx_tlast_i),
    .alloc_valid_i(alloc_valid_i),
    .alloc_tag_i(alloc_tag_i),
    .alloc_ready_o(alloc_ready_o),
    .alloc_slot_o(alloc_slot_o),
    .alloc_seq_o(alloc_seq_o),
    .head_valid_o(head_valid_o),
    .head_o(head_o),
    .head_pop_i(head_pop_i),
    .slot_left_o(slot_left_o),
    .left_valid_i(left_valid_i),
    .left_slot_i(left_slot_i),
    .zdone_valid_i(zdone_valid_i),
    .zdone_slot_i(zdone_slot_i),
    .barrier_valid_o(barrier_valid_o),
    .barrier_seq_o(barrier_seq_o),
    .stale_err_o(stale_err_o),
    .unmatched_err_o(unmatched_err_o),
    .free_slots_o(free_slots_o),
    .allocated_q(allocated_q),
    .open_q(open_q),
    .left_q(left_q),
    .closing(closing),
    .pending_q(pending_q),
    .found(found),
    .target(target)
);

bind nks_qrd_out nks_qrd_out_props #(
    .RING_SLOTS(RING_SLOTS),
    .PACKET_BEATS(PACKET_BEATS),
    .CONTEXT_ENTRIES(CONTEXT_ENTRIES),
    .VECTOR_ENTRIES(VECTOR_ENTRIES),
    .ORDER_ENTRIES(ORDER_ENTRIES)
) u_out_props (
    .clk(clk),
    .rst_n(rst_n),
    .cbeat_valid_i(cbeat_valid_i),
    .cbeat_i(cbeat_i),
    .obeat_valid_i(obeat_valid_i),
    .obeat_data_i(obeat_data_i),
    .zbeat_valid_i(zbeat_valid_i),
    .zbeat_i(zbeat_i),
    .barrier_valid_i(barrier_valid_i),
    .barrier_seq_i(barrier_seq_i),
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
    .left_valid_o(left_valid_o),
    .left_slot_o(left_slot_o),
    .ctx_credit_o(ctx_credit_o),
    .vec_credit_o(vec_credit_o),
    .ord_credit_o(ord_credit_o),
    .ctx_count_q(ctx_count_q),
    .vec_count_q(vec_count_q),
    .ord_count_q(ord_count_q),
    .vec_unmatched(vec_entry.unmatched)
);

bind nks_qrd_top nks_qrd_top_props u_top_props (
    .clk(clk),
    .rst_n(rst_n),
    .alloc_valid(alloc_valid),
    .alloc_tag(alloc_tag),
    .alloc_slot(alloc_slot),
    .rx_tvalid(rx_tvalid),
    .rx_tready(rx_tready),
    .rx_tuser(rx_tuser),
    .rx_tlast(rx_tlast),
    .barrier_valid(barrier_valid),
    .head_pop(head_pop),
    .head_slot(head.slot),
    .ctx_tvalid(ctx_tvalid),
    .ctx_tready(ctx_tready),
    .ctx_tag(ctx_tdata[DH_TAG_LSB+:TAG_W]),
    .ctx_tlast(ctx_tlast),
    .vec_tvalid(vec_tvalid),
    .vec_tready(vec_tready),
    .vec_tuser(vec_tuser),
    .vec_tlast(vec_tlast)
);
