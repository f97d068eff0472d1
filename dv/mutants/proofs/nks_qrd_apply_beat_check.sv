// Bound into the apply unit of M61, whose beat register loads on every row. A
// copy of the register with the unchanged enable (the last row of a round)
// must hold the same value whenever the beat is valid, because the output
// buffer writes the beat and the ring counts the done slot only under it.
module nks_qrd_apply_beat_check
  import nks_qrd_pkg::*;
#(
    parameter int WIDTH = 1
) (
    input logic clk,
    input logic rst_n,
    input logic round_valid,
    input logic round_last_row,
    input logic [WIDTH-1:0] capture,
    input logic zbeat_valid_q,
    input logic [WIDTH-1:0] zbeat_meta_q
);

  logic initial_q = 1'b1;

  always_ff @(posedge clk) initial_q <= 1'b0;

  always_comb begin
    if (initial_q) assume (!rst_n);
  end

  logic [WIDTH-1:0] unchanged_q;

  always_ff @(posedge clk) begin
    if (round_valid && round_last_row) unchanged_q <= capture;
  end

  always_comb begin
    if (!initial_q && zbeat_valid_q) assert (zbeat_meta_q == unchanged_q);
  end

endmodule

bind nks_qrd_apply nks_qrd_apply_beat_check #(
    .WIDTH($bits(zbeat_meta_q))
) u_beat_check (
    .clk(clk),
    .rst_n(rst_n),
    .round_valid(round_valid),
    .round_last_row(round_last_row),
    .capture({
      stage_meta_q[SHIFTED].unmatched,
      stage_meta_q[SHIFTED].tag,
      stage_meta_q[SHIFTED].last,
      stage_meta_q[SHIFTED].slot
    }),
    .zbeat_valid_q(zbeat_valid_q),
    .zbeat_meta_q(zbeat_meta_q)
);
