module nks_qrd_cover_step
  import nks_qrd_pkg::*;
#(
    parameter int POSITION = 0
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  selecting,
    input nks_qrd_rec_t          rec,
    input logic         [NW-1:0] pivot_norm
);

  logic sorting;
  logic tie;

  assign sorting = selecting && rec.desc.sort && !rec.desc.fault
      && int'(rec.desc.layers) > POSITION;

  // the pivot shares its norm with another remaining column
  always_comb begin
    int equal;
    equal = 0;
    for (int c = 0; c < LAYERS; c++) begin
      if (rec.remaining[c] && rec.cols[c].norm == pivot_norm) equal++;
    end
    tie = equal > 1;
  end

  pivot_tie :
  cover property (@(posedge clk) disable iff (!rst_n) sorting && tie);

endmodule

bind nks_qrd_step nks_qrd_cover_step #(
    .POSITION(POSITION)
) u_cover_step (
    .clk(clk),
    .rst_n(rst_n),
    .selecting(at_select),
    .rec(rec_in),
    .pivot_norm(pivot_norm_d)
);
