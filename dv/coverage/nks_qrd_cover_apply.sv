module nks_qrd_cover_apply
  import nks_qrd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic rounding,
    input logic real_clipped,
    input logic real_negative,
    input logic imag_clipped,
    input logic imag_negative,
    input logic faulty_start
);

  logic clipped_high;
  logic clipped_low;

  assign clipped_high = (real_clipped && !real_negative) || (imag_clipped && !imag_negative);
  assign clipped_low  = (real_clipped && real_negative) || (imag_clipped && imag_negative);

  // z saturation, which the branch counters of the saturating function miss
  z_saturated_high :
  cover property (@(posedge clk) disable iff (!rst_n) rounding && clipped_high);

  z_saturated_low :
  cover property (@(posedge clk) disable iff (!rst_n) rounding && clipped_low);

  faulty_context_vector :
  cover property (@(posedge clk) disable iff (!rst_n) faulty_start);

endmodule

bind nks_qrd_apply nks_qrd_cover_apply u_cover_apply (
    .clk(clk),
    .rst_n(rst_n),
    .rounding(round_valid && !stage_meta_q[SHIFTED].zero),
    .real_clipped(zr_clipped),
    .real_negative(zr_entry[OUT_W-1]),
    .imag_clipped(zi_clipped),
    .imag_negative(zi_entry[OUT_W-1]),
    .faulty_start(pop && !head_i.unmatched && head_setting.fault)
);
