module nks_qrd_cover_form
  import nks_qrd_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                formed,
    input logic [  LAYERS-1:0] active,
    input logic [  LAYERS-1:0] deficient,
    input logic                noise_zero,
    input logic                sort,
    input logic [LAYERS_W-1:0] layers,
    input logic                clamped_low,
    input logic                clamped_high,
    input logic [  EOUT_W-1:0] exponent
);

  logic [LAYERS-1:0] deficient_at;

  assign deficient_at = active & deficient;

  // rank-deficient pivots, written out per position
  deficient_position0 :
  cover property (@(posedge clk) disable iff (!rst_n) formed && deficient_at[0]);

  deficient_position1 :
  cover property (@(posedge clk) disable iff (!rst_n) formed && deficient_at[1]);

  if (LAYERS > 2) begin : g_upper
    deficient_position2 :
    cover property (@(posedge clk) disable iff (!rst_n) formed && deficient_at[2]);

    deficient_position3 :
    cover property (@(posedge clk) disable iff (!rst_n) formed && deficient_at[3]);
  end

  // order and scale
  sort_off :
  cover property (@(posedge clk) disable iff (!rst_n) formed && !sort && layers > LAYERS_W'(1));

  output_exponent_zero :
  cover property (@(posedge clk) disable iff (!rst_n) formed && exponent == '0);

  // LLR scale
  nvr_noise_zero :
  cover property (@(posedge clk) disable iff (!rst_n) formed && noise_zero);

  shift_clamped_low :
  cover property (@(posedge clk) disable iff (!rst_n) formed && !noise_zero && clamped_low);

  shift_clamped_high :
  cover property (@(posedge clk) disable iff (!rst_n) formed && !noise_zero && clamped_high);

endmodule

bind nks_qrd_form nks_qrd_cover_form u_cover_form (
    .clk(clk),
    .rst_n(rst_n),
    .formed(first_load && !fault),
    .active(active),
    .deficient(rec_i.deficient),
    .noise_zero(rec_i.desc.noise_zero),
    .sort(rec_i.desc.sort),
    .layers(rec_i.desc.layers),
    .clamped_low(llr_shift < 0),
    .clamped_high(llr_shift > SHIFT_CALC_W'(LLR_SHIFT_MAX)),
    .exponent(exponent_q)
);
