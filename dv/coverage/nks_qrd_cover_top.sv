module nks_qrd_cover_top
  import nks_qrd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic psel,
    input logic penable,
    input logic received,
    input logic loaded,
    input logic contexts,
    input logic vectors,
    input logic orders,
    input logic [2:0] counters_full,
    input logic [2:0] counting
);

  // resets in traffic, one point per buffer holding beats
  reset_with_received :
  cover property (@(posedge clk) $fell(rst_n) && $past(received));

  reset_with_loaded :
  cover property (@(posedge clk) $fell(rst_n) && $past(loaded));

  reset_with_contexts :
  cover property (@(posedge clk) $fell(rst_n) && $past(contexts));

  reset_with_vectors :
  cover property (@(posedge clk) $fell(rst_n) && $past(vectors));

  reset_with_orders :
  cover property (@(posedge clk) $fell(rst_n) && $past(orders));

  apb_at_release :
  cover property (@(posedge clk) $rose(rst_n) && psel && penable);

  // event counters
  counter_at_limit :
  cover property (@(posedge clk) disable iff (!rst_n) (counters_full & counting) != '0);

endmodule

bind nks_qrd_top nks_qrd_cover_top u_cover_top (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .received(u_ring.filled_q[0]),
    .loaded(u_load.occupied_q != '0),
    .contexts(u_out.ctx_count_q != '0 || ctx_tvalid),
    .vectors(u_out.vec_count_q != '0 || vec_tvalid),
    .orders(u_out.ord_count_q != '0 || ord_tvalid),
    .counters_full({u_regs.rank_q == '1, u_regs.zsat_q == '1, u_regs.clamp_q == '1}),
    .counting({u_regs.rank_add_i != '0, u_regs.zsat_add_i, u_regs.clamp_add_i})
);
