module nks_admit_check
  import nks_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic accept_en,
    input logic vec_tvalid,
    input logic [VEC_DATA_W-1:0] vec_tdata,
    input logic [VEC_USER_W-1:0] vec_tuser,
    input logic vec_tlast,

    input logic alloc_request,
    input logic [TAG_W-1:0] alloc_tag,
    input logic alloc_poisoned,
    input logic open_request,

    input logic release_request,
    input logic [SLOT_W-1:0] release_choice,
    input logic credit_request
);

  localparam int COUNT_W = VID_W + 1;
  localparam int CREDIT_W = $clog2(OUT_DEPTH + 1);
  localparam int ALLOC_W = SLOT_W + 1;
  localparam logic [COUNT_W-1:0] DEPTH = COUNT_W'(OUT_DEPTH);

  // start in reset
  logic initial_q = 1'b1;

  always_ff @(posedge clk) initial_q <= 1'b0;

  always_comb begin
    if (initial_q) assume (!rst_n);
  end

  // units under test, wired as in nks_ctx
  nks_slot_t slot[SLOTS];
  logic alloc;
  logic alloc_free;
  logic [SLOT_W-1:0] alloc_ptr;
  logic open;
  logic [SLOT_W-1:0] open_slot;
  logic [SLOT_W-1:0] oldest;
  logic [SLOTS-1:0] live;
  logic [SLOTS-1:0] slot_ready;
  logic [$clog2(SLOTS+1)-1:0] free_slots;
  logic close;
  logic [SLOT_W:0] close_count;
  logic bind_vector;
  logic [SLOT_W-1:0] bind_slot;
  logic release_valid;
  logic [SLOT_W-1:0] release_slot;
  logic credit;
  logic vec_tready;
  nks_adm_t adm;
  logic err_stale;
  logic err_unmatched;
  logic [CREDIT_W-1:0] free_credits;
  logic busy;

  nks_ctx_ring u_ring (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_i(alloc),
      .open_i(open),
      .open_slot_i(open_slot),
      .close_i(close),
      .close_count_i(close_count),
      .bind_i(bind_vector),
      .bind_slot_i(bind_slot),
      .release_i(release_valid),
      .release_slot_i(release_slot),
      .alloc_ptr_o(alloc_ptr),
      .alloc_free_o(alloc_free),
      .oldest_o(oldest),
      .live_o(live),
      .ready_o(slot_ready),
      .free_slots_o(free_slots)
  );

  nks_admit u_admit (
      .clk(clk),
      .rst_n(rst_n),
      .accept_en_i(accept_en),
      .vec_tvalid(vec_tvalid),
      .vec_tready(vec_tready),
      .vec_tdata(vec_tdata),
      .vec_tuser(vec_tuser),
      .vec_tlast(vec_tlast),
      .slot_i(slot),
      .oldest_i(oldest),
      .live_i(live),
      .ready_i(slot_ready),
      .close_o(close),
      .close_count_o(close_count),
      .bind_o(bind_vector),
      .bind_slot_o(bind_slot),
      .credit_i(credit),
      .adm_o(adm),
      .err_stale_o(err_stale),
      .err_unmatched_o(err_unmatched),
      .free_credits_o(free_credits),
      .busy_o(busy)
  );

  // loader model: allocation when the next slot is free, opening in allocation order
  logic [ALLOC_W-1:0] allocated_q;
  logic [ALLOC_W-1:0] opened_q;

  assign alloc = alloc_request && alloc_free;
  assign open = open_request && opened_q != allocated_q;
  assign open_slot = opened_q[SLOT_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allocated_q <= '0;
      opened_q <= '0;
      for (int s = 0; s < SLOTS; s++) slot[s] <= '0;
    end else begin
      allocated_q <= allocated_q + ALLOC_W'(alloc);
      opened_q <= opened_q + ALLOC_W'(open);
      if (alloc) begin
        slot[alloc_ptr].tag <= alloc_tag;
        slot[alloc_ptr].poisoned <= alloc_poisoned;
      end
    end
  end

  // vectors bound to each slot from their handshake, those still in the input buffer, and credits
  logic [COUNT_W-1:0] bound_q[SLOTS];
  logic [1:0] buffered[SLOTS];
  logic [COUNT_W-1:0] admitted_q;
  logic [COUNT_W-1:0] returned_q;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      buffered[s] = '0;
      for (int e = 0; e < 2; e++) begin
        if (u_admit.filled_q[e] && !u_admit.buffer_q[e].unmatched && u_admit.buffer_q[e].slot == SLOT_W'(s)) begin
          buffered[s] = buffered[s] + 1'b1;
        end
      end
    end
  end

  // only an admitted vector is released
  assign release_valid = release_request && bound_q[release_choice] != COUNT_W'(buffered[release_choice]);
  assign release_slot = release_choice;
  assign credit = credit_request && admitted_q != returned_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < SLOTS; s++) bound_q[s] <= '0;
      admitted_q <= '0;
      returned_q <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        bound_q[s] <= bound_q[s] + COUNT_W'(bind_vector && bind_slot == SLOT_W'(s))
            - COUNT_W'(release_valid && release_slot == SLOT_W'(s));
      end
      admitted_q <= admitted_q + COUNT_W'(adm.valid);
      returned_q <= returned_q + COUNT_W'(credit);
    end
  end

  // upstream holds a stalled vector
  logic running_q;
  logic stalled_q;
  logic [VEC_DATA_W+VEC_USER_W:0] stalled_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      stalled_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
      stalled_q <= vec_tvalid && !vec_tready;
    end
  end

  always_ff @(posedge clk) stalled_beat_q <= {vec_tdata, vec_tuser, vec_tlast};

  always_comb begin
    if (rst_n && stalled_q) begin
      assume (vec_tvalid);
      assume ({vec_tdata, vec_tuser, vec_tlast} == stalled_beat_q);
    end
  end

  // observation counters
  logic [2:0] since_admit_q;
  logic [2:0] waited_q;
  logic [SLOTS-1:0] idle_closed_q;
  logic head_ready;

  assign head_ready = u_admit.filled_q[0]
      && (u_admit.head.unmatched || slot_ready[u_admit.head.slot]) && free_credits != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_admit_q <= 3'd7;
      waited_q <= '0;
      idle_closed_q <= '0;
    end else begin
      if (adm.valid) since_admit_q <= 3'd1;
      else if (since_admit_q != 3'd7) since_admit_q <= since_admit_q + 1'b1;
      if (head_ready && !u_admit.admit) waited_q <= waited_q + 1'b1;
      else waited_q <= '0;
      for (int s = 0; s < SLOTS; s++) begin
        idle_closed_q[s] <= u_ring.state_q[s] == 2'd3 && bound_q[s] == '0
            && !u_ring.pending_q[s];
      end
    end
  end

  // binding outcome of the vector at the port
  logic [SLOTS-1:0] tag_live;
  logic [SLOTS-1:0] tag_before_target;
  logic bound_last_q;
  logic [SLOT_W-1:0] bound_slot_q;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      tag_live[s] = live[s] && slot[s].tag == vec_tuser;
      tag_before_target[s] = tag_live[s] && SLOT_W'(SLOT_W'(s) - oldest) < SLOT_W'(bind_slot - oldest);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bound_last_q <= 1'b0;
      bound_slot_q <= '0;
    end else begin
      bound_last_q <= bind_vector && vec_tlast;
      bound_slot_q <= bind_slot;
    end
  end

`ifdef NKS_ADMIT_SLOTS
  // exclusive ownership, counting vectors from their handshake
  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    always_comb begin
      if (rst_n && u_ring.state_q[s] == 2'd0) assert (bound_q[s] == '0);
      if (rst_n && alloc && alloc_ptr == SLOT_W'(s)) assert (bound_q[s] == '0);
    end

    // induction invariants: the ring counts every bound vector, and a buffered one is not yet released
    always_comb begin
      if (rst_n) begin
        assert (COUNT_W'(u_ring.count_q[s]) == bound_q[s]);
        assert (bound_q[s] >= COUNT_W'(buffered[s]));
      end
    end

    // the output buffer limits the vectors in flight, and no more than that are bound here
    always_comb begin
      if (rst_n && bound_q[s] >= COUNT_W'(OUT_DEPTH)) assume (!vec_tvalid);
    end

    // an idle closed slot is freed in the next cycle
    always_comb begin
      if (rst_n && idle_closed_q[s]) assert (u_ring.state_q[s] == 2'd0);
    end
  end

  // a vector binds at its handshake to the oldest live slot with its tag, and never without one
  always_comb begin
    if (rst_n && bind_vector) begin
      assert (tag_live[bind_slot]);
      assert (tag_before_target == '0);
    end
    if (rst_n && err_unmatched) assert (tag_live == '0);
    if (rst_n && live == '0) assert (!vec_tready);
  end

  // TLAST closes the bound slot
  always_comb begin
    if (rst_n && bound_last_q) assert (u_ring.state_q[bound_slot_q] == 2'd3);
  end

  // a bound vector is admitted only once its slot has loaded
  always_comb begin
    if (rst_n && u_admit.admit && !u_admit.head.unmatched) begin
      assert (slot_ready[u_admit.head.slot]);
      assert (bound_q[u_admit.head.slot] != '0);
    end
  end

  // allocation in ring order
  always_comb begin
    if (rst_n) assert (alloc_ptr == allocated_q[SLOT_W-1:0]);
    if (rst_n) assert (!u_admit.filled_q[1] || u_admit.filled_q[0]);
  end
`endif

`ifdef NKS_ADMIT_FLOW
  // admissions at least a period apart
  always_comb begin
    if (rst_n && adm.valid) assert (since_admit_q >= 3'(PERIOD));
  end

  // credits stay within 0..64 and match the outstanding beats
  always_comb begin
    if (rst_n) begin
      assert (free_credits <= CREDIT_W'(OUT_DEPTH));
      assert (COUNT_W'(free_credits) == DEPTH - (admitted_q - returned_q) - COUNT_W'(adm.valid));
    end
  end

  // a ready head vector is admitted within a period
  always_comb begin
    if (rst_n) assert (waited_q < 3'(PERIOD));
  end
`endif

`ifdef NKS_ADMIT_COVER
  // a slot closed as stale is freed
  logic [SLOTS-1:0] stale_closed_q;
  logic [SLOTS-1:0] slot_free;
  logic [SLOTS-1:0] slot_loading;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stale_closed_q <= '0;
    else stale_closed_q <= (stale_closed_q | (err_stale ? u_ring.closing : '0));
  end

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      slot_free[s] = u_ring.state_q[s] == 2'd0;
      slot_loading[s] = u_ring.state_q[s] == 2'd1;
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (err_stale);
      cover ((stale_closed_q & slot_free) != '0);
      cover (err_unmatched);
      cover (waited_q == 3'(PERIOD - 1) && u_admit.admit);
      cover (bind_vector && u_ring.state_q[bind_slot] == 2'd1);
      cover ((u_ring.closing & slot_loading) != '0);
      cover (u_admit.admit && !u_admit.head.unmatched && u_ring.state_q[u_admit.head.slot] == 2'd3
          && bound_q[u_admit.head.slot] == COUNT_W'(1) && u_ring.pending_q == '0);
    end
  end
`endif

endmodule
