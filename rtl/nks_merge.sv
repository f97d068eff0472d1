module nks_merge #(
    parameter nks_pkg::nks_cfg_t CFG = nks_pkg::NKS_CFG,
    parameter int ROW = 0,
    parameter int FILL = CFG.k_max,
    parameter type kids_t = nks_pkg::nks_kids_t,
    parameter type node_t = nks_pkg::nks_node_t,
    parameter type tok_t = nks_pkg::nks_tok_t,
    parameter type ann_t = nks_pkg::nks_ann_t
) (
    input logic clk,
    input logic rst_n,
    input kids_t kids_i,
    input tok_t tok_i,
    output node_t node_o,
    output logic [nks_pkg::MAX_LEVELS-1:0][nks_pkg::NUM_MULT-1:0] sym_hot_o,
    output tok_t tok_o,
    output ann_t ann_o
);

  import nks_pkg::*;

  localparam int BANKS = 2;
  localparam logic [RANK_W-1:0] LAST_FILL = RANK_W'(FILL - 1);

  logic fill_bank_q;
  logic tok_bank_q;
  logic [RANK_W-1:0] fill_count_q;

  logic [BANKS-1:0] bank_fill;
  logic [BANKS-1:0] bank_tok;
  logic [BANKS-1:0] bank_retire;
  node_t bank_node[BANKS];
  tok_t bank_tok_out[BANKS];

  logic slot_valid;
  logic [RANK_W-1:0] slot;
  logic slot_last;

  assign slot_valid = kids_i.node.valid;
  assign slot = kids_i.node.first ? '0 : fill_count_q;
  assign slot_last = (slot == LAST_FILL);

  // burst and token order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_bank_q  <= 1'b0;
      tok_bank_q   <= 1'b0;
      fill_count_q <= '0;
    end else begin
      if (slot_valid) begin
        fill_count_q <= slot_last ? '0 : slot + 1'b1;
        if (slot_last) fill_bank_q <= !fill_bank_q;
      end
      if (tok_i.valid) tok_bank_q <= !tok_bank_q;
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_tok
    assign bank_tok[b] = tok_i.valid && (tok_bank_q == 1'(b));
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_route
    assign bank_fill[b] = slot_valid && (fill_bank_q == 1'(b));
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    nks_merge_bank #(
        .CFG   (CFG),
        .ROW   (ROW),
        .FILL  (FILL),
        .kids_t(kids_t),
        .node_t(node_t),
        .tok_t (tok_t)
    ) u_bank (
        .clk         (clk),
        .rst_n       (rst_n),
        .fill_valid_i(bank_fill[b]),
        .fill_rank_i (slot),
        .fill_last_i (slot_last),
        .fill_kids_i (kids_i),
        .tok_valid_i (bank_tok[b]),
        .tok_i       (tok_i),
        .retire_o    (bank_retire[b]),
        .node_o      (bank_node[b]),
        .tok_o       (bank_tok_out[b])
    );
  end

  // output register
  logic  out_valid_q;
  logic  out_first_q;
  logic  out_live_q;
  node_t out_node_q;
  tok_t  out_tok_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_first_q <= 1'b0;
      out_live_q  <= 1'b0;
    end else begin
      out_valid_q <= |bank_retire;
      out_first_q <= bank_retire[1] ? bank_node[1].first : bank_node[0].first;
      out_live_q  <= bank_retire[1] ? bank_node[1].live : bank_node[0].live;
    end
  end

  // Every symbol is also kept one-hot (bit k for symbol 2k - MAX_SYM, no bit
  // for zero). The cancel unit selects its multiples from these bits instead of
  // decoding the new symbol behind its fan-out.
  node_t out_node_d;
  logic [MAX_LEVELS-1:0][NUM_MULT-1:0] out_hot_q;

  assign out_node_d = bank_retire[1] ? bank_node[1] : bank_node[0];

  always_ff @(posedge clk) begin
    out_node_q <= out_node_d;
    out_tok_q  <= bank_retire[1] ? bank_tok_out[1] : bank_tok_out[0];
    for (int row = 0; row < MAX_LEVELS; row++) begin
      for (int k = 0; k < NUM_MULT; k++) begin
        out_hot_q[row][k] <= (out_node_d.sym[row] == sym_t'(2 * k - MAX_SYM));
      end
    end
  end

  always_comb begin
    node_o = out_node_q;
    node_o.valid = out_valid_q;
    node_o.first = out_first_q;
    node_o.live = out_live_q;
    tok_o = out_tok_q;
    tok_o.valid = out_first_q;
  end

  assign sym_hot_o = out_hot_q;

  // A bank's first retire cycle is one cycle ahead of the output register,
  // so the survivor burst is announced straight from the bank's token.
  always_comb begin
    ann_o = '0;
    for (int b = 0; b < BANKS; b++) begin
      if (bank_tok_out[b].valid) begin
        ann_o.valid = 1'b1;
        ann_o.vid   = bank_tok_out[b].vid;
        ann_o.slot  = bank_tok_out[b].slot;
      end
    end
  end

`ifndef SYNTHESIS
  // checks start at the first edge after reset, since the clock may stand still through it
  // look-back properties sample the flag in the body too, as disable iff sees it set at that edge
  logic checks_on_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) checks_on_q <= 1'b0;
    else checks_on_q <= 1'b1;
  end

  a_one_retire :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) !(&bank_retire))
  else $error("both banks retiring");

  a_burst_start :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    slot_valid |-> kids_i.node.first == (fill_count_q == '0))
  else $error("burst start out of place");

  a_burst_rank :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    slot_valid |-> kids_i.node.rank == slot)
  else $error("parent rank differs from its slot");

  a_empty_stays :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    checks_on_q && node_o.valid && !node_o.first && !$past(node_o.live) |-> !node_o.live)
  else $error("survivor after an empty slot");

  a_ann_ahead :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) ann_o.valid |=> tok_o.valid)
  else $error("announcement without its token");

  ann_t ann_last;

  always_ff @(posedge clk) ann_last <= ann_o;

  a_ann_behind :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    checks_on_q && tok_o.valid |-> ann_last.valid && tok_o.vid == ann_last.vid
        && tok_o.slot == ann_last.slot)
  else $error("token without its announcement");

  a_sorted_out :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    checks_on_q && node_o.valid && !node_o.first && node_o.live |-> node_o.metric >= $past(
      node_o.metric
  ))
  else $error("survivors out of order");
`endif

endmodule
