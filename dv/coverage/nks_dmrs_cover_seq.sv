module nks_dmrs_cover_seq
  import nks_dmrs_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             restart,
    input logic             jumping,
    input logic             load,
    input logic [CRB_W-1:0] start
);

  localparam int TOP_BLOCKS = 2464;

  // a faulty head taken, or a closed head dropped, before its jump ends
  restart_while_jumping :
  cover property (@(posedge clk) disable iff (!rst_n) restart && jumping);

  // the first common block and the last ten, which need the top offset bit
  jump_to_block_zero :
  cover property (@(posedge clk) disable iff (!rst_n) load && start == '0);

  jump_to_top_blocks :
  cover property (@(posedge clk) disable iff (!rst_n) load && start >= CRB_W'(TOP_BLOCKS));

endmodule

bind nks_dmrs_seq nks_dmrs_cover_seq u_cover_seq (
    .clk(clk),
    .rst_n(rst_n),
    .restart(restart),
    .jumping(prep_q == PREP_JUMP),
    .load(load),
    .start(head_job_i.start)
);
