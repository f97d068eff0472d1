module nks_llr
  import nks_pkg::*;
#(
    parameter nks_cfg_t CFG = NKS_CFG,
    parameter type node_t = nks_node_t,
    parameter type tok_t = nks_tok_t,
    parameter type slot_t = nks_slot_t,
    parameter type beat_t = nks_beat_t,
    parameter type ann_t = nks_ann_t
) (
    input logic clk,
    input logic rst_n,

    input node_t node_i[CFG.engines],
    input tok_t tok_i[CFG.engines],
    input ann_t ann_i[CFG.engines],
    input slot_t slot_i[SLOTS],

    output beat_t beat_o
);

  localparam int ENGINES = int'(CFG.engines);

  logic [ENGINES-1:0] lane_done;
  tok_t lane_tok[ENGINES];
  logic [ENGINES-1:0] lane_live;
  metric_t lane_hard_metric[ENGINES];
  logic [LLR_COUNT-1:0] lane_hard[ENGINES];
  logic [LLR_COUNT-1:0] lane_used[ENGINES];
  logic [LLR_COUNT-1:0] lane_found[ENGINES];
  logic [LLR_COUNT-1:0] lane_other[ENGINES];
  metric_t [LLR_COUNT-1:0] lane_found_metric[ENGINES];
  logic [NVR_W-1:0] lane_nvr[ENGINES];
  logic [CLIP_W-1:0] lane_clip[ENGINES];
  logic [SHIFT_W-1:0] lane_shift[ENGINES];

  // first-seen capture per lane
  for (genvar lane = 0; lane < ENGINES; lane++) begin : g_lane
    nks_llr_capture #(
        .CFG(CFG),
        .node_t(node_t),
        .tok_t(tok_t),
        .slot_t(slot_t),
        .ann_t(ann_t)
    ) u_capture (
        .clk(clk),
        .rst_n(rst_n),
        .node_i(node_i[lane]),
        .tok_i(tok_i[lane]),
        .ann_i(ann_i[lane]),
        .slot_i(slot_i),
        .done_o(lane_done[lane]),
        .tok_o(lane_tok[lane]),
        .list_live_o(lane_live[lane]),
        .hard_metric_o(lane_hard_metric[lane]),
        .hard_o(lane_hard[lane]),
        .used_o(lane_used[lane]),
        .found_o(lane_found[lane]),
        .babai_other_o(lane_other[lane]),
        .found_metric_o(lane_found_metric[lane]),
        .nvr_o(lane_nvr[lane]),
        .clip_o(lane_clip[lane]),
        .shift_o(lane_shift[lane])
    );
  end

  // finished lane, at most one per cycle
  logic final_valid;
  tok_t final_tok;
  logic final_live;
  metric_t final_hard_metric;
  logic [LLR_COUNT-1:0] final_hard;
  logic [LLR_COUNT-1:0] final_used;
  logic [LLR_COUNT-1:0] final_found;
  logic [LLR_COUNT-1:0] final_other;
  metric_t [LLR_COUNT-1:0] final_found_metric;
  logic [NVR_W-1:0] final_nvr;
  logic [CLIP_W-1:0] final_clip;
  logic [SHIFT_W-1:0] final_shift;

  assign final_valid = |lane_done;

  always_comb begin
    final_tok = lane_tok[0];
    final_live = lane_live[0];
    final_hard_metric = lane_hard_metric[0];
    final_hard = lane_hard[0];
    final_used = lane_used[0];
    final_found = lane_found[0];
    final_other = lane_other[0];
    final_found_metric = lane_found_metric[0];
    final_nvr = lane_nvr[0];
    final_clip = lane_clip[0];
    final_shift = lane_shift[0];
    for (int lane = 1; lane < ENGINES; lane++) begin
      if (lane_done[lane]) begin
        final_tok = lane_tok[lane];
        final_live = lane_live[lane];
        final_hard_metric = lane_hard_metric[lane];
        final_hard = lane_hard[lane];
        final_used = lane_used[lane];
        final_found = lane_found[lane];
        final_other = lane_other[lane];
        final_found_metric = lane_found_metric[lane];
        final_nvr = lane_nvr[lane];
        final_clip = lane_clip[lane];
        final_shift = lane_shift[lane];
      end
    end
  end

  // shared finalizer
  nks_llr_final #(
      .CFG(CFG),
      .tok_t(tok_t),
      .beat_t(beat_t)
  ) u_final (
      .clk(clk),
      .rst_n(rst_n),
      .valid_i(final_valid),
      .tok_i(final_tok),
      .list_live_i(final_live),
      .hard_metric_i(final_hard_metric),
      .hard_i(final_hard),
      .used_i(final_used),
      .found_i(final_found),
      .babai_other_i(final_other),
      .found_metric_i(final_found_metric),
      .nvr_i(final_nvr),
      .clip_i(final_clip),
      .shift_i(final_shift),
      .beat_o(beat_o)
  );

`ifndef SYNTHESIS

  // checks start at the first edge after reset, since the clock may stand still through it
  logic checks_on_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) checks_on_q <= 1'b0;
    else checks_on_q <= 1'b1;
  end

  logic [VID_W-1:0] next_vid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_vid <= '0;
    end else if (final_valid) begin
      next_vid <= final_tok.vid + 1'b1;
    end
  end

  one_lane_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) $onehot0(lane_done));

  lanes_four_cycles_apart :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    final_valid |=> !final_valid [* PERIOD - 1]);

  lanes_in_admission_order :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    final_valid |-> final_tok.vid == next_vid);

  vector_on_its_lane :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    final_valid |-> lane_done == ENGINES'(1) << (final_tok.vid % VID_W'(ENGINES)));

`endif

endmodule
