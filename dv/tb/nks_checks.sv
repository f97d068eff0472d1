module nks_babai_checks
  import nks_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input nks_adm_t adm_i,
    input nks_tok_t root_tok_o
);

  nks_adm_t adm_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) adm_q <= '0;
    else adm_q <= adm_i;
  end

  // checks start at the first edge after reset, since the clock may stand still through it
  logic checks_on_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) checks_on_q <= 1'b0;
    else checks_on_q <= 1'b1;
  end

  // root token copies the admitted vector one cycle later
  root_token_timing :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    root_tok_o.valid == adm_q.valid);

  root_token_fields :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) root_tok_o.valid |->
      root_tok_o.vid == adm_q.vid && root_tok_o.slot == adm_q.slot
      && root_tok_o.tag == adm_q.tag && root_tok_o.last == adm_q.last
      && root_tok_o.err == adm_q.err && root_tok_o.bound == adm_q.bound);

endmodule

bind nks_babai nks_babai_checks u_babai_checks (
    .clk(clk),
    .rst_n(rst_n),
    .adm_i(adm_i),
    .root_tok_o(root_tok_o)
);
