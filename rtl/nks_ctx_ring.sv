module nks_ctx_ring
  import nks_pkg::*;
#(
    parameter nks_cfg_t CFG = NKS_CFG
) (
    input logic clk,
    input logic rst_n,

    input logic              alloc_i,
    input logic              open_i,
    input logic [SLOT_W-1:0] open_slot_i,

    input logic              close_i,
    input logic [  SLOT_W:0] close_count_i,
    input logic              bind_i,
    input logic [SLOT_W-1:0] bind_slot_i,
    input logic              release_i,
    input logic [SLOT_W-1:0] release_slot_i,

    output logic [SLOT_W-1:0] alloc_ptr_o,
    output logic alloc_free_o,
    output logic [SLOT_W-1:0] oldest_o,
    output logic [SLOTS-1:0] live_o,
    output logic [SLOTS-1:0] ready_o,
    output logic [$clog2(SLOTS+1)-1:0] free_slots_o
);

  // admitted vectors still owe their release, and up to two more wait bound in the input buffer
  localparam int BOUND_MAX = OUT_DEPTH + 2;
  localparam int COUNT_W = $clog2(BOUND_MAX + 1);
  localparam int FREE_SLOTS_W = $clog2(SLOTS + 1);

  typedef enum logic [1:0] {
    SLOT_FREE,
    SLOT_LOADING,
    SLOT_OPEN,
    SLOT_CLOSED
  } slot_state_e;

  slot_state_e state_q[SLOTS];
  logic [COUNT_W-1:0] count_q[SLOTS];
  logic [SLOTS-1:0] pending_q;
  logic [SLOT_W-1:0] alloc_ptr_q;
  logic [SLOT_W-1:0] oldest_q;

  logic unused;
  assign unused = ^CFG;

  // live slots form one run of the ring, from the oldest up to the allocation pointer
  logic [SLOTS-1:0] closing;
  logic [SLOTS-1:0] freeing;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      closing[s] = close_i && live_o[s] && {1'b0, SLOT_W'(s) - oldest_q} < close_count_i;
      freeing[s] = state_q[s] == SLOT_CLOSED && !pending_q[s] && count_q[s] == '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < SLOTS; s++) begin
        state_q[s] <= SLOT_FREE;
        count_q[s] <= '0;
      end
      pending_q <= '0;
      alloc_ptr_q <= '0;
      oldest_q <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (alloc_i && alloc_ptr_q == SLOT_W'(s)) begin
          state_q[s] <= SLOT_LOADING;
        end else if (closing[s]) begin
          state_q[s] <= SLOT_CLOSED;
        end else if (open_i && open_slot_i == SLOT_W'(s) && state_q[s] == SLOT_LOADING) begin
          state_q[s] <= SLOT_OPEN;
        end else if (freeing[s]) begin
          state_q[s] <= SLOT_FREE;
        end

        if (alloc_i && alloc_ptr_q == SLOT_W'(s)) begin
          pending_q[s] <= 1'b1;
        end else if (open_i && open_slot_i == SLOT_W'(s)) begin
          pending_q[s] <= 1'b0;
        end

        count_q[s] <= count_q[s] + COUNT_W'(bind_i && bind_slot_i == SLOT_W'(s))
            - COUNT_W'(release_i && release_slot_i == SLOT_W'(s));
      end

      if (alloc_i) alloc_ptr_q <= alloc_ptr_q + 1'b1;
      if (close_i) oldest_q <= oldest_q + close_count_i[SLOT_W-1:0];
    end
  end

  // flags for the loader, binding and STATUS
  logic [FREE_SLOTS_W-1:0] free_count;
  logic [FREE_SLOTS_W-1:0] live_count;

  // a slot closed while it loads still finishes its tables for the vectors already bound to it
  always_comb begin
    free_count = '0;
    live_count = '0;
    for (int s = 0; s < SLOTS; s++) begin
      live_o[s]  = state_q[s] == SLOT_LOADING || state_q[s] == SLOT_OPEN;
      ready_o[s] = state_q[s] != SLOT_FREE && !pending_q[s];
      free_count = free_count + FREE_SLOTS_W'(state_q[s] == SLOT_FREE);
      live_count = live_count + FREE_SLOTS_W'(live_o[s]);
    end
  end

  assign alloc_ptr_o = alloc_ptr_q;
  assign alloc_free_o = state_q[alloc_ptr_q] == SLOT_FREE;
  assign oldest_o = oldest_q;
  assign free_slots_o = free_count;

`ifndef SYNTHESIS

  // checks start at the first edge after reset, since the clock may stand still through it
  logic checks_on_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) checks_on_q <= 1'b0;
    else checks_on_q <= 1'b1;
  end

  alloc_only_free :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) alloc_i |-> alloc_free_o);

  bind_only_live :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    bind_i |-> live_o[bind_slot_i]);

  release_only_referenced :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    release_i |-> count_q[release_slot_i] != '0);

  open_only_pending :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    open_i |-> pending_q[open_slot_i]);

  close_within_live :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    close_i |-> live_o[oldest_q] && close_count_i != '0
        && close_count_i <= (SLOT_W + 1)'(live_count));

  live_run_starts_at_oldest :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    live_o != '0 |-> live_o[oldest_q]);

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot_check
    free_never_referenced :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
      state_q[s] == SLOT_FREE |-> count_q[s] == '0 && !pending_q[s]);

    count_in_range :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
      count_q[s] <= COUNT_W'(BOUND_MAX));

    ready_after_load :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
      state_q[s] == SLOT_OPEN |-> ready_o[s]);

    live_inside_run :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
      live_o[s] && SLOT_W'(s) != oldest_q |-> live_o[SLOT_W'(s)-1'b1]);
  end

`endif

endmodule
