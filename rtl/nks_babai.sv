module nks_babai
  import nks_pkg::*;
#(
    parameter nks_cfg_t CFG = NKS_CFG,
    parameter type adm_t = nks_adm_t,
    parameter type slot_t = nks_slot_t,
    parameter type tab_t = nks_row_tab_t,
    parameter type node_t = nks_node_t,
    parameter type tok_t = nks_tok_t,
    parameter type ann_t = nks_ann_t
) (
    input  logic  clk,
    input  logic  rst_n,
    input  adm_t  adm_i,
    input  slot_t slot_i    [SLOTS],
    input  tab_t  tab_i     [SLOTS][MAX_LEVELS],
    output node_t root_o,
    output tok_t  root_tok_o,
    output ann_t  root_ann_o,
    output tok_t  tok_o
);

  localparam int LEVELS = CFG.levels;
  localparam int PAD = LAT_BABAI - LEVELS - 4;
  localparam int LAST = LEVELS + 2;
  localparam int POINTS = 2 * NUM_ODD;
  localparam int MIDS = POINTS - 1;
  localparam int CENTRE = NUM_ODD - 1;
  localparam int SQUARE_IN = DIAG_W + 1;
  localparam int TOTAL_W = METRIC_W + 2;
  localparam int PRODUCT_W = TOTAL_W + COEF_W;
  localparam int CSA_W = PRODUCT_W + 2;
  localparam int PARTS = 2 * COEF_W;

  typedef logic signed [E_W-1:0] err_t;
  typedef logic [CSA_W-1:0] csa_t;
  typedef logic [PRODUCT_W-1:0] product_t;

  typedef struct packed {
    logic err;
    logic bound;
    logic [VID_W-1:0] vid;
    logic [SLOT_W-1:0] slot;
    logic [TAG_W-1:0] tag;
    logic last;
  } meta_t;

  // Rows that still take terms are kept as a sum and a carry, so that no carry chain
  // follows the one-hot select of a term. The candidate adders of the row above resolve them.
  typedef struct packed {
    meta_t meta;
    sval_t [LEVELS-1:0] cancelled;
    sval_t [LEVELS-1:0] carry;
    sym_t [LEVELS-1:0] sym;
    logic [POINTS-1:0] hot;
    sval_t skip;
    logic skip_fix;
    metric_t [LEVELS-1:0] distance;
    err_t e;
    err_t e_last;
    metric_t inc;
    metric_t inc_last;
  } stage_t;

  typedef struct packed {
    sval_t sum;
    sval_t carry;
  } partial_t;

  function automatic logic [1:0][CSA_W-1:0] csa(csa_t a, csa_t b, csa_t c, logic fix);
    logic [CSA_W-2:0] majority;
    majority = (CSA_W - 1)'((a & b) | (a & c) | (b & c));
    return {majority, fix, a ^ b ^ c};
  endfunction

  function automatic partial_t csa_value(sval_t a, sval_t b, sval_t c, logic fix);
    partial_t result;
    result.sum   = a ^ b ^ c;
    result.carry = {(S_W - 1)'((a & b) | (a & c) | (b & c)), fix};
    return result;
  endfunction

  // shifted copies of r that make -r * (2p - 15), each negated copy marked
  function automatic logic [3:0][S_W-1:0] point_terms(sval_t base, int p);
    logic [2:0][S_W-1:0] term;
    logic [2:0] minus;
    int mag;
    term  = '0;
    minus = '0;
    mag   = p > CENTRE ? 2 * p - MIDS : MIDS - 2 * p;
    case (mag)
      1:  term[0] = base;
      3:  term = {sval_t'(0), base, base <<< 1};
      5:  term = {sval_t'(0), base, base <<< 2};
      7: begin
        term  = {sval_t'(0), base, base <<< 3};
        minus = 3'b010;
      end
      9:  term = {sval_t'(0), base, base <<< 3};
      11: term = {base, base <<< 1, base <<< 3};
      13: term = {base, base <<< 2, base <<< 3};
      default: begin
        term  = {sval_t'(0), base, base <<< 4};
        minus = 3'b010;
      end
    endcase
    if (p > CENTRE)
      minus = ~minus & (mag == 1 ? 3'b001 : (mag == 11 || mag == 13) ? 3'b111 : 3'b011);
    for (int t = 0; t < 3; t++) begin
      if (minus[t]) term[t] = ~term[t];
    end
    return {sval_t'(minus), term};
  endfunction

  // value - r * s for the one-hot symbol s, with value and result as carry-save pairs
  function automatic partial_t subtract_product(partial_t value, rval_t r, logic [POINTS-1:0] hot);
    sval_t base;
    logic [2:0][S_W-1:0] term;
    logic [2:0] negate;
    partial_t first;
    partial_t second;

    base   = sval_t'(r);
    term   = '0;
    negate = '0;
    for (int p = 0; p < POINTS; p++) begin
      logic [3:0][S_W-1:0] option;
      option = point_terms(base, p);
      if (hot[p]) begin
        term |= option[2:0];
        negate |= option[3][2:0];
      end
    end

    // a negated term is its complement plus one, and each one rides in a free carry bit
    first  = csa_value(value.sum, value.carry, term[0], negate[0]);
    second = csa_value(first.sum, first.carry, term[1], negate[1]);
    return csa_value(second.sum, second.carry, term[2], negate[2]);
  endfunction

  // floor(e^2 / 64), where any |e| of 2^15 or more saturates
  function automatic metric_t increment(err_t e);
    logic signed [SQUARE_IN-1:0] narrow;
    logic [2*DIAG_W-1:0] square;
    logic fits;
    narrow = e[SQUARE_IN-1:0];
    fits   = e[E_W-1:SQUARE_IN-1] == '0 || (e[E_W-1:SQUARE_IN-1] == '1 && e[SQUARE_IN-2:0] != '0);
    square = (2 * DIAG_W)'(narrow * narrow);
    return fits ? METRIC_W'(square >> METRIC_SHIFT) : METRIC_MAX;
  endfunction

  function automatic metric_t metric_sum(metric_t a, metric_t b);
    logic [METRIC_W:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return sum[METRIC_W] ? METRIC_MAX : sum[METRIC_W-1:0];
  endfunction

  // coef * (sum + carry) as a carry-save pair, partial products reduced by a 3:2 tree
  function automatic logic [1:0][PRODUCT_W-1:0] scale(
      logic [COEF_W-1:0] coef, logic [TOTAL_W-1:0] sum, logic [TOTAL_W-1:0] carry);
    csa_t part[PARTS];
    int count;
    int groups;
    int rest;
    for (int b = 0; b < COEF_W; b++) begin
      part[2*b]   = coef[b] ? csa_t'(sum) << b : '0;
      part[2*b+1] = coef[b] ? csa_t'(carry) << b : '0;
    end
    count = PARTS;
    for (int level = 0; level < PARTS; level++) begin
      if (count > 2) begin
        groups = count / 3;
        rest   = count % 3;
        for (int g = 0; g < PARTS / 3; g++) begin
          if (g < groups) {part[2*g+1], part[2*g]} = csa(part[3*g], part[3*g+1], part[3*g+2], 1'b0);
        end
        for (int r = 0; r < 2; r++) begin
          if (r < rest) part[2*groups+r] = part[3*groups+r];
        end
        count = 2 * groups + rest;
      end
    end
    return {product_t'(part[1]), product_t'(part[0])};
  endfunction

  // admitted vector
  meta_t adm_meta;
  sval_t [LEVELS-1:0] adm_z;

  always_comb begin
    adm_meta.err   = adm_i.err;
    adm_meta.bound = adm_i.bound;
    adm_meta.vid   = adm_i.vid;
    adm_meta.slot  = adm_i.slot;
    adm_meta.tag   = adm_i.tag;
    adm_meta.last  = adm_i.last;
    // explicit sign extension, because one simulator zero-extends the cast of a packed element
    for (int j = 0; j < LEVELS; j++) adm_z[j] = {{(S_W - Z_W) {adm_i.z[j][Z_W-1]}}, adm_i.z[j]};
  end

  // root, one cycle after admission
  node_t root_d;
  tok_t  root_tok_d;
  logic  root_valid_q;
  node_t root_q;
  tok_t  root_tok_q;

  always_comb begin
    root_d = '0;
    root_d.live = !adm_i.err;
    for (int j = 0; j < LEVELS; j++) root_d.s[j] = adm_z[j];

    root_tok_d = '0;
    root_tok_d.err = adm_i.err;
    root_tok_d.bound = adm_i.bound;
    root_tok_d.vid = adm_i.vid;
    root_tok_d.slot = adm_i.slot;
    root_tok_d.tag = adm_i.tag;
    root_tok_d.last = adm_i.last;
    root_tok_d.k = adm_i.bound ? slot_i[adm_i.slot].k : '0;
    root_tok_d.thr = {MAX_LEVELS{METRIC_MAX}};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) root_valid_q <= 1'b0;
    else root_valid_q <= adm_i.valid;
  end

  always_ff @(posedge clk) begin
    if (adm_i.valid) begin
      root_q <= root_d;
      root_tok_q <= root_tok_d;
    end
  end

  always_comb begin
    root_o = root_q;
    root_o.valid = root_valid_q;
    root_o.live = root_valid_q && root_q.live;
    root_o.first = root_valid_q;
    root_tok_o = root_tok_q;
    root_tok_o.valid = root_valid_q;
  end

  // root announcement, in the admission cycle
  always_comb begin
    root_ann_o = '0;
    root_ann_o.valid = adm_i.valid;
    root_ann_o.vid = adm_i.vid;
    root_ann_o.slot = adm_i.slot;
  end

  // delay that brings a short build to the common latency
  logic in_valid;
  meta_t in_meta;
  sval_t [LEVELS-1:0] in_z;

  if (PAD > 0) begin : g_pad
    logic [PAD-1:0] valid_q;
    meta_t meta_q[PAD];
    sval_t [LEVELS-1:0] z_q[PAD];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) valid_q <= '0;
      else valid_q <= PAD'({valid_q, adm_i.valid});
    end

    always_ff @(posedge clk) begin
      if (adm_i.valid) begin
        meta_q[0] <= adm_meta;
        z_q[0] <= adm_z;
      end
      for (int i = 1; i < PAD; i++) begin
        if (valid_q[i-1]) begin
          meta_q[i] <= meta_q[i-1];
          z_q[i] <= z_q[i-1];
        end
      end
    end

    assign in_valid = valid_q[PAD-1];
    assign in_meta = meta_q[PAD-1];
    assign in_z = z_q[PAD-1];
  end else begin : g_direct
    assign in_valid = adm_i.valid;
    assign in_meta = adm_meta;
    assign in_z = adm_z;
  end

  // stage c holds the vector in its cycle c after the delay
  logic [LAST:0] valid;
  logic [LAST:1] valid_q;
  stage_t stage_q[1:LAST];
  stage_t stage[LAST+1];
  stage_t stage_d[LAST];

  assign valid = {valid_q, in_valid};

  always_comb begin
    stage[0] = '0;
    stage[0].meta = in_meta;
    stage[0].cancelled = in_z;
  end

  for (genvar c = 1; c <= LAST; c++) begin : g_stage
    assign stage[c] = stage_q[c];

    always_ff @(posedge clk) begin
      if (valid[c-1]) stage_q[c] <= stage_d[c-1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_q <= '0;
    else valid_q <= valid[LAST-1:0];
  end

  // one row sliced per cycle, from the last row down
  sym_t row_sym[LEVELS];
  logic [POINTS-1:0] row_hot[LEVELS];
  sval_t row_next[LEVELS];
  sval_t row_skip_term[LEVELS];
  logic row_skip_fix[LEVELS];
  err_t row_e[LEVELS];
  rval_t [MAX_LEVELS-1:0] row_col[LEVELS];

  for (genvar j = 0; j < LEVELS; j++) begin : g_row
    localparam int LOAD = LEVELS - 1 - j;
    localparam int DECIDE = LEVELS - j;
    localparam int LATE = j > 0 ? DECIDE + 1 : DECIDE;
    localparam int NEXT = j > 0 ? j - 1 : 0;

    // The row above was decided last cycle, and its term for the next row was
    // selected then, so the candidates fold it in from a register.
    nks_babai_row #(
        .CFG  (CFG),
        .ROW  (j),
        .tab_t(tab_t)
    ) u_row (
        .clk(clk),
        .rst_n(rst_n),
        .load_i(valid[LOAD]),
        .err_i(stage[LOAD].meta.err),
        .tab_i(tab_i[stage[LOAD].meta.slot][j]),
        .decide_i(valid[DECIDE]),
        .b_i(stage[DECIDE].cancelled[j]),
        .next_sum_i(stage[DECIDE].cancelled[NEXT]),
        .next_carry_i(stage[DECIDE].carry[NEXT]),
        .fold_term_i(stage[DECIDE].skip),
        .fold_fix_i(stage[DECIDE].skip_fix),
        .sym_o(row_sym[j]),
        .hot_o(row_hot[j]),
        .next_o(row_next[j]),
        .skip_term_o(row_skip_term[j]),
        .skip_fix_o(row_skip_fix[j]),
        .late_b_i(stage[LATE].cancelled[j]),
        .late_sym_i(stage[LATE].sym[j]),
        .e_o(row_e[j]),
        .col_o(row_col[j])
    );
  end

  // per cycle: slice, cancel, error, square and distance, each on its own row
  for (genvar c = 0; c < LAST; c++) begin : g_cycle
    localparam int DECIDE = LEVELS - c;
    localparam int PRIOR = LEVELS - c + 1;
    localparam int SQUARE = LEVELS - c + 2;
    localparam int ADD = LEVELS - c + 3;
    localparam bit HAS_DECIDE = DECIDE >= 0 && DECIDE < LEVELS;
    localparam bit HAS_NEXT = DECIDE >= 1 && DECIDE < LEVELS;
    localparam bit HAS_PRIOR = PRIOR >= 1 && PRIOR < LEVELS;
    localparam bit HAS_SQUARE = SQUARE >= 1 && SQUARE < LEVELS;
    localparam bit HAS_ADD = ADD >= 2 && ADD < LEVELS;
    localparam bit HAS_ABOVE = ADD >= 2 && ADD < LEVELS - 1;
    localparam int DECIDE_ROW = HAS_DECIDE ? DECIDE : 0;
    localparam int NEXT_ROW = HAS_NEXT ? DECIDE - 1 : 0;
    localparam int PRIOR_ROW = HAS_PRIOR ? PRIOR : 0;
    localparam int ADD_ROW = HAS_ADD ? ADD : 0;
    localparam int ABOVE_ROW = HAS_ABOVE ? ADD + 1 : 0;

    always_comb begin
      stage_d[c] = stage[c];

      if (HAS_DECIDE) begin
        stage_d[c].sym[DECIDE_ROW] = row_sym[DECIDE_ROW];
        stage_d[c].hot = row_hot[DECIDE_ROW];
        stage_d[c].skip = row_skip_term[DECIDE_ROW];
        stage_d[c].skip_fix = row_skip_fix[DECIDE_ROW];
      end
      if (HAS_NEXT) begin
        stage_d[c].cancelled[NEXT_ROW] = row_next[DECIDE_ROW];
        stage_d[c].carry[NEXT_ROW] = '0;
      end

      if (HAS_PRIOR) begin
        for (int i = 0; i < PRIOR_ROW - 2; i++) begin
          {stage_d[c].cancelled[i], stage_d[c].carry[i]} = subtract_product(
            '{sum: stage[c].cancelled[i], carry: stage[c].carry[i]},
            row_col[PRIOR_ROW][i],
            stage[c].hot
          );
        end
        stage_d[c].e = row_e[PRIOR_ROW];
      end
      if (c == LEVELS) stage_d[c].e_last = row_e[0];

      if (HAS_SQUARE) stage_d[c].inc = increment(stage[c].e);
      if (c == LEVELS + 1) stage_d[c].inc_last = increment(stage[c].e_last);

      if (HAS_ADD) begin
        stage_d[c].distance[ADD_ROW] =
            metric_sum(HAS_ABOVE ? stage[c].distance[ABOVE_ROW] : '0, stage[c].inc);
      end
    end
  end

  // context fields for the thresholds, read while the last rows finish
  localparam int TAIL_LOAD = LEVELS + 1;

  logic [COEF_W-1:0] coef_q[LEVELS];
  logic [LEVELS-1:0] active_q;
  logic prune_q;
  logic [K_W-1:0] k_q;

  always_ff @(posedge clk) begin
    if (valid[TAIL_LOAD]) begin
      for (int j = 0; j < LEVELS; j++) begin
        coef_q[j]   <= tab_i[stage[TAIL_LOAD].meta.slot][j].coef;
        active_q[j] <= tab_i[stage[TAIL_LOAD].meta.slot][j].active;
      end
      prune_q <= slot_i[stage[TAIL_LOAD].meta.slot].prune;
      k_q <= stage[TAIL_LOAD].meta.bound ? slot_i[stage[TAIL_LOAD].meta.slot].k : '0;
    end
  end

  // C and the coef * C products, kept in carry-save form until the last cycle
  logic [1:0][CSA_W-1:0] total_cs;
  logic [TOTAL_W-1:0] total;
  logic total_sat;
  product_t [LEVELS-1:0] product_sum_d;
  product_t [LEVELS-1:0] product_carry_d;
  product_t [LEVELS-1:0] product_sat_d;
  metric_t [LEVELS-1:0] distance_d;
  metric_t [LEVELS-1:0] remain_d;

  always_comb begin
    total_cs = csa(csa_t'(stage[LAST].distance[2]), csa_t'(stage[LAST].inc),
                   csa_t'(stage[LAST].inc_last), 1'b0);
    total = TOTAL_W'(total_cs[0]) + TOTAL_W'(total_cs[1]);
    total_sat = total > TOTAL_W'(METRIC_MAX);

    distance_d = stage[LAST].distance;
    distance_d[1] = metric_sum(stage[LAST].distance[2], stage[LAST].inc);
    distance_d[0] = total_sat ? METRIC_MAX : total[METRIC_W-1:0];

    // C - D per row, from the unsaturated total or, once C saturates, as METRIC_MAX - D
    remain_d = '0;
    remain_d[1] = total_sat ? ~distance_d[1] : stage[LAST].inc_last;
    for (int j = 2; j < LEVELS; j++) begin
      logic [1:0][CSA_W-1:0] remain_cs;
      metric_t remain;
      remain_cs = csa(total_cs[0], total_cs[1], ~csa_t'(stage[LAST].distance[j]), 1'b1);
      remain = METRIC_W'(remain_cs[0]) + METRIC_W'(remain_cs[1]);
      remain_d[j] = total_sat ? ~stage[LAST].distance[j] : remain;
    end

    for (int j = 0; j < LEVELS; j++) begin
      {product_carry_d[j], product_sum_d[j]} =
          scale(coef_q[j], TOTAL_W'(total_cs[0]), TOTAL_W'(total_cs[1]));
      product_sat_d[j] = (product_t'(coef_q[j]) << METRIC_W) - product_t'(coef_q[j]);
    end
  end

  logic tail_valid_q;
  meta_t tail_meta_q;
  sym_t [LEVELS-1:0] tail_sym_q;
  metric_t [LEVELS-1:0] tail_distance_q;
  metric_t [LEVELS-1:0] tail_remain_q;
  logic tail_sat_q;
  product_t [LEVELS-1:0] product_sum_q;
  product_t [LEVELS-1:0] product_carry_q;
  product_t [LEVELS-1:0] product_sat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) tail_valid_q <= 1'b0;
    else tail_valid_q <= valid[LAST];
  end

  always_ff @(posedge clk) begin
    if (valid[LAST]) begin
      tail_meta_q <= stage[LAST].meta;
      tail_sym_q <= stage[LAST].sym;
      tail_distance_q <= distance_d;
      tail_remain_q <= remain_d;
      tail_sat_q <= total_sat;
      product_sum_q <= product_sum_d;
      product_carry_q <= product_carry_d;
      product_sat_q <= product_sat_d;
    end
  end

  // threshold floor F = D + (C - D) / 2, kept as two terms so the compare stays one add deep
  metric_t [LEVELS-1:0] floor_base;
  metric_t [LEVELS-1:0] floor_rise;
  metric_t [LEVELS-1:0] thr_floor;

  always_comb begin
    for (int j = 0; j < LEVELS; j++) begin
      floor_base[j] = tail_distance_q[j];
      floor_rise[j] = tail_remain_q[j] >> 1;
      thr_floor[j]  = floor_base[j] + floor_rise[j];
    end
  end

  // thresholds: max(F, coef * C / 64) with the compare taken from the carry-save pair
  metric_t [LEVELS-1:0] thr;

  always_comb begin
    for (int j = 0; j < LEVELS; j++) begin
      product_t left;
      product_t right;
      logic [PRODUCT_W-ALPHA_FRAC-1:0] quotient;
      logic [1:0][CSA_W-1:0] floor_cs;
      logic [1:0][CSA_W-1:0] gap_cs;
      csa_t gap;
      logic over;
      logic under;

      left = tail_sat_q ? product_sat_q[j] : product_sum_q[j];
      right = tail_sat_q ? '0 : product_carry_q[j];
      quotient = (PRODUCT_W - ALPHA_FRAC)'((left + right) >> ALPHA_FRAC);
      over = quotient[PRODUCT_W-ALPHA_FRAC-1:METRIC_W] != '0;

      // 64 * F - product - 1 >= 0 exactly when floor(product / 64) < F
      floor_cs = csa(
        csa_t'(floor_base[j]) << ALPHA_FRAC,
        csa_t'(floor_rise[j]) << ALPHA_FRAC,
        ~csa_t'(left),
        1'b1
      );
      gap_cs = csa(floor_cs[0], floor_cs[1], ~csa_t'(right), 1'b0);
      gap = gap_cs[0] + gap_cs[1];
      under = !gap[CSA_W-1];

      if (!prune_q || !active_q[j] || tail_meta_q.err || over) thr[j] = METRIC_MAX;
      else if (under) thr[j] = thr_floor[j];
      else thr[j] = quotient[METRIC_W-1:0];
    end
  end

  // token
  tok_t tok_d;
  logic tok_valid_q;
  tok_t tok_q;

  always_comb begin
    tok_d = '0;
    tok_d.err = tail_meta_q.err;
    tok_d.bound = tail_meta_q.bound;
    tok_d.vid = tail_meta_q.vid;
    tok_d.slot = tail_meta_q.slot;
    tok_d.tag = tail_meta_q.tag;
    tok_d.last = tail_meta_q.last;
    tok_d.k = k_q;
    tok_d.c = tail_distance_q[0];
    tok_d.thr = {MAX_LEVELS{METRIC_MAX}};
    for (int j = 0; j < LEVELS; j++) begin
      tok_d.thr[j]   = thr[j];
      tok_d.babai[j] = tail_sym_q[j];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) tok_valid_q <= 1'b0;
    else tok_valid_q <= tail_valid_q;
  end

  always_ff @(posedge clk) begin
    if (tail_valid_q) tok_q <= tok_d;
  end

  always_comb begin
    tok_o = tok_q;
    tok_o.valid = tok_valid_q;
  end

  // inputs this unit does not read
  logic unused;
  always_comb begin
    unused = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      unused ^= ^{slot_i[s].poisoned, slot_i[s].tag, slot_i[s].layers, slot_i[s].mods,
                  slot_i[s].nvr, slot_i[s].clip, slot_i[s].llr_shift};
      for (int j = LEVELS; j < MAX_LEVELS; j++) unused ^= ^tab_i[s][j];
    end
    for (int j = LEVELS; j < MAX_LEVELS; j++) unused ^= ^adm_i.z[j];
  end

`ifndef SYNTHESIS
  if (LEVELS < 3 || LEVELS > MAX_LEVELS || PAD < 0) begin : g_build_check
    $error("nks_babai: %0d levels do not fit the pipeline", LEVELS);
  end

  default clocking cb @(posedge clk);
  endclocking

  // checks start at the first edge after reset, since the clock may stand still through it
  // look-back properties sample the flag in the body too, as disable iff sees it set at that edge
  logic checks_on_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) checks_on_q <= 1'b0;
    else checks_on_q <= 1'b1;
  end

  logic in_reset;
  assign in_reset = !rst_n || !checks_on_q;
  default disable iff (in_reset);

  // input spacing
  a_spacing :
  assert property (adm_i.valid |=> !adm_i.valid [* PERIOD - 1]);

  // output timing
  a_root_after :
  assert property (adm_i.valid |=> root_o.valid && root_tok_o.valid);
  a_root_only :
  assert property (checks_on_q && root_o.valid |-> $past(adm_i.valid));

  logic [LAT_BABAI-1:0] seen_q;
  logic [VID_W-1:0] seen_vid_q[LAT_BABAI];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) seen_q <= '0;
    else seen_q <= {seen_q[LAT_BABAI-2:0], adm_i.valid};
  end

  always_ff @(posedge clk) begin
    seen_vid_q[0] <= adm_i.vid;
    for (int i = 1; i < LAT_BABAI; i++) seen_vid_q[i] <= seen_vid_q[i-1];
  end

  a_tok_after :
  assert property (adm_i.valid |-> ##LAT_BABAI tok_o.valid);
  a_tok_only :
  assert property (tok_o.valid |-> seen_q[LAT_BABAI-1]);
  a_tok_vid :
  assert property (tok_o.valid |-> tok_o.vid == seen_vid_q[LAT_BABAI-1]);

  // symbols odd and within 15, zero on pass-through rows
  for (genvar j = 0; j < MAX_LEVELS; j++) begin : g_sym_check
    a_sym_range :
    assert property (tok_o.valid |->
        tok_o.babai[j] == '0 || (tok_o.babai[j][0] && tok_o.babai[j] != sym_t'(-16)));
  end

  // the floor at D keeps the last row's threshold at or above C
  a_thr_floor :
  assert property (tok_o.valid |-> tok_o.thr[0] >= tok_o.c);

  // increments against a wide square
  function automatic metric_t increment_model(err_t e);
    longint square;
    square = (longint'(e) * longint'(e)) >>> METRIC_SHIFT;
    return square > longint'(METRIC_MAX) ? METRIC_MAX : METRIC_W'(square);
  endfunction

  for (genvar c = 0; c < LAST; c++) begin : g_inc_check
    if (LEVELS - c + 2 >= 1 && LEVELS - c + 2 < LEVELS) begin : g_row
      a_inc_exact :
      assert property (valid[c] |-> stage_d[c].inc == increment_model(stage[c].e));
    end
    if (c == LEVELS + 1) begin : g_last
      a_inc_last_exact :
      assert property (valid[c] |-> stage_d[c].inc_last == increment_model(stage[c].e_last));
    end
  end

  // next row's value against the decided symbols and the raw entries
  function automatic longint value_of(sval_t value);
    return longint'(value);
  endfunction

  function automatic longint product_of(rval_t r, sym_t symbol);
    return longint'(r) * longint'(symbol);
  endfunction

  for (genvar j = 1; j < LEVELS; j++) begin : g_next_check
    localparam int DECIDE = LEVELS - j;
    localparam int ABOVE = j < LEVELS - 1 ? j + 1 : j;

    longint expected;

    always_comb begin
      expected = value_of(stage[DECIDE].cancelled[j-1] + stage[DECIDE].carry[j-1]) -
          product_of(row_col[j][j-1], row_sym[j]);
      if (j < LEVELS - 1) expected -= product_of(row_col[ABOVE][j-1], stage[DECIDE].sym[ABOVE]);
    end

    a_next_exact :
    assert property (valid[DECIDE] |-> value_of(row_next[j]) == expected);
  end

  // partial distances never fall with depth, and the floor never drops below them
  for (genvar j = 0; j < LEVELS; j++) begin : g_distance_check
    if (j < LEVELS - 1) begin : g_order
      a_distance_order :
      assert property (tail_valid_q |-> tail_distance_q[j] >= tail_distance_q[j+1]);
    end

    a_floor_at_distance :
    assert property (tail_valid_q |-> thr_floor[j] >= tail_distance_q[j]);

    a_remain :
    assert property (tail_valid_q |-> tail_remain_q[j] == tail_distance_q[0] - tail_distance_q[j]);

    a_floor_to_total :
    assert property (tail_valid_q |-> thr_floor[j] <= tail_distance_q[0]);
  end
`endif

endmodule
