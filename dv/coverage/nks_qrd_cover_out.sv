module nks_qrd_cover_out
  import nks_qrd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic packet_waiting,
    input logic held,
    input logic ctx_stall,
    input logic ctx_full,
    input logic vec_stall,
    input logic vec_full,
    input logic ord_stall,
    input logic ord_full
);

  // a packet waits behind an unmatched vector
  barrier_holds_context :
  cover property (@(posedge clk) disable iff (!rst_n) packet_waiting && held);

  // each output stalled with its buffer full, the context buffer in the large build only
  if (SLOTS * DET_BEATS > CTX_DEPTH) begin : g_credit_limit
    context_stalled_full :
    cover property (@(posedge clk) disable iff (!rst_n) ctx_stall && ctx_full);
  end

  vector_stalled_full :
  cover property (@(posedge clk) disable iff (!rst_n) vec_stall && vec_full);

  order_stalled_full :
  cover property (@(posedge clk) disable iff (!rst_n) ord_stall && ord_full);

endmodule

// The context buffer counts as full when it has no room for another packet.
bind nks_qrd_out nks_qrd_cover_out u_cover_out (
    .clk(clk),
    .rst_n(rst_n),
    .packet_waiting(ctx_count_q != '0),
    .held(ctx_hold),
    .ctx_stall(ctx_tvalid && !ctx_tready),
    .ctx_full(ctx_count_q + CTX_COUNT_W'(1) > CTX_COUNT_W'(CTX_DEPTH - DET_BEATS)),
    .vec_stall(vec_tvalid && !vec_tready),
    .vec_full(vec_count_q + VEC_COUNT_W'(1) == VEC_COUNT_W'(VEC_DEPTH)),
    .ord_stall(ord_tvalid && !ord_tready),
    .ord_full(ord_count_q + ORD_COUNT_W'(1) == ORD_COUNT_W'(ORDER_DEPTH))
);
