module nks_llr_capture
  import nks_pkg::*;
#(
    parameter nks_cfg_t CFG = NKS_CFG,
    parameter type node_t = nks_node_t,
    parameter type tok_t = nks_tok_t,
    parameter type slot_t = nks_slot_t,
    parameter type ann_t = nks_ann_t
) (
    input logic clk,
    input logic rst_n,

    input node_t node_i,
    input tok_t  tok_i,
    input ann_t  ann_i,
    input slot_t slot_i[SLOTS],

    output logic done_o,
    output tok_t tok_o,
    output logic list_live_o,
    output metric_t hard_metric_o,
    output logic [LLR_COUNT-1:0] hard_o,
    output logic [LLR_COUNT-1:0] used_o,
    output logic [LLR_COUNT-1:0] found_o,
    output logic [LLR_COUNT-1:0] babai_other_o,
    output metric_t [LLR_COUNT-1:0] found_metric_o,
    output logic [NVR_W-1:0] nvr_o,
    output logic [CLIP_W-1:0] clip_o,
    output logic [SHIFT_W-1:0] shift_o
);

  localparam int LAYERS = int'(CFG.layers);
  localparam int K_MAX = int'(CFG.k_max);
  localparam int LABEL_W = BITS_PER_LAYER / 2;
  localparam logic [RANK_W-1:0] LAST_RANK = RANK_W'(K_MAX - 1);

  typedef logic [MAX_LAYERS-1:0][MOD_W-1:0] mods_t;
  typedef logic [LLR_COUNT-1:0] bits_t;

  // nr label of one real dimension, bit u of the row at index u
  function automatic logic [LABEL_W-1:0] row_label(sym_t sym, logic [MOD_W-1:0] mod);
    logic [LABEL_W-1:0] half;
    logic [LABEL_W-1:0] index;
    logic [LABEL_W-1:0] gray;
    half = LABEL_W'(sym >>> 1);
    unique case (mod)
      3'd1: index = {3'b000, ~half[0]};
      3'd2: index = {2'b00, ~half[1], half[0]};
      3'd3: index = {1'b0, ~half[2], half[1:0]};
      3'd4: index = {~half[3], half[2:0]};
      default: index = '0;
    endcase
    gray = ~(index ^ (index >> 1));
    unique case (mod)
      3'd1: row_label = {3'b000, gray[0]};
      3'd2: row_label = {2'b00, gray[0], gray[1]};
      3'd3: row_label = {1'b0, gray[0], gray[1], gray[2]};
      3'd4: row_label = {gray[0], gray[1], gray[2], gray[3]};
      default: row_label = '0;
    endcase
  endfunction

  // labels of a whole path, byte 8l + t for bit t of layer l
  function automatic bits_t path_bits(sym_t [MAX_LEVELS-1:0] sym, mods_t mods);
    logic [LABEL_W-1:0] real_label;
    logic [LABEL_W-1:0] imag_label;
    path_bits = '0;
    for (int layer = 0; layer < LAYERS; layer++) begin
      real_label = row_label(sym[2*layer], mods[layer]);
      imag_label = row_label(sym[2*layer+1], mods[layer]);
      for (int u = 0; u < LABEL_W; u++) begin
        path_bits[BITS_PER_LAYER*layer+2*u]   = real_label[u];
        path_bits[BITS_PER_LAYER*layer+2*u+1] = imag_label[u];
      end
    end
  endfunction

  function automatic bits_t used_bits(logic [LAYERS_W-1:0] layers, mods_t mods);
    used_bits = '0;
    for (int layer = 0; layer < LAYERS; layer++) begin
      for (int t = 0; t < BITS_PER_LAYER; t++) begin
        used_bits[BITS_PER_LAYER*layer+t] = LAYERS_W'(layer) < layers
            && 4'(t) < {mods[layer], 1'b0};
      end
    end
  endfunction

  slot_t slot_q;
  logic  start;
  logic  later;
  logic  last;
  mods_t mods;
  bits_t node_bits;
  bits_t babai_bits;
  bits_t start_hard;
  bits_t first_seen;
  logic  babai_wins;

  // context fields of the burst, latched from the announcement
  always_ff @(posedge clk) begin
    if (ann_i.valid) slot_q <= slot_i[ann_i.slot];
  end

  assign start = node_i.valid && node_i.first;
  assign later = node_i.valid && !node_i.first && node_i.live;
  assign last = node_i.valid && node_i.rank == LAST_RANK;
  assign mods = slot_q.mods;
  assign node_bits = path_bits(node_i.sym, mods);
  assign babai_bits = path_bits(tok_i.babai, mods);

  // The hard decision is known at slot 0, because C arrives with the list head. Per bit only the
  // first metric whose bit differs from it is kept, which is the list's counter-hypothesis.
  assign babai_wins = !node_i.live || tok_i.c < node_i.metric;
  assign start_hard = babai_wins ? babai_bits : node_bits;
  assign first_seen = ~found_o & (node_bits ^ hard_o);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_o  <= 1'b0;
      found_o <= '0;
    end else begin
      done_o <= last;
      if (start) begin
        found_o <= node_i.live ? node_bits ^ start_hard : '0;
      end else if (later) begin
        found_o <= found_o | first_seen;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      tok_o <= tok_i;
      list_live_o <= node_i.live;
      hard_metric_o <= babai_wins ? tok_i.c : node_i.metric;
      hard_o <= start_hard;
      used_o <= used_bits(slot_q.layers, slot_q.mods);
      babai_other_o <= babai_wins ? '0 : babai_bits ^ node_bits;
      nvr_o <= slot_q.nvr;
      clip_o <= slot_q.clip;
      shift_o <= slot_q.llr_shift;
    end

    for (int p = 0; p < LLR_COUNT; p++) begin
      if (start || (later && first_seen[p])) begin
        found_metric_o[p] <= node_i.metric;
      end
    end
  end

  // fields not needed here, tied off for lint
  logic unused_fields;
  assign unused_fields = ^{node_i.s, slot_q.poisoned, slot_q.tag, slot_q.k, slot_q.prune};

`ifndef SYNTHESIS

  // checks start at the first edge after reset, since the clock may stand still through it
  // look-back properties sample the flag in the body too, as disable iff sees it set at that edge
  logic checks_on_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) checks_on_q <= 1'b0;
    else checks_on_q <= 1'b1;
  end

  logic [RANK_W-1:0] next_rank;
  logic in_burst;
  metric_t last_metric;
  logic last_live;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_burst <= 1'b0;
      next_rank <= '0;
      last_metric <= '0;
      last_live <= 1'b0;
    end else if (node_i.valid) begin
      in_burst <= !last;
      next_rank <= node_i.rank + 1'b1;
      last_metric <= node_i.metric;
      last_live <= node_i.live;
    end
  end

  // announcement a cycle ahead of slot 0
  announcement_ahead :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) ann_i.valid |=> tok_i.valid);

  ann_t ann_last;

  always_ff @(posedge clk) ann_last <= ann_i;

  announcement_behind :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    checks_on_q && tok_i.valid |-> ann_last.valid && tok_i.vid == ann_last.vid
        && tok_i.slot == ann_last.slot);

  // latched fields held over the burst and equal to the slot's own
  slot_fields_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    checks_on_q && in_burst |-> $stable(slot_q));

  slot_fields_match :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    start && !tok_i.err |-> slot_q == slot_i[tok_i.slot]);

  slot_fields_match_in_burst :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    in_burst && !tok_o.err |-> slot_q == slot_i[tok_o.slot]);

  token_with_first_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    tok_i.valid == (node_i.valid && node_i.first));

  first_slot_rank_zero :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    start |-> node_i.rank == '0 && !in_burst);

  burst_back_to_back :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    in_burst |-> node_i.valid && !node_i.first && node_i.rank == next_rank);

  survivors_form_prefix :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    in_burst && node_i.live |-> last_live);

  survivors_sorted :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    in_burst && node_i.live |-> node_i.metric >= last_metric);

  error_vector_empty :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    start && tok_i.err |-> !node_i.live);

`endif

endmodule
