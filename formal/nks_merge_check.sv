module nks_merge_check
  import nks_pkg::*;
#(
    parameter int K_MAX = 2
) (
    input logic clk,
    input logic rst_n,

    input logic start,
    input logic parent_live,
    input metric_t parent_metric,
    input logic signed [6:0] parent_b,
    input logic [1:0] row_diag,
    input logic wide,
    input logic [K_W-1:0] tok_k,
    input metric_t tok_thr,
    input logic tok_err
);

  localparam nks_cfg_t CFG = '{layers: 1, levels: 2, k_max: K_MAX, engines: 2};
  localparam int ROW = 0;
  localparam int BURST_W = $clog2(K_MAX + 1);
  localparam int SMALL_W = 16;
  localparam nks_side_t SIDE_DEAD = '{live: 1'b0, sym: '0, w: WIDE_SAT, diff: WIDE_SAT};

  typedef logic signed [SMALL_W-1:0] small_t;

  // start in reset
  logic initial_q = 1'b1;

  always_ff @(posedge clk) initial_q <= 1'b0;

  always_comb begin
    if (initial_q) assume (!rst_n);
  end

  // bursts of K_MAX parents on consecutive cycles, the token with the first
  logic [BURST_W-1:0] burst_q;
  logic slot_valid;
  logic slot_first;
  logic [RANK_W-1:0] slot_rank;

  assign slot_first = burst_q == '0 && start;
  assign slot_valid = burst_q != '0 || start;
  assign slot_rank  = slot_first ? '0 : RANK_W'(burst_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) burst_q <= '0;
    else if (slot_valid)
      burst_q <= (slot_rank == RANK_W'(K_MAX - 1)) ? '0 : BURST_W'(slot_rank + 1'b1);
  end

  // expand model: the nearest points on each side of b, as in the slicer
  small_t diag;
  small_t max_sym;
  small_t lo_sym;
  small_t hi_sym;
  logic lo_any;
  logic hi_any;
  small_t lo_offset;
  small_t hi_offset;
  nks_side_t side_lo;
  nks_side_t side_hi;
  logic lo_first;
  nks_kids_t kids;
  nks_tok_t tok;

  // the row, and so its diagonal and size, is the same for every parent of a burst
  logic [1:0] burst_diag_q;
  logic burst_wide_q;
  logic [1:0] burst_diag;
  logic burst_wide;

  always_ff @(posedge clk) begin
    if (slot_first) begin
      burst_diag_q <= row_diag;
      burst_wide_q <= wide;
    end
  end

  assign burst_diag = slot_first ? row_diag : burst_diag_q;
  assign burst_wide = slot_first ? wide : burst_wide_q;
  assign diag = small_t'(DIAG_MIN) + small_t'(burst_diag);
  assign max_sym = burst_wide ? small_t'(3) : small_t'(1);

  always_comb begin
    lo_any = 1'b0;
    hi_any = 1'b0;
    lo_sym = '0;
    hi_sym = '0;
    for (int s = -3; s <= 3; s += 2) begin
      if (small_t'(s) >= -max_sym && small_t'(s) <= max_sym) begin
        if (diag * small_t'(s) <= small_t'(parent_b)) begin
          lo_any = 1'b1;
          lo_sym = small_t'(s);
        end else if (!hi_any) begin
          hi_any = 1'b1;
          hi_sym = small_t'(s);
        end
      end
    end
    lo_offset = small_t'(parent_b) - diag * lo_sym;
    hi_offset = diag * hi_sym - small_t'(parent_b);
  end

  function automatic nks_side_t side(logic live, small_t sym, small_t offset, small_t diagonal,
                                     metric_t parent);
    nks_side_t result;
    small_t next;
    small_t square;
    next = offset + small_t'(2) * diagonal;
    square = offset * offset;
    result.live = live;
    result.sym = sym_t'(sym);
    result.w = wide_add(metric_wide(parent), wide_t'(square));
    result.diff = wide_t'(next * next - square);
    return live ? result : SIDE_DEAD;
  endfunction

  // first two children in zig-zag order, and each side's sums after them
  small_t lo_later;
  small_t hi_later;
  logic lo_more;
  logic hi_more;
  logic second_lo;
  nks_side_t second_side;
  nks_side_t later_lo;
  nks_side_t later_hi;

  always_comb begin
    side_lo = side(parent_live && lo_any, lo_sym, lo_offset, diag, parent_metric);
    side_hi = side(parent_live && hi_any, hi_sym, hi_offset, diag, parent_metric);
    lo_first = side_lo.live && (!side_hi.live || lo_offset <= hi_offset);

    lo_later = lo_first ? lo_sym - small_t'(2) : lo_sym;
    hi_later = lo_first ? hi_sym : hi_sym + small_t'(2);
    lo_more = side_lo.live && lo_later >= -max_sym;
    hi_more = side_hi.live && hi_later <= max_sym;
    second_lo = lo_more &&
        (!hi_more || small_t'(parent_b) - diag * lo_later <= diag * hi_later - small_t'(parent_b));
    second_side = second_lo ?
        side(lo_more, lo_later, small_t'(parent_b) - diag * lo_later, diag, parent_metric) :
        side(hi_more, hi_later, diag * hi_later - small_t'(parent_b), diag, parent_metric);
    if (second_lo) lo_later = lo_later - small_t'(2);
    else if (hi_more) hi_later = hi_later + small_t'(2);
    later_lo = side(side_lo.live && lo_later >= -max_sym, lo_later,
                    small_t'(parent_b) - diag * lo_later, diag, parent_metric);
    later_hi = side(side_hi.live && hi_later <= max_sym, hi_later,
                    diag * hi_later - small_t'(parent_b), diag, parent_metric);

    kids = '0;
    kids.key = wide_metric(lo_first ? side_lo.w : side_hi.w);
    kids.key_lo = lo_first;
    kids.second = (lo_more || hi_more) ? wide_metric(second_side.w) : METRIC_MAX;
    kids.second_lo = second_lo;
    kids.lo = '{live: side_lo.live, sym: side_lo.sym, w: later_lo.w, diff: later_lo.diff};
    kids.hi = '{live: side_hi.live, sym: side_hi.sym, w: later_hi.w, diff: later_hi.diff};
    kids.step = wide_t'(small_t'(8) * diag * diag);
    kids.max_sym = sym_t'(max_sym);
    kids.node.valid = slot_valid;
    kids.node.first = slot_first;
    kids.node.live = parent_live;
    kids.node.rank = slot_rank;
    kids.node.metric = parent_metric;
    tok = '0;
    tok.valid = slot_first;
    tok.err = tok_err;
    tok.k = tok_k;
    tok.thr[ROW] = tok_thr;
  end

  nks_node_t node;
  nks_tok_t  node_tok;

  nks_merge #(
      .CFG(CFG),
      .ROW(ROW)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .kids_i(kids),
      .tok_i(tok),
      .node_o(node),
      .tok_o(node_tok),
      .ann_o(),
      .sym_hot_o()
  );

  // survivor bursts
  logic previous_live_q;
  metric_t previous_metric_q;
  logic [K_W-1:0] burst_k_q;
  logic [K_W-1:0] survivors_q;
  logic [K_W-1:0] survivors;
  logic [K_W-1:0] burst_k;

  assign burst_k   = node_tok.valid ? node_tok.k : burst_k_q;
  assign survivors = (node.first ? '0 : survivors_q) + K_W'(node.valid && node.live);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      previous_live_q <= 1'b0;
      previous_metric_q <= '0;
      burst_k_q <= '0;
      survivors_q <= '0;
    end else if (node.valid) begin
      previous_live_q <= node.live;
      previous_metric_q <= node.metric;
      burst_k_q <= burst_k;
      survivors_q <= survivors;
    end
  end

  // smallest first child of each parent burst, matched to its survivor burst
  metric_t burst_min_q[2];
  metric_t candidate;
  logic fill_side_q;
  logic out_side_q;

  assign candidate = parent_live ? kids.key : METRIC_MAX;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_side_q <= 1'b0;
      out_side_q  <= 1'b0;
    end else begin
      if (slot_valid && slot_rank == RANK_W'(K_MAX - 1)) fill_side_q <= !fill_side_q;
      if (node.valid && node.first) out_side_q <= !out_side_q;
    end
  end

  always_ff @(posedge clk) begin
    if (slot_valid && (slot_first || candidate < burst_min_q[fill_side_q])) begin
      burst_min_q[fill_side_q] <= candidate;
    end
  end

`ifdef NKS_MERGE_ORDER
  // the first survivor is the smallest child
  always_comb begin
    if (rst_n && node.valid && node.first && node.live)
      assert (node.metric == burst_min_q[out_side_q]);
  end

  // survivors in non-decreasing metric order, none after an empty slot
  always_comb begin
    if (rst_n && node.valid && !node.first && node.live) begin
      assert (previous_live_q);
      assert (node.metric >= previous_metric_q);
    end
  end

  // at most K survivors
  always_comb begin
    if (rst_n && node.valid) begin
      assert (survivors <= burst_k);
      assert (survivors <= K_W'(K_MAX));
    end
  end
`endif

`ifdef NKS_MERGE_BANKS
  // one bank fills while the other retires
  always_comb begin
    if (rst_n) assert (!(u_dut.bank_retire[0] && u_dut.bank_retire[1]));
  end

  for (genvar b = 0; b < 2; b++) begin : g_bank
    always_comb begin
      if (rst_n && u_dut.g_bank[b].u_bank.fill_valid) begin
        assert (u_dut.g_bank[b].u_bank.state_q == 2'd0 || u_dut.g_bank[b].u_bank.state_q == 2'd1);
      end
    end
  end
`endif

`ifdef NKS_MERGE_COVER
  // two live survivors, and a saturated one
  always_comb begin
    if (rst_n) begin
      cover (node.valid && !node.first && node.live);
      cover (node.valid && node.live && node.metric == METRIC_MAX);
      cover (node.valid && !node.first && node.live && previous_metric_q == node.metric);
    end
  end
`endif

endmodule
