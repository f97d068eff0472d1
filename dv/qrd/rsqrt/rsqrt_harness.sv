module rsqrt_harness
  import nks_qrd_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              valid_i,
    input  logic [    NW-1:0] x_i,
    output logic              valid_o,
    output logic [MANT_W-1:0] mant_o,
    output logic [ EXP_W-1:0] exp_o,
    output logic [ RSQ_W-1:0] y_o,
    output logic [       7:0] latency_o
);

  assign latency_o = 8'(RSQ_LATENCY);

  nks_qrd_rsqrt rsqrt (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid_i(valid_i),
      .x_i    (x_i),
      .valid_o(valid_o),
      .mant_o (mant_o),
      .exp_o  (exp_o),
      .y_o    (y_o)
  );

endmodule
