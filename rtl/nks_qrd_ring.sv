module nks_qrd_ring
  import nks_qrd_pkg::*;
#(
    parameter type bind_t = nks_qrd_bind_t,
    parameter int RING_SLOTS = SLOTS,
    parameter int OPEN_LIMIT = DET_SLOTS,
    parameter int VECTOR_CREDITS = VEC_DEPTH
) (
    input logic clk,
    input logic rst_n,

    input logic enable_i,

    input  logic                 rx_tvalid_i,
    output logic                 rx_tready_o,
    input  logic [RX_DATA_W-1:0] rx_tdata_i,
    input  logic [RX_USER_W-1:0] rx_tuser_i,
    input  logic                 rx_tlast_i,

    input  logic              alloc_valid_i,
    input  logic [ TAG_W-1:0] alloc_tag_i,
    output logic              alloc_ready_o,
    output logic [SLOT_W-1:0] alloc_slot_o,
    output logic [ SEQ_W-1:0] alloc_seq_o,

    output logic  head_valid_o,
    output bind_t head_o,
    input  logic  head_pop_i,

    output logic [RING_SLOTS-1:0] slot_left_o,
    input  logic                  left_valid_i,
    input  logic [    SLOT_W-1:0] left_slot_i,
    input  logic                  zdone_valid_i,
    input  logic [    SLOT_W-1:0] zdone_slot_i,

    output logic             barrier_valid_o,
    output logic [SEQ_W-1:0] barrier_seq_o,
    output logic             stale_err_o,
    output logic             unmatched_err_o,
    output logic [      3:0] free_slots_o,
    output logic             busy_o
);

  // bound vectors owe their z from the receive buffer and from every vector credit
  localparam int PENDING_MAX = RX_DEPTH + VECTOR_CREDITS;
  localparam int PENDING_W = $clog2(PENDING_MAX + 1);
  localparam int SLOT_COUNT_W = $clog2(RING_SLOTS + 1);
  localparam logic [SLOT_W-1:0] LAST_SLOT = SLOT_W'(RING_SLOTS - 1);

  function automatic logic [SLOT_W-1:0] ring_next(input logic [SLOT_W-1:0] slot);
    return (slot == LAST_SLOT) ? '0 : slot + 1'b1;
  endfunction

  logic [RING_SLOTS-1:0] allocated_q;
  logic [RING_SLOTS-1:0] open_q;
  logic [RING_SLOTS-1:0] left_q;
  logic [TAG_W-1:0] tag_q[RING_SLOTS];
  logic [PENDING_W-1:0] pending_q[RING_SLOTS];
  logic [SLOT_W-1:0] alloc_ptr_q;
  logic [SEQ_W-1:0] alloc_seq_q;
  logic [SLOT_W-1:0] oldest_q;

  // occupancy
  logic [SLOT_COUNT_W-1:0] open_count;
  logic [SLOT_COUNT_W-1:0] free_count;
  logic next_allocated;

  always_comb begin
    open_count = '0;
    free_count = '0;
    next_allocated = 1'b0;
    for (int s = 0; s < RING_SLOTS; s++) begin
      open_count = open_count + SLOT_COUNT_W'(open_q[s]);
      free_count = free_count + SLOT_COUNT_W'(!allocated_q[s]);
      if (alloc_ptr_q == SLOT_W'(s)) next_allocated = allocated_q[s];
    end
  end

  assign alloc_ready_o = enable_i && !next_allocated && open_count < SLOT_COUNT_W'(OPEN_LIMIT);
  assign alloc_slot_o  = alloc_ptr_q;
  assign alloc_seq_o   = alloc_seq_q;

  // binding on the slot states at the start of the cycle
  // The open slots form one run of the ring from oldest_q, so the oldest match is the lowest
  // match at or above oldest_q, or failing that the lowest match below it.
  logic push;
  logic [RING_SLOTS-1:0] match;
  logic [RING_SLOTS-1:0] from_oldest;
  logic upper_found;
  logic lower_found;
  logic [SLOT_W-1:0] upper_slot;
  logic [SLOT_W-1:0] lower_slot;
  logic found;
  logic [SLOT_W-1:0] target;
  logic stale;
  logic [RING_SLOTS-1:0] older;
  logic [RING_SLOTS-1:0] closing;
  logic oldest_match;

  always_comb begin
    upper_found  = 1'b0;
    lower_found  = 1'b0;
    upper_slot   = '0;
    lower_slot   = '0;
    oldest_match = 1'b0;
    for (int s = RING_SLOTS - 1; s >= 0; s--) begin
      match[s] = open_q[s] && tag_q[s] == rx_tuser_i;
      from_oldest[s] = SLOT_W'(s) >= oldest_q;
      if (SLOT_W'(s) == oldest_q) oldest_match = match[s];
      if (match[s] && from_oldest[s]) begin
        upper_found = 1'b1;
        upper_slot  = SLOT_W'(s);
      end
      if (match[s]) begin
        lower_found = 1'b1;
        lower_slot  = SLOT_W'(s);
      end
    end
  end

  assign found  = lower_found;
  assign target = upper_found ? upper_slot : lower_slot;
  assign stale  = found && !oldest_match;

  // every open slot older than the target closes as stale, and the target on TLAST
  always_comb begin
    for (int s = 0; s < RING_SLOTS; s++) begin
      if (upper_found) older[s] = from_oldest[s] && SLOT_W'(s) < target;
      else older[s] = from_oldest[s] || SLOT_W'(s) < target;
      closing[s] = push && found && (older[s] || (SLOT_W'(s) == target && rx_tlast_i));
    end
  end

  assign barrier_valid_o = push && !found;
  assign barrier_seq_o = alloc_seq_q;
  assign stale_err_o = push && stale;
  assign unmatched_err_o = push && !found;

  // slot states
  logic [RING_SLOTS-1:0] freeing;

  always_comb begin
    for (int s = 0; s < RING_SLOTS; s++) begin
      freeing[s] = allocated_q[s] && !open_q[s] && left_q[s] && pending_q[s] == '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allocated_q <= '0;
      open_q <= '0;
      left_q <= '0;
      for (int s = 0; s < RING_SLOTS; s++) begin
        tag_q[s] <= '0;
        pending_q[s] <= '0;
      end
      alloc_ptr_q <= '0;
      alloc_seq_q <= '0;
      oldest_q <= '0;
    end else begin
      for (int s = 0; s < RING_SLOTS; s++) begin
        if (alloc_valid_i && alloc_ptr_q == SLOT_W'(s)) begin
          allocated_q[s] <= 1'b1;
          open_q[s] <= 1'b1;
          left_q[s] <= 1'b0;
          tag_q[s] <= alloc_tag_i;
        end else begin
          if (freeing[s]) allocated_q[s] <= 1'b0;
          if (closing[s]) open_q[s] <= 1'b0;
          if (left_valid_i && left_slot_i == SLOT_W'(s)) left_q[s] <= 1'b1;
        end

        pending_q[s] <= pending_q[s]
            + PENDING_W'(push && found && target == SLOT_W'(s))
            - PENDING_W'(zdone_valid_i && zdone_slot_i == SLOT_W'(s));
      end

      if (alloc_valid_i) begin
        alloc_ptr_q <= ring_next(alloc_ptr_q);
        alloc_seq_q <= alloc_seq_q + 1'b1;
      end

      if (push && found) oldest_q <= rx_tlast_i ? ring_next(target) : target;
    end
  end

  // receive buffer
  // rx_tready does not count a pop in the same cycle, so it comes from flops alone.
  bind_t buffer_q[RX_DEPTH];
  logic [RX_DEPTH-1:0] filled_q;
  bind_t incoming;

  assign rx_tready_o = enable_i && open_q != '0 && !filled_q[RX_DEPTH-1];
  assign push = rx_tvalid_i && rx_tready_o;

  always_comb begin
    incoming = '0;
    incoming.slot = found ? target : '0;
    incoming.unmatched = !found;
    incoming.tag = rx_tuser_i;
    incoming.last = rx_tlast_i;
    incoming.data = rx_tdata_i;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filled_q <= '0;
    end else if (push && !head_pop_i) begin
      filled_q <= {filled_q[0], 1'b1};
    end else if (head_pop_i && !push) begin
      filled_q <= {1'b0, filled_q[1]};
    end
  end

  always_ff @(posedge clk) begin
    if (head_pop_i) begin
      buffer_q[0] <= filled_q[1] ? buffer_q[1] : incoming;
    end else if (push) begin
      if (filled_q[0]) buffer_q[1] <= incoming;
      else buffer_q[0] <= incoming;
    end
  end

  assign head_valid_o = filled_q[0];
  assign head_o = buffer_q[0];
  assign slot_left_o = left_q;
  assign free_slots_o = 4'(free_count);
  assign busy_o = allocated_q != '0 || filled_q[0];

`ifndef SYNTHESIS

  // checks start at the first edge after reset, since the clock may stand still through it
  logic checks_on_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) checks_on_q <= 1'b0;
    else checks_on_q <= 1'b1;
  end

  if (RX_DEPTH != 2) begin : g_depth_check
    $error("the receive buffer is written as two entries");
  end

  quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !rx_tready_o);

  // receive port
  logic [RX_DATA_W+RX_USER_W:0] rx_beat;
  logic rx_stall;

  assign rx_beat  = {rx_tdata_i, rx_tuser_i, rx_tlast_i};
  assign rx_stall = rx_tvalid_i && !rx_tready_o;

  rx_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) rx_stall |=> rx_tvalid_i);

  rx_data_held :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    rx_stall |=> $stable(rx_beat));

  // allocation and slot bookkeeping
  alloc_only_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    alloc_valid_i |-> alloc_ready_o);

  open_limit :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    open_count <= SLOT_COUNT_W'(OPEN_LIMIT));

  open_only_allocated :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    (open_q & ~allocated_q) == '0);

  left_once :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    left_valid_i |-> allocated_q[left_slot_i] && !left_q[left_slot_i]);

  zdone_only_pending :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    zdone_valid_i |-> 32'(zdone_slot_i) < RING_SLOTS && pending_q[zdone_slot_i] != '0);

  pointer_in_ring :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    alloc_ptr_q <= LAST_SLOT && oldest_q <= LAST_SLOT);

  // the open run ends at the allocation pointer
  logic [SLOT_W:0] run_end;
  assign run_end = {1'b0, oldest_q} + (SLOT_W + 1)'(open_count);

  open_run_reaches_pointer :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    (run_end >= (SLOT_W + 1)'(RING_SLOTS) ? run_end - (SLOT_W + 1)'(RING_SLOTS) : run_end)
        == {1'b0, alloc_ptr_q});

  for (genvar s = 0; s < RING_SLOTS; s++) begin : g_slot_check
    open_run_contiguous :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
      open_q[s] && SLOT_W'(s) != oldest_q |-> open_q[s == 0 ? RING_SLOTS - 1 : s - 1]);

    free_slot_idle :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
      !allocated_q[s] |-> pending_q[s] == '0 && !open_q[s]);

    pending_in_range :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
      pending_q[s] <= PENDING_W'(PENDING_MAX));
  end

  // binding rules
  bind_matches_tag :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    push && found |-> open_q[target] && tag_q[target] == rx_tuser_i);

  unmatched_has_no_open_tag :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    push && !found |-> match == '0);

  stale_closes_oldest :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    stale_err_o |-> closing[oldest_q]);

  no_younger_close_than_target :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    push && found |-> (closing & ~older) == (rx_tlast_i ? RING_SLOTS'(1) << target : '0));

  // receive buffer
  no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    push |-> !filled_q[RX_DEPTH-1]);

  no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) head_pop_i |-> filled_q[0]);

  buffer_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) filled_q[1] |-> filled_q[0]);

  logic head_wait;
  assign head_wait = head_valid_o && !head_pop_i;

  head_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) head_wait |=> head_valid_o);

  head_data_held :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    head_wait |=> $stable(head_o));

`endif

endmodule
