module nks_cover_load
  import nks_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic accept_en,
    input logic ctx_tvalid,
    input logic first,
    input logic alloc_free,
    input logic raised
);

  ring_full :
  cover property (@(posedge clk) disable iff (!rst_n)
    accept_en && ctx_tvalid && first && !alloc_free);

  raised_diagonal :
  cover property (@(posedge clk) disable iff (!rst_n) raised);

endmodule

bind nks_ctx_load nks_cover_load u_cover_load (
    .clk(clk),
    .rst_n(rst_n),
    .accept_en(accept_en_i),
    .ctx_tvalid(ctx_tvalid),
    .first(first),
    .alloc_free(alloc_free_i),
    .raised(|(diag_active & diag_raise & ~diag_negative))
);
