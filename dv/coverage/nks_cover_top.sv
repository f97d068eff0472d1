module nks_cover_top
  import nks_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  psel,
    input logic                  penable,
    input logic                  llr_tvalid,
    input logic                  llr_tready,
    input logic [LLR_USER_W-1:0] llr_tuser,
    input logic [     VID_W:0]   in_flight
);

  logic llr_beat;
  assign llr_beat = llr_tvalid && llr_tready;

  // output flags
  saturated_llr :
  cover property (@(posedge clk) disable iff (!rst_n) llr_beat && llr_tuser[USER_SAT_BIT]);

  fallback_llr :
  cover property (@(posedge clk) disable iff (!rst_n) llr_beat && llr_tuser[USER_FALLBACK_BIT]);

  error_llr :
  cover property (@(posedge clk) disable iff (!rst_n) llr_beat && llr_tuser[USER_ERR_BIT]);

  llr_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) llr_tvalid && !llr_tready);

  // resets
  reset_in_traffic :
  cover property (@(posedge clk) $fell(rst_n) && $past(in_flight) != '0);

  apb_at_release :
  cover property (@(posedge clk) $rose(rst_n) && psel && penable);

endmodule

bind nks_top nks_cover_top u_cover_top (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .llr_tvalid(llr_tvalid),
    .llr_tready(llr_tready),
    .llr_tuser(llr_tuser),
    .in_flight(in_flight)
);
