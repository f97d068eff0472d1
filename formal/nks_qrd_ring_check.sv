module nks_qrd_ring_check
  import nks_qrd_pkg::*;
#(
    parameter int RING_SLOTS = 6,
    parameter int OPEN_LIMIT = 4,
    parameter int VECTOR_CREDITS = 2
) (
    input logic clk,
    input logic rst_n,

    input logic enable,

    input logic rx_tvalid,
    input logic [RX_DATA_W-1:0] rx_tdata,
    input logic [RX_USER_W-1:0] rx_tuser,
    input logic rx_tlast,

    input logic alloc_request,
    input logic [TAG_W-1:0] alloc_tag,
    input logic pop_request,
    input logic left_request,
    input logic [SLOT_W-1:0] left_choice,
    input logic write_request
);

  localparam int NUMBER_W = 8;
  localparam int PENDING_MAX = RX_DEPTH + VECTOR_CREDITS;
  localparam int BOUND_W = $clog2(PENDING_MAX + 1) + 1;
  localparam int OPEN_W = $clog2(RING_SLOTS + 1);
  localparam int STARTED_W = $clog2(VECTOR_CREDITS + 1);
  localparam int QUEUED_W = $clog2(RX_DEPTH + 1);

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic unmatched;
  } started_t;

  // start in reset
  logic initial_q = 1'b1;

  always_ff @(posedge clk) initial_q <= 1'b0;

  always_comb begin
    if (initial_q) assume (!rst_n);
  end

  // unit under test
  logic rx_tready;
  logic alloc_valid;
  logic alloc_ready;
  logic [SLOT_W-1:0] alloc_slot;
  logic [SEQ_W-1:0] alloc_seq;
  logic head_valid;
  nks_qrd_bind_t head;
  logic head_pop;
  logic [RING_SLOTS-1:0] slot_left;
  logic left_valid;
  logic [SLOT_W-1:0] left_slot;
  logic zdone_valid;
  logic [SLOT_W-1:0] zdone_slot;
  logic barrier_valid;
  logic [SEQ_W-1:0] barrier_seq;
  logic stale_err;
  logic unmatched_err;
  logic [3:0] free_slots;
  logic busy;

  nks_qrd_ring #(
      .RING_SLOTS(RING_SLOTS),
      .OPEN_LIMIT(OPEN_LIMIT),
      .VECTOR_CREDITS(VECTOR_CREDITS)
  ) u_ring (
      .clk(clk),
      .rst_n(rst_n),
      .enable_i(enable),
      .rx_tvalid_i(rx_tvalid),
      .rx_tready_o(rx_tready),
      .rx_tdata_i(rx_tdata),
      .rx_tuser_i(rx_tuser),
      .rx_tlast_i(rx_tlast),
      .alloc_valid_i(alloc_valid),
      .alloc_tag_i(alloc_tag),
      .alloc_ready_o(alloc_ready),
      .alloc_slot_o(alloc_slot),
      .alloc_seq_o(alloc_seq),
      .head_valid_o(head_valid),
      .head_o(head),
      .head_pop_i(head_pop),
      .slot_left_o(slot_left),
      .left_valid_i(left_valid),
      .left_slot_i(left_slot),
      .zdone_valid_i(zdone_valid),
      .zdone_slot_i(zdone_slot),
      .barrier_valid_o(barrier_valid),
      .barrier_seq_o(barrier_seq),
      .stale_err_o(stale_err),
      .unmatched_err_o(unmatched_err),
      .free_slots_o(free_slots),
      .busy_o(busy)
  );

  // shadow slots, ordered by allocation number instead of ring position
  logic [RING_SLOTS-1:0] allocated_q;
  logic [RING_SLOTS-1:0] open_q;
  logic [RING_SLOTS-1:0] left_q;
  logic [TAG_W-1:0] tag_q[RING_SLOTS];
  logic [NUMBER_W-1:0] number_q[RING_SLOTS];
  logic [BOUND_W-1:0] bound_q[RING_SLOTS];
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
  logic found;
  logic stale;
  logic [SLOT_W-1:0] target;
  logic [RING_SLOTS-1:0] stale_set;
  logic [RING_SLOTS-1:0] close_set;

  assign push = rx_tvalid && rx_tready;

  always_comb begin
    open_count   = '0;
    oldest_valid = 1'b0;
    oldest_slot  = '0;
    oldest_age   = '0;
    for (int s = 0; s < RING_SLOTS; s++) begin
      age[s] = allocations_q - number_q[s];
      match[s] = open_q[s] && tag_q[s] == rx_tuser;
      open_count = open_count + OPEN_W'(open_q[s]);
      if (open_q[s] && (!oldest_valid || age[s] > oldest_age)) begin
        oldest_valid = 1'b1;
        oldest_slot  = SLOT_W'(s);
        oldest_age   = age[s];
      end
    end

    // the oldest younger open slot with the tag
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

    // rule 2, then rule 3, else rule 4
    if (oldest_valid && match[oldest_slot]) begin
      found  = 1'b1;
      stale  = 1'b0;
      target = oldest_slot;
    end else if (younger_found) begin
      found  = 1'b1;
      stale  = 1'b1;
      target = younger_slot;
    end else begin
      found  = 1'b0;
      stale  = 1'b0;
      target = '0;
    end

    for (int s = 0; s < RING_SLOTS; s++) begin
      stale_set[s] = stale && open_q[s] && age[s] > younger_age;
      close_set[s] = push && found && (stale_set[s] || (target == SLOT_W'(s) && rx_tlast));
    end
  end

  // loader: allocates whenever the ring is ready
  logic expected_ready;

  assign expected_ready = enable && !allocated_q[next_slot_q] && open_count < OPEN_W'(OPEN_LIMIT);
  assign alloc_valid = alloc_request && alloc_ready;

  // output side: a packet leaves once, at any time after its allocation
  assign left_valid = left_request && 32'(left_choice) < RING_SLOTS && allocated_q[left_choice]
      && !left_q[left_choice];
  assign left_slot = left_choice;

  // apply: starts the head in order against its credits and writes each z later, in order
  started_t started_q[VECTOR_CREDITS];
  logic [STARTED_W-1:0] started_count_q;
  logic write;

  assign head_pop = pop_request && head_valid && started_count_q < STARTED_W'(VECTOR_CREDITS);
  assign write = write_request && started_count_q != '0;
  assign zdone_valid = write && !started_q[0].unmatched;
  assign zdone_slot = started_q[0].slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_count_q <= '0;
    end else begin
      started_count_q <= started_count_q + STARTED_W'(head_pop) - STARTED_W'(write);
    end
  end

  always_ff @(posedge clk) begin
    if (write) begin
      for (int e = 0; e < VECTOR_CREDITS - 1; e++) started_q[e] <= started_q[e+1];
    end
    if (head_pop) begin
      started_q[started_count_q-STARTED_W'(write)] <= '{
          slot: head.slot,
          unmatched: head.unmatched
      };
    end
  end

  // receive buffer
  nks_qrd_bind_t queued_q[RX_DEPTH];
  logic [QUEUED_W-1:0] queued_count_q;
  nks_qrd_bind_t incoming;

  always_comb begin
    incoming = '0;
    incoming.slot = target;
    incoming.unmatched = !found;
    incoming.tag = rx_tuser;
    incoming.last = rx_tlast;
    incoming.data = rx_tdata;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued_count_q <= '0;
    end else begin
      queued_count_q <= queued_count_q + QUEUED_W'(push) - QUEUED_W'(head_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (head_pop) queued_q[0] <= queued_q[1];
    if (push) queued_q[queued_count_q-QUEUED_W'(head_pop)] <= incoming;
  end

  // shadow slot states
  logic [RING_SLOTS-1:0] freeing;

  always_comb begin
    for (int s = 0; s < RING_SLOTS; s++) begin
      freeing[s] = allocated_q[s] && !open_q[s] && left_q[s] && bound_q[s] == '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allocated_q <= '0;
      open_q <= '0;
      left_q <= '0;
      for (int s = 0; s < RING_SLOTS; s++) begin
        tag_q[s] <= '0;
        number_q[s] <= '0;
        bound_q[s] <= '0;
      end
      allocations_q <= '0;
      next_slot_q   <= '0;
    end else begin
      for (int s = 0; s < RING_SLOTS; s++) begin
        if (alloc_valid && next_slot_q == SLOT_W'(s)) begin
          allocated_q[s] <= 1'b1;
          open_q[s] <= 1'b1;
          left_q[s] <= 1'b0;
          tag_q[s] <= alloc_tag;
          number_q[s] <= allocations_q;
        end else begin
          if (freeing[s]) begin
            allocated_q[s] <= 1'b0;
            left_q[s] <= 1'b0;
          end
          if (close_set[s]) open_q[s] <= 1'b0;
          if (left_valid && left_slot == SLOT_W'(s)) left_q[s] <= 1'b1;
        end
        bound_q[s] <= bound_q[s] + BOUND_W'(push && found && target == SLOT_W'(s))
            - BOUND_W'(zdone_valid && zdone_slot == SLOT_W'(s));
      end
      if (alloc_valid) begin
        allocations_q <= allocations_q + 1'b1;
        next_slot_q   <= (next_slot_q == SLOT_W'(RING_SLOTS - 1)) ? '0 : next_slot_q + 1'b1;
      end
    end
  end

  // bound vectors of each slot still in the receive buffer or started
  logic [BOUND_W-1:0] owed[RING_SLOTS];

  always_comb begin
    for (int s = 0; s < RING_SLOTS; s++) begin
      owed[s] = '0;
      for (int e = 0; e < RX_DEPTH; e++) begin
        if (QUEUED_W'(e) < queued_count_q && !queued_q[e].unmatched
            && queued_q[e].slot == SLOT_W'(s)) begin
          owed[s] = owed[s] + 1'b1;
        end
      end
      for (int e = 0; e < VECTOR_CREDITS; e++) begin
        if (STARTED_W'(e) < started_count_q && !started_q[e].unmatched
            && started_q[e].slot == SLOT_W'(s)) begin
          owed[s] = owed[s] + 1'b1;
        end
      end
    end
  end

  // ring distance of a slot behind the allocation pointer, 1 for the newest
  function automatic logic [NUMBER_W-1:0] distance(input int slot, input logic [SLOT_W-1:0] next);
    int behind;
    behind = int'(next) - 1 - slot;
    if (behind < 0) behind = behind + RING_SLOTS;
    return NUMBER_W'(behind + 1);
  endfunction

  // induction invariants: the ring matches the shadow
  always_comb begin
    if (rst_n) begin
      assert (32'(next_slot_q) < RING_SLOTS);
      assert (u_ring.alloc_ptr_q == next_slot_q);
      assert (u_ring.alloc_seq_q == allocations_q[SEQ_W-1:0]);
      assert (u_ring.allocated_q == allocated_q);
      assert (u_ring.open_q == open_q);
      assert ((u_ring.left_q & allocated_q) == left_q);
      assert (u_ring.oldest_q == (oldest_valid ? oldest_slot : next_slot_q));
      assert (u_ring.filled_q == RX_DEPTH'((1 << queued_count_q) - 1));
      assert (32'(queued_count_q) <= RX_DEPTH);
      assert (32'(started_count_q) <= VECTOR_CREDITS);
      for (int e = 0; e < RX_DEPTH; e++) begin
        if (QUEUED_W'(e) < queued_count_q) begin
          assert (u_ring.buffer_q[e] == queued_q[e]);
          assert (queued_q[e].unmatched || 32'(queued_q[e].slot) < RING_SLOTS);
        end
      end
      for (int e = 0; e < VECTOR_CREDITS; e++) begin
        if (STARTED_W'(e) < started_count_q) begin
          assert (started_q[e].unmatched || 32'(started_q[e].slot) < RING_SLOTS);
        end
      end
    end
  end

  for (genvar s = 0; s < RING_SLOTS; s++) begin : g_slot
    always_comb begin
      if (rst_n) begin
        assert (BOUND_W'(u_ring.pending_q[s]) == bound_q[s]);
        assert (bound_q[s] == owed[s]);
        if (allocated_q[s]) begin
          assert (u_ring.tag_q[s] == tag_q[s]);
          assert (age[s] == distance(s, next_slot_q));
        end else begin
          assert (!open_q[s] && !left_q[s] && bound_q[s] == '0);
        end
        for (int t = 0; t < RING_SLOTS; t++) begin
          if (open_q[s] && distance(t, next_slot_q) < distance(s, next_slot_q)) assert (open_q[t]);
        end
      end
    end
  end

`ifdef NKS_QRD_RING_OWNER
  // allocation only of the next slot in ring order, only when FREE and under the open limit
  always_comb begin
    if (rst_n) begin
      assert (alloc_ready == expected_ready);
      assert (alloc_slot == next_slot_q);
      assert (alloc_seq == allocations_q[SEQ_W-1:0]);
      if (alloc_valid) assert (!allocated_q[alloc_slot]);
      assert (open_count <= OPEN_W'(OPEN_LIMIT));
      assert (32'(free_slots) == RING_SLOTS - $countones(allocated_q));
      assert ((slot_left & allocated_q) == left_q);
    end
  end

  // a vector binds only to an open slot, and its slot stays owned until its z is written
  always_comb begin
    if (rst_n && push && u_ring.found) assert (open_q[u_ring.target]);
    if (rst_n && head_pop && !head.unmatched) assert (allocated_q[head.slot]);
    if (rst_n && zdone_valid) assert (u_ring.pending_q[zdone_slot] != '0);
  end

  // outstanding counts stay within the receive buffer and the vector credits
  for (genvar s = 0; s < RING_SLOTS; s++) begin : g_count
    always_comb begin
      if (rst_n) assert (32'(u_ring.pending_q[s]) <= PENDING_MAX);
    end
  end
`endif

`ifdef NKS_QRD_RING_BIND
  // the receive port opens exactly while a slot is open and the buffer has room
  always_comb begin
    if (rst_n) assert (rx_tready == (enable && open_q != '0 && 32'(queued_count_q) < RX_DEPTH));
  end

  // each vector gets the decision of the rules, with its errors and barrier
  always_comb begin
    if (rst_n) begin
      assert (unmatched_err == (push && !found));
      assert (barrier_valid == (push && !found));
      assert (stale_err == (push && stale));
      if (barrier_valid) assert (barrier_seq == allocations_q[SEQ_W-1:0]);
      if (push) assert (u_ring.found == found);
      if (push && found) begin
        assert (u_ring.target == target);
        assert (u_ring.closing == close_set);
      end
    end
  end

  // bound vectors reach apply in arrival order with their decision
  always_comb begin
    if (rst_n) begin
      assert (head_valid == (queued_count_q != '0));
      if (head_valid) assert (head == queued_q[0]);
    end
  end
`endif

`ifdef NKS_QRD_RING_COVER
  logic [RING_SLOTS-1:0] stale_more;

  always_comb begin
    stale_more = stale_set;
    stale_more[oldest_slot] = 1'b0;
  end

  always_comb begin
    if (rst_n) begin
      cover (push && stale && stale_more != '0);
      cover (push && stale && rx_tlast);
      cover (push && !found && alloc_valid);
      cover (push && found && rx_tlast && alloc_valid);
      cover (alloc_valid && allocations_q > NUMBER_W'(RING_SLOTS));
      cover (alloc_request && enable && !allocated_q[next_slot_q] && !alloc_ready);
      cover (alloc_request && enable && open_count < OPEN_W'(OPEN_LIMIT) && !alloc_ready);
      cover (freeing != '0 && alloc_valid);
      cover (32'(u_ring.pending_q[0]) == PENDING_MAX);
    end
  end
`endif

endmodule
