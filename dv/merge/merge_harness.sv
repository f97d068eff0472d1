module merge_harness
  import nks_pkg::*;
#(
    parameter int FILL = NKS_CFG.k_max,
    parameter int ROW  = 0
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           in_valid,
    input  logic                           in_live,
    input  logic                           in_first,
    input  logic [             RANK_W-1:0] in_rank,
    input  logic [           METRIC_W-1:0] in_metric,
    input  logic [   MAX_LEVELS*SYM_W-1:0] in_sym,
    input  logic [     MAX_LEVELS*S_W-1:0] in_s,
    input  logic [           METRIC_W-1:0] in_key,
    input  logic                           in_key_lo,
    input  logic [           METRIC_W-1:0] in_second,
    input  logic                           in_second_lo,
    input  logic                           lo_live,
    input  logic [              SYM_W-1:0] lo_sym,
    input  logic [             WIDE_W-1:0] lo_w,
    input  logic [             WIDE_W-1:0] lo_diff,
    input  logic                           hi_live,
    input  logic [              SYM_W-1:0] hi_sym,
    input  logic [             WIDE_W-1:0] hi_w,
    input  logic [             WIDE_W-1:0] hi_diff,
    input  logic [             WIDE_W-1:0] in_step,
    input  logic [              SYM_W-1:0] in_max_sym,
    input  logic                           tok_valid,
    input  logic                           tok_err,
    input  logic [              VID_W-1:0] tok_vid,
    input  logic [                K_W-1:0] tok_k,
    input  logic [           METRIC_W-1:0] tok_c,
    input  logic [MAX_LEVELS*METRIC_W-1:0] tok_thr,
    output logic                           out_valid,
    output logic                           out_live,
    output logic                           out_first,
    output logic [             RANK_W-1:0] out_rank,
    output logic [           METRIC_W-1:0] out_metric,
    output logic [   MAX_LEVELS*SYM_W-1:0] out_sym,
    output logic [     MAX_LEVELS*S_W-1:0] out_s,
    output logic                           otok_valid,
    output logic                           otok_err,
    output logic [              VID_W-1:0] otok_vid,
    output logic [                K_W-1:0] otok_k,
    output logic [           METRIC_W-1:0] otok_c,
    output logic [MAX_LEVELS*METRIC_W-1:0] otok_thr
);

  nks_kids_t kids;
  nks_tok_t  tok;
  nks_node_t node;
  nks_tok_t  tok_out;

  always_comb begin
    kids = '0;
    kids.node.valid = in_valid;
    kids.node.live = in_live;
    kids.node.first = in_first;
    kids.node.rank = in_rank;
    kids.node.metric = in_metric;
    kids.node.sym = in_sym;
    kids.node.s = in_s;
    kids.key = in_key;
    kids.key_lo = in_key_lo;
    kids.second = in_second;
    kids.second_lo = in_second_lo;
    kids.lo = '{live: lo_live, sym: lo_sym, w: lo_w, diff: lo_diff};
    kids.hi = '{live: hi_live, sym: hi_sym, w: hi_w, diff: hi_diff};
    kids.step = in_step;
    kids.max_sym = in_max_sym;

    tok = '0;
    tok.valid = tok_valid;
    tok.err = tok_err;
    tok.vid = tok_vid;
    tok.tag = TAG_W'(tok_vid);
    tok.k = tok_k;
    tok.c = tok_c;
    tok.thr = tok_thr;
  end

  nks_merge #(
      .CFG (NKS_CFG),
      .ROW (ROW),
      .FILL(FILL)
  ) u_merge (
      .clk   (clk),
      .rst_n (rst_n),
      .kids_i(kids),
      .tok_i (tok),
      .node_o(node),
      .tok_o (tok_out),
      .ann_o (),
      .sym_hot_o ()
  );

  assign out_valid = node.valid;
  assign out_live = node.live;
  assign out_first = node.first;
  assign out_rank = node.rank;
  assign out_metric = node.metric;
  assign out_sym = node.sym;
  assign out_s = node.s;
  assign otok_valid = tok_out.valid;
  assign otok_err = tok_out.err;
  assign otok_vid = tok_out.vid;
  assign otok_k = tok_out.k;
  assign otok_c = tok_out.c;
  assign otok_thr = tok_out.thr;

endmodule
