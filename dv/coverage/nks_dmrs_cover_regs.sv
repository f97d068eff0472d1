module nks_dmrs_cover_regs
  import nks_dmrs_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic set_at_clear,
    input logic clear_with_event
);

  error_set_at_clear :
  cover property (@(posedge clk) disable iff (!rst_n) set_at_clear);

  counter_clear_with_event :
  cover property (@(posedge clk) disable iff (!rst_n) clear_with_event);

endmodule

bind nks_dmrs_regs nks_dmrs_cover_regs u_cover_regs (
    .clk(clk),
    .rst_n(rst_n),
    .set_at_clear((err_set_i & err_clear) != '0),
    .clear_with_event(count_clear && (job_written_i || block_written_i || sat_add_i != '0))
);
