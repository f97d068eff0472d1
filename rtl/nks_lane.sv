module nks_lane #(
    parameter nks_pkg::nks_cfg_t CFG = nks_pkg::NKS_CFG,
    parameter type node_t = nks_pkg::nks_node_t,
    parameter type tok_t = nks_pkg::nks_tok_t,
    parameter type kids_t = nks_pkg::nks_kids_t,
    parameter type slot_t = nks_pkg::nks_slot_t,
    parameter type tab_t = nks_pkg::nks_row_tab_t,
    parameter type ann_t = nks_pkg::nks_ann_t
) (
    input logic clk,
    input logic rst_n,
    input slot_t slot_i[nks_pkg::SLOTS],
    input tab_t tab_i[nks_pkg::SLOTS][nks_pkg::MAX_LEVELS],
    input node_t root_i,
    input tok_t root_tok_i,
    input ann_t root_ann_i,
    input tok_t babai_tok_i,
    output node_t node_o,
    output tok_t tok_o,
    output ann_t ann_o
);

  localparam int LEVELS = int'(CFG.levels);
  localparam int K_MAX = int'(CFG.k_max);

  node_t level_node[LEVELS];
  tok_t  level_tok [LEVELS];
  ann_t  level_ann [LEVELS];

  assign level_node[0] = root_i;
  assign level_tok[0]  = root_tok_i;
  assign level_ann[0]  = root_ann_i;

`ifndef SYNTHESIS
  // vector entries by vid, for the exactness check at every level
  nks_pkg::sval_t [nks_pkg::MAX_LEVELS-1:0] root_value[nks_pkg::OUT_DEPTH];

  always_ff @(posedge clk) begin
    if (root_tok_i.valid) root_value[root_tok_i.vid] <= root_i.s;
  end
`endif

  for (genvar level = 1; level <= LEVELS; level++) begin : g_level
    localparam int ROW = LEVELS - level;

    tab_t row_tab[nks_pkg::SLOTS];
    node_t parent;
    tok_t parent_tok;
    kids_t kids;
    tok_t kids_tok;
    tok_t merge_tok_in;
    node_t survivor;
    logic [nks_pkg::MAX_LEVELS-1:0][nks_pkg::NUM_MULT-1:0] survivor_hot;
    tok_t survivor_tok;
    ann_t survivor_ann;

    for (genvar slot = 0; slot < nks_pkg::SLOTS; slot++) begin : g_slot
      assign row_tab[slot] = tab_i[slot][ROW];
    end

    assign parent = level_node[level-1];
    assign parent_tok = level_tok[level-1];

    nks_expand #(
        .CFG(CFG),
        .ROW(ROW),
        .node_t(node_t),
        .tok_t(tok_t),
        .tab_t(tab_t),
        .slot_t(slot_t),
        .kids_t(kids_t),
        .ann_t(ann_t)
    ) u_expand (
        .clk(clk),
        .rst_n(rst_n),
        .node_i(parent),
        .tok_i(parent_tok),
        .ann_i(level_ann[level-1]),
        .tab_i(row_tab),
        .slot_i(slot_i),
        .kids_o(kids),
        .tok_o(kids_tok)
    );

    // the root bank retires on the babai token, which comes after the root
    if (level == 1) begin : g_root_tok
      assign merge_tok_in = babai_tok_i;
    end else begin : g_kids_tok
      assign merge_tok_in = kids_tok;
    end

    nks_merge #(
        .CFG(CFG),
        .ROW(ROW),
        .FILL(level == 1 ? 1 : K_MAX),
        .kids_t(kids_t),
        .node_t(node_t),
        .tok_t(tok_t),
        .ann_t(ann_t)
    ) u_merge (
        .clk(clk),
        .rst_n(rst_n),
        .kids_i(kids),
        .tok_i(merge_tok_in),
        .node_o(survivor),
        .sym_hot_o(survivor_hot),
        .tok_o(survivor_tok),
        .ann_o(survivor_ann)
    );

    if (level < LEVELS) begin : g_cancel
      localparam nks_pkg::nks_terms_t TERMS = nks_pkg::cancel_terms(CFG.levels, ROW);

      nks_pkg::rval_t [nks_pkg::CANCEL_TERMS-1:0] entry[nks_pkg::SLOTS];

      // R entries of the scheduled terms, zero where unused
      for (genvar slot = 0; slot < nks_pkg::SLOTS; slot++) begin : g_slot
        for (genvar t = 0; t < nks_pkg::CANCEL_TERMS; t++) begin : g_term
          if (TERMS[t].used) begin : g_used
            assign entry[slot][t] = tab_i[slot][TERMS[t].source].col[TERMS[t].target];
          end else begin : g_unused
            assign entry[slot][t] = '0;
          end
        end
      end

      nks_cancel #(
          .CFG(CFG),
          .ROW(ROW),
          .node_t(node_t),
          .tok_t(tok_t),
          .tab_t(tab_t),
          .ann_t(ann_t)
      ) u_cancel (
          .clk(clk),
          .rst_n(rst_n),
          .node_i(survivor),
          .sym_hot_i(survivor_hot),
          .tok_i(survivor_tok),
          .ann_i(survivor_ann),
          .tab_i(row_tab),
          .entry_i(entry),
          .node_o(level_node[level]),
          .tok_o(level_tok[level]),
          .ann_o(level_ann[level])
      );
    end else begin : g_last
      logic unused;

      assign node_o = survivor;
      assign tok_o  = survivor_tok;
      assign ann_o  = survivor_ann;
      assign unused = ^survivor_hot;
    end

`ifndef SYNTHESIS
    tok_t parent_tok_held;

    always_ff @(posedge clk) begin
      if (parent_tok.valid) parent_tok_held <= parent_tok;
    end

    // the row of this level is fully cancelled on entry
    if (level > 1) begin : g_exact
      logic [nks_pkg::VID_W-1:0] vid;
      logic [nks_pkg::SLOT_W-1:0] slot;
      longint expected;

      assign vid  = parent_tok.valid ? parent_tok.vid : parent_tok_held.vid;
      assign slot = parent_tok.valid ? parent_tok.slot : parent_tok_held.slot;

      always_comb begin
        expected = longint'(root_value[vid][ROW]);
        for (int k = ROW + 1; k < LEVELS; k++) begin
          expected -= longint'(tab_i[slot][k].col[ROW]) * longint'(parent.sym[k]);
        end
      end

      parent_row_exact :
      assert property (@(posedge clk) disable iff (!rst_n || !nks_lane.checks_on_q)
        parent.valid && parent.live |-> longint'(parent.s[ROW]) == expected);
    end

    // tokens travel with slot 0
    expand_keeps_token :
    assert property (@(posedge clk) disable iff (!rst_n || !nks_lane.checks_on_q)
      kids_tok.valid |-> kids_tok == parent_tok_held);

    expand_token_with_first :
    assert property (@(posedge clk) disable iff (!rst_n || !nks_lane.checks_on_q)
      kids_tok.valid == (kids.node.valid && kids.node.first));

    merge_token_with_first :
    assert property (@(posedge clk) disable iff (!rst_n || !nks_lane.checks_on_q)
      survivor_tok.valid == (survivor.valid && survivor.first));
`endif

  end

`ifndef SYNTHESIS

  // every term once, after its symbol is decided and before its row is formed
  function automatic bit schedule_valid();
    nks_pkg::nks_terms_t terms;
    logic [nks_pkg::MAX_LEVELS*nks_pkg::MAX_LEVELS-1:0] seen;
    logic [2*nks_pkg::SCHED_ROW_W-1:0] pair;
    seen = '0;
    for (int row = 0; row < nks_pkg::MAX_LEVELS; row++) begin
      terms = nks_pkg::cancel_terms(CFG.levels, row);
      for (int t = 0; t < nks_pkg::CANCEL_TERMS; t++) begin
        if (terms[t].used) begin
          pair = {terms[t].target, terms[t].source};
          if (row < int'(terms[t].target) + 2 || row > int'(terms[t].source)) return 1'b0;
          if (int'(terms[t].source) >= LEVELS || seen[pair]) return 1'b0;
          seen[pair] = 1'b1;
        end
      end
    end
    for (int target = 0; target < LEVELS; target++) begin
      for (int source = target + 2; source < LEVELS; source++) begin
        if (!seen[target*nks_pkg::MAX_LEVELS+source]) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  if (!schedule_valid()) begin : g_schedule_check
    $error("nks_lane: cancellation schedule misses, repeats or misplaces a term");
  end

  localparam logic [nks_pkg::VID_W-1:0] VID_STEP = nks_pkg::VID_W'(CFG.engines);

  // checks start at the first edge after reset, since the clock may stand still through it
  logic checks_on_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) checks_on_q <= 1'b0;
    else checks_on_q <= 1'b1;
  end

  // token order on the lane
  logic in_seen;
  logic out_seen;
  logic [nks_pkg::VID_W-1:0] in_vid;
  logic [nks_pkg::VID_W-1:0] out_vid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_seen  <= 1'b0;
      out_seen <= 1'b0;
      in_vid   <= '0;
      out_vid  <= '0;
    end else begin
      if (root_tok_i.valid) begin
        in_seen <= 1'b1;
        in_vid  <= root_tok_i.vid;
      end
      if (tok_o.valid) begin
        out_seen <= 1'b1;
        out_vid  <= tok_o.vid;
      end
    end
  end

  root_token_with_first :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    root_tok_i.valid == (root_i.valid && root_i.first));

  root_vid_steps_by_engines :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    root_tok_i.valid && in_seen |-> root_tok_i.vid == in_vid + VID_STEP);

  output_vid_steps_by_engines :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    tok_o.valid && out_seen |-> tok_o.vid == out_vid + VID_STEP);

`endif

endmodule
