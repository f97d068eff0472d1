module nks_llr_final
  import nks_pkg::*;
#(
    parameter nks_cfg_t CFG = NKS_CFG,
    parameter type tok_t = nks_tok_t,
    parameter type beat_t = nks_beat_t
) (
    input logic clk,
    input logic rst_n,

    input logic valid_i,
    input tok_t tok_i,
    input logic list_live_i,
    input metric_t hard_metric_i,
    input logic [LLR_COUNT-1:0] hard_i,
    input logic [LLR_COUNT-1:0] used_i,
    input logic [LLR_COUNT-1:0] found_i,
    input logic [LLR_COUNT-1:0] babai_other_i,
    input metric_t [LLR_COUNT-1:0] found_metric_i,
    input logic [NVR_W-1:0] nvr_i,
    input logic [CLIP_W-1:0] clip_i,
    input logic [SHIFT_W-1:0] shift_i,

    output beat_t beat_o
);

  localparam int LAYERS = int'(CFG.layers);
  localparam int MULTS = BITS_PER_LAYER;
  localparam int GROUPS = LLR_COUNT / MULTS;
  localparam int GROUP_W = $clog2(GROUPS);
  localparam int PARTS = 3;
  localparam int PIECE_W = METRIC_W / PARTS;
  localparam int PART_W = PIECE_W + NVR_W;
  localparam int PRODUCT_W = METRIC_W + NVR_W;
  localparam int SCALED_W = PRODUCT_W + 1;
  localparam int QUOTIENT_W = LLR_W + 1;
  localparam logic [GROUP_W-1:0] LAST_GROUP = GROUP_W'(GROUPS - 1);
  localparam logic [LLR_COUNT-1:0] BUILD_BITS = LLR_COUNT'({(BITS_PER_LAYER * LAYERS) {1'b1}});

  typedef logic [MULTS-1:0] group_bits_t;
  typedef logic [MULTS-1:0][LLR_W-1:0] group_bytes_t;

  typedef struct packed {
    logic err;
    logic [VID_W-1:0] vid;
    logic bound;
    logic [SLOT_W-1:0] slot;
    logic [TAG_W-1:0] tag;
    logic last;
    logic fallback;
    logic hard_sat;
    logic [LLR_COUNT-1:0] hard;
  } meta_t;

  typedef struct packed {
    logic [GROUP_W-1:0] group;
    group_bits_t exists;
    group_bits_t hard;
    group_bits_t used;
    logic sat;
    logic [NVR_W-1:0] nvr;
    logic [SHIFT_W-1:0] shift;
    logic [CLIP_W-1:0] clip;
    meta_t meta;
  } ctl_t;

  // vector registers, held for the four group cycles
  // The per-bit fields move down one group a cycle, so the select reads fixed positions
  // and the group counter drives no wide mux.
  meta_t meta_q;
  metric_t babai_metric_q;
  metric_t babai_diff_q;
  metric_t hard_metric_q;
  logic [LLR_COUNT-1:0] hard_q;
  logic [LLR_COUNT-1:0] used_q;
  logic [LLR_COUNT-1:0] found_q;
  logic [LLR_COUNT-1:0] other_q;
  metric_t [LLR_COUNT-1:0] found_metric_q;
  logic [NVR_W-1:0] nvr_q;
  logic [CLIP_W-1:0] clip_q;
  logic [SHIFT_W-1:0] shift_q;
  logic run_q;
  logic unused_tok;

  assign unused_tok = ^{tok_i.valid, tok_i.k, tok_i.thr, tok_i.babai};
  logic [GROUP_W-1:0] group_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q   <= 1'b0;
      group_q <= '0;
    end else if (valid_i) begin
      run_q   <= 1'b1;
      group_q <= '0;
    end else if (run_q) begin
      run_q   <= group_q != LAST_GROUP;
      group_q <= group_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_i) begin
      meta_q.err <= tok_i.err;
      meta_q.vid <= tok_i.vid;
      meta_q.bound <= tok_i.bound;
      meta_q.slot <= tok_i.slot;
      meta_q.tag <= tok_i.tag;
      meta_q.last <= tok_i.last;
      meta_q.fallback <= !list_live_i;
      meta_q.hard_sat <= hard_metric_i == METRIC_MAX;
      meta_q.hard <= hard_i & used_i;
      babai_metric_q <= tok_i.c;
      babai_diff_q <= tok_i.c - hard_metric_i;
      hard_metric_q <= hard_metric_i;
      hard_q <= hard_i;
      used_q <= used_i;
      found_q <= found_i;
      other_q <= babai_other_i;
      found_metric_q <= found_metric_i;
      nvr_q <= nvr_i;
      clip_q <= clip_i;
      shift_q <= shift_i;
    end else if (run_q) begin
      for (int p = 0; p < LLR_COUNT - MULTS; p++) begin
        hard_q[p] <= hard_q[p+MULTS];
        used_q[p] <= used_q[p+MULTS];
        found_q[p] <= found_q[p+MULTS];
        other_q[p] <= other_q[p+MULTS];
        found_metric_q[p] <= found_metric_q[p+MULTS];
      end
    end
  end

  // counter-hypothesis and metric difference
  ctl_t select_ctl;
  metric_t [MULTS-1:0] select_diff;

  always_comb begin
    logic babai_counter;
    logic counter_sat;
    select_ctl = '{
        group: group_q,
        exists: '0,
        hard: '0,
        used: '0,
        sat: 1'b0,
        nvr: nvr_q,
        shift: shift_q,
        clip: clip_q,
        meta: meta_q
    };
    for (int i = 0; i < MULTS; i++) begin
      babai_counter = other_q[i] && (!found_q[i] || babai_metric_q < found_metric_q[i]);
      select_diff[i] = babai_counter ? babai_diff_q : found_metric_q[i] - hard_metric_q;
      counter_sat = babai_counter ? babai_metric_q == METRIC_MAX : found_metric_q[i] == METRIC_MAX;
      select_ctl.exists[i] = found_q[i] || other_q[i];
      select_ctl.hard[i] = hard_q[i];
      select_ctl.used[i] = used_q[i];
      if (used_q[i] && select_ctl.exists[i] && counter_sat) select_ctl.sat = 1'b1;
    end
  end

  // group pipeline
  logic diff_valid_q;
  logic part_valid_q;
  logic product_valid_q;
  logic quotient_valid_q;
  ctl_t diff_ctl;
  ctl_t part_ctl;
  ctl_t product_ctl;
  ctl_t quotient_ctl;
  metric_t [MULTS-1:0] diff_q;
  logic [MULTS-1:0][PARTS-1:0][PART_W-1:0] part_q;
  logic [MULTS-1:0][PRODUCT_W-1:0] product_q;
  logic [MULTS-1:0][QUOTIENT_W-1:0] quotient_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      diff_valid_q <= 1'b0;
      part_valid_q <= 1'b0;
      product_valid_q <= 1'b0;
      quotient_valid_q <= 1'b0;
    end else begin
      diff_valid_q <= run_q;
      part_valid_q <= diff_valid_q;
      product_valid_q <= part_valid_q;
      quotient_valid_q <= product_valid_q;
    end
  end

  // the 24 x 16 products are split in three 8 x 16 parts and summed a cycle later to meet the clock
  always_ff @(posedge clk) begin
    diff_ctl <= select_ctl;
    diff_q   <= select_diff;

    part_ctl <= diff_ctl;
    for (int i = 0; i < MULTS; i++) begin
      for (int k = 0; k < PARTS; k++) begin
        part_q[i][k] <= diff_q[i][PIECE_W*k+:PIECE_W] * diff_ctl.nvr;
      end
    end

    product_ctl <= part_ctl;
    for (int i = 0; i < MULTS; i++) begin
      product_q[i] <= PRODUCT_W'(part_q[i][0]) + (PRODUCT_W'(part_q[i][1]) << PIECE_W)
          + (PRODUCT_W'(part_q[i][2]) << (2 * PIECE_W));
    end

    quotient_ctl <= product_ctl;
    for (int i = 0; i < MULTS; i++) begin
      quotient_q[i] <= rounding_quotient(product_q[i], product_ctl.shift);
    end
  end

  // product shifted one bit less than asked, clamped, so that the rounding is a single increment
  function automatic logic [QUOTIENT_W-1:0] rounding_quotient(logic [PRODUCT_W-1:0] product,
                                                              logic [SHIFT_W-1:0] shift);
    logic [SCALED_W-1:0] scaled;
    scaled = {product, 1'b0} >> shift;
    return (|scaled[SCALED_W-1:QUOTIENT_W]) ? '1 : scaled[QUOTIENT_W-1:0];
  endfunction

  // magnitude, clip and sign
  group_bytes_t llr_bytes;

  always_comb begin
    logic [QUOTIENT_W-1:0] rounded;
    logic [LLR_W-1:0] magnitude;
    for (int i = 0; i < MULTS; i++) begin
      rounded = QUOTIENT_W'(({1'b0, quotient_q[i]} + 1'b1) >> 1);
      if (!quotient_ctl.exists[i] || rounded > QUOTIENT_W'(quotient_ctl.clip)) begin
        magnitude = quotient_ctl.clip;
      end else if (rounded == '0) begin
        magnitude = LLR_W'(1);
      end else begin
        magnitude = rounded[LLR_W-1:0];
      end
      if (!quotient_ctl.used[i] || quotient_ctl.meta.err) begin
        llr_bytes[i] = '0;
      end else begin
        llr_bytes[i] = quotient_ctl.hard[i] ? -magnitude : magnitude;
      end
    end
  end

  // beat assembly
  logic beat_valid_q;
  logic sat_q;
  logic vector_sat;
  logic [LLR_DATA_W-1:0] data_q;
  logic [LLR_USER_W-1:0] user_q;
  logic [VID_W-1:0] vid_q;
  logic bound_q;
  logic [SLOT_W-1:0] slot_q;
  logic last_q;
  logic unused_ctl;

  assign unused_ctl = ^{quotient_ctl.nvr, quotient_ctl.shift};

  assign vector_sat = sat_q || quotient_ctl.sat || quotient_ctl.meta.hard_sat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= quotient_valid_q && quotient_ctl.group == LAST_GROUP;
    end
  end

  always_ff @(posedge clk) begin
    if (quotient_valid_q) begin
      data_q[LLR_W*MULTS*quotient_ctl.group+:LLR_W*MULTS] <= llr_bytes;
      sat_q <= (quotient_ctl.group != '0 && sat_q) || quotient_ctl.sat;
      if (quotient_ctl.group == LAST_GROUP) begin
        vid_q <= quotient_ctl.meta.vid;
        bound_q <= quotient_ctl.meta.bound;
        slot_q <= quotient_ctl.meta.slot;
        last_q <= quotient_ctl.meta.last;
        user_q <= '0;
        user_q[USER_TAG_LSB+:TAG_W] <= quotient_ctl.meta.tag;
        user_q[USER_ERR_BIT] <= quotient_ctl.meta.err;
        if (!quotient_ctl.meta.err) begin
          user_q[USER_HARD_LSB+:LLR_COUNT] <= quotient_ctl.meta.hard;
          user_q[USER_FALLBACK_BIT] <= quotient_ctl.meta.fallback;
          user_q[USER_SAT_BIT] <= vector_sat;
        end
      end
    end
  end

  always_comb begin
    beat_o = '0;
    beat_o.valid = beat_valid_q;
    beat_o.vid = vid_q;
    beat_o.bound = bound_q;
    beat_o.slot = slot_q;
    beat_o.data = data_q;
    beat_o.user = user_q;
    beat_o.last = last_q;
  end

`ifndef SYNTHESIS

  // checks start at the first edge after reset, since the clock may stand still through it
  logic checks_on_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) checks_on_q <= 1'b0;
    else checks_on_q <= 1'b1;
  end

  vectors_four_cycles_apart :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    valid_i |=> !valid_i [* PERIOD - 1]);

  inactive_layers_unused :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    valid_i |-> (used_i & ~BUILD_BITS) == '0);

  hard_metric_smallest :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    valid_i && list_live_i && !tok_i.err |-> hard_metric_i <= tok_i.c);

  if (GROUPS > PERIOD) begin : g_groups_check
    $error("the finalizer needs one group per cycle of the vector period");
  end

  if (METRIC_W % PARTS != 0) begin : g_parts_check
    $error("the metric does not split into %0d equal parts", PARTS);
  end

`endif

endmodule
