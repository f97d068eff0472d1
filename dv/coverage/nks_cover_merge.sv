module nks_cover_merge
  import nks_pkg::*;
#(
    parameter int FILL = 1
) (
    input logic    clk,
    input logic    rst_n,
    input logic    retiring,
    input logic    live,
    input logic    in_list,
    input logic    head_dead,
    input metric_t head_metric,
    input metric_t threshold,
    input logic    second_dead,
    input metric_t second_metric,
    input logic    next_live,
    input metric_t next_metric,
    input logic    counting
);

  // The next entry always belongs to another parent, because the frontier
  // holds one entry per parent.
  tie_between_parents :
  cover property (@(posedge clk) disable iff (!rst_n)
    FILL > 1 && live && !second_dead && second_metric == head_metric
        && head_metric != METRIC_MAX);

  saturated_survivor :
  cover property (@(posedge clk) disable iff (!rst_n) live && head_metric == METRIC_MAX);

  crosses_saturation :
  cover property (@(posedge clk) disable iff (!rst_n)
    retiring && !head_dead && head_metric != METRIC_MAX && next_live && next_metric == METRIC_MAX);

  saturated_order :
  cover property (@(posedge clk) disable iff (!rst_n)
    retiring && !head_dead && counting && next_live);

  threshold_cut :
  cover property (@(posedge clk) disable iff (!rst_n)
    retiring && in_list && !head_dead && head_metric > threshold);

endmodule

bind nks_merge_bank nks_cover_merge #(
    .FILL(FILL)
) u_cover_merge (
    .clk(clk),
    .rst_n(rst_n),
    .retiring(retiring),
    .live(node_o.live),
    .in_list(!tok_q.err && {1'b0, slot_q} < tok_q.k),
    .head_dead(entry_q[0].dead),
    .head_metric(entry_q[0].metric),
    .threshold(tok_q.thr[ROW]),
    .second_dead(entry_q[FILL > 1 ? 1 : 0].dead),
    .second_metric(entry_q[FILL > 1 ? 1 : 0].metric),
    .next_live(walk_head.next_live),
    .next_metric(walk_head.next_metric),
    .counting(walk_head.sat)
);
