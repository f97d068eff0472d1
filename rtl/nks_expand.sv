module nks_expand
  import nks_pkg::*;
#(
    parameter nks_cfg_t CFG = NKS_CFG,
    parameter int ROW = 0,
    parameter type node_t = nks_node_t,
    parameter type tok_t = nks_tok_t,
    parameter type tab_t = nks_row_tab_t,
    parameter type slot_t = nks_slot_t,
    parameter type kids_t = nks_kids_t,
    parameter type ann_t = nks_ann_t
) (
    input  logic  clk,
    input  logic  rst_n,
    input  node_t node_i,
    input  tok_t  tok_i,
    input  ann_t  ann_i,
    input  tab_t  tab_i [SLOTS],
    input  slot_t slot_i[SLOTS],
    output kids_t kids_o,
    output tok_t  tok_o
);

  localparam int POINTS = 2 * NUM_ODD;
  localparam int HEAD_W = 16;
  localparam int OPERAND_W = HEAD_W + 2;
  localparam int SQR_W = 2 * OPERAND_W - 2;
  localparam int DIFF_W = SQR_W + 2;
  localparam int LOW_W = OPERAND_W / 2;
  localparam int HIGH_W = OPERAND_W - LOW_W;
  localparam int SQUARES_W = 2 * HIGH_W - 1 + 2 * LOW_W;
  localparam int MIXED_W = HIGH_W + LOW_W;
  localparam int MIXED_SHIFT = LOW_W + 1;

  typedef logic signed [OPERAND_W-1:0] operand_t;
  typedef logic signed [DIFF_W-1:0] diff_t;

  typedef struct packed {
    logic [SQUARES_W-1:0] squares;
    logic signed [MIXED_W-1:0] mixed;
  } rows_t;

  typedef struct packed {
    logic active;
    logic [MOD_W-1:0] mod;
    mult_t [NUM_ODD-1:0] point;
    step_t step;
  } grid_t;

  typedef struct packed {
    logic pass;
    logic lo_any;
    logic hi_any;
    logic distant;
    sym_t sym_lo;
    sym_t sym_hi;
    operand_t operand_a;
    operand_t operand_b;
    step_t step;
    sym_t max_sym;
  } head_t;

  typedef struct packed {
    logic  pass;
    logic  lo_any;
    logic  hi_any;
    logic  distant;
    sym_t  sym_lo;
    sym_t  sym_hi;
    rows_t sq_a;
    rows_t sq_b;
    logic  a_zero;
    logic  lo_first;
    step_t step;
    sym_t  max_sym;
  } square_t;

  // Each square leaves stage 2 as two rows that the stage 3 adders take as
  // they are: the squares of the high and low halves side by side, and their
  // mixed product weighted 2^10. A whole square's carry chain does not fit in
  // stage 2 of the large build with margin. Upper side operands stay negative
  // because only their squares are used.
  function automatic rows_t square(operand_t value);
    logic signed [HIGH_W-1:0] high;
    logic [LOW_W-1:0] low;
    logic [2*HIGH_W-2:0] high_square;
    logic [2*LOW_W-1:0] low_square;
    rows_t rows;
    high = value[OPERAND_W-1:LOW_W];
    low = value[LOW_W-1:0];
    high_square = high * high;
    low_square = low * low;
    rows.squares = {high_square, low_square};
    rows.mixed = $signed({1'b0, low}) * high;
    return rows;
  endfunction

  // Unsigned a >= b from 4-bit group compares and one merge. Written out
  // because synthesis chains full adders for a plain compare once it sees
  // slack, and that chain alone uses half the slicer's cycle in the large build.
  localparam int GROUP_W = 4;
  localparam int GROUPS = (E_W + GROUP_W - 1) / GROUP_W;
  localparam int KEY_W = GROUPS * GROUP_W;
  localparam logic [E_W-2:0] DISTANT = 1 << (HEAD_W - 1);

  function automatic logic at_least(logic [KEY_W-1:0] a, logic [KEY_W-1:0] b);
    logic [GROUPS-1:0] greater;
    logic [GROUPS-1:0] equal;
    logic result;
    for (int g = 0; g < GROUPS; g++) begin
      greater[g] = a[g*GROUP_W+:GROUP_W] > b[g*GROUP_W+:GROUP_W];
      equal[g]   = a[g*GROUP_W+:GROUP_W] == b[g*GROUP_W+:GROUP_W];
    end
    result = 1'b1;
    for (int g = 0; g < GROUPS; g++) result = greater[g] || (equal[g] && result);
    return result;
  endfunction

  // only the unused difference past a constellation edge can be negative
  function automatic wide_t clamp_diff(diff_t value);
    return (value[DIFF_W-1] || value >= DIFF_W'(WIDE_SAT)) ? WIDE_SAT : value[WIDE_W-1:0];
  endfunction

  // table slice of the burst, latched from the announcement
  grid_t grid_in;
  grid_t grid_q;

  always_comb begin
    grid_in.active = tab_i[ann_i.slot].active;
    grid_in.mod = tab_i[ann_i.slot].mod;
    for (int t = 0; t < NUM_ODD; t++) grid_in.point[t] = tab_i[ann_i.slot].mult[2*t];
    grid_in.step = tab_i[ann_i.slot].step;
  end

  always_ff @(posedge clk) begin
    if (ann_i.valid) grid_q <= grid_in;
  end

  // stage 1, slicer
  logic signed [E_W-1:0] b;
  logic [E_W-1:0] b_key;
  logic signed [E_W-1:0] offset[POINTS];
  logic [POINTS-1:0] below;
  logic [POINTS-1:0] far;
  logic [POINTS-1:0] in_range;
  logic [POINTS-1:0] inner;
  logic [POINTS-1:0] top_edge;
  logic [POINTS-1:0] bottom_edge;
  logic [POINTS-1:0] split;
  logic [POINTS-1:0] lone_lo;
  logic [POINTS-1:0] lone_hi;
  logic [POINTS-1:0] lo_head;
  logic [POINTS-1:0] hi_head;
  logic [POINTS-1:0] select_a;
  logic [POINTS-1:0] select_b;
  logic lo_any;
  logic hi_any;
  logic distant;
  operand_t operand_a;
  operand_t operand_b;
  sym_t sym_lo;
  sym_t sym_hi;
  sym_t max_sym;
  head_t head_d;
  head_t head_q;
  node_t node_q1;

  // sign extended by hand, because one simulator zero-extends a cast element
  assign b = {node_i.s[ROW][S_W-1], node_i.s[ROW]};

  // Points are r * (2t - 15), so offset falls as t rises. Each point is also
  // compared with b by a comparator of its own, so the head select does not
  // wait on the subtractors. Flipping the sign bit turns the signed compare
  // into an unsigned one, and for a negative point b >= -p is taken as
  // !(~b >= p), which needs no adder.
  assign b_key = {~b[E_W-1], b[E_W-2:0]};

  always_comb begin
    for (int t = 0; t < POINTS; t++) begin
      if (t >= NUM_ODD) begin
        offset[t] = b - $signed(E_W'(grid_q.point[t-NUM_ODD]));
        below[t] = at_least(b_key, {1'b1, (E_W - 1)'(grid_q.point[t-NUM_ODD])});
        far[t] = at_least(b_key, {1'b1, (E_W - 1)'(grid_q.point[t-NUM_ODD]) + DISTANT});
      end else begin
        offset[t] = b + $signed(E_W'(grid_q.point[NUM_ODD-1-t]));
        below[t] = !at_least(~b_key, {1'b1, (E_W - 1)'(grid_q.point[NUM_ODD-1-t])});
        far[t] = at_least(~b_key, {1'b1, (E_W - 1)'(grid_q.point[NUM_ODD-1-t]) + DISTANT});
      end
      if (t >= NUM_ODD) in_range[t] = (t - NUM_ODD) < (1 << (grid_q.mod - 1'b1));
      else in_range[t] = (NUM_ODD - 1 - t) < (1 << (grid_q.mod - 1'b1));
    end
  end

  // constellation edges, from the latched size alone
  assign inner = in_range & {1'b0, in_range[POINTS-1:1]};
  assign top_edge = in_range & ~{1'b0, in_range[POINTS-1:1]};
  assign bottom_edge = in_range & ~{in_range[POINTS-2:0], 1'b0};

  // b between points t and t + 1, or beyond an edge with one side only
  assign split = inner & below & ~{1'b0, below[POINTS-1:1]};
  assign lone_lo = top_edge & below;
  assign lone_hi = bottom_edge & ~below;

  assign lo_head = split | lone_lo;
  assign hi_head = {split[POINTS-2:0], 1'b0} | lone_hi;
  assign lo_any = |lo_head;
  assign hi_any = |hi_head;

  // squarer operands are both heads, or one head and the next point on its side
  assign select_a = split | lone_lo | lone_hi;
  assign select_b = {split[POINTS-2:0], 1'b0} | {lone_hi[POINTS-2:0], 1'b0} |
      {1'b0, lone_lo[POINTS-1:1]};

  // A lone side whose head is 2^15 or more away has e^2 >= WIDE_SAT, so it is
  // saturated outright and the squarers stay at 18 bits. Only the edge points
  // need far, which is b >= p + 2^15 above and b < -(p + 2^15) below.
  assign distant = |((lone_lo | lone_hi) & far);

  always_comb begin
    operand_a = '0;
    operand_b = '0;
    sym_lo = '0;
    sym_hi = '0;
    for (int t = 0; t < POINTS; t++) begin
      operand_a |= select_a[t] ? operand_t'(offset[t]) : '0;
      operand_b |= select_b[t] ? operand_t'(offset[t]) : '0;
      sym_lo |= lo_head[t] ? sym_t'(2 * t - (POINTS - 1)) : '0;
      sym_hi |= hi_head[t] ? sym_t'(2 * t - (POINTS - 1)) : '0;
    end
  end

  assign max_sym = grid_q.active ? sym_t'((1 << grid_q.mod) - 1) : '0;

  always_comb begin
    head_d.pass = !grid_q.active;
    head_d.lo_any = lo_any;
    head_d.hi_any = hi_any;
    head_d.distant = distant;
    head_d.sym_lo = sym_lo;
    head_d.sym_hi = sym_hi;
    head_d.operand_a = operand_a;
    head_d.operand_b = operand_b;
    head_d.step = grid_q.step;
    head_d.max_sym = max_sym;
  end

  always_ff @(posedge clk) begin
    head_q  <= head_d;
    node_q1 <= node_i;
  end

  // stage 2, squarers
  square_t square_d;
  square_t square_q;
  node_t node_q2;
  logic signed [OPERAND_W:0] head_sum;
  logic lo_nearer;

  // With both heads present their operands have opposite signs, so the lower
  // head is nearer (or tied) exactly when their sum is not positive.
  assign head_sum  = (OPERAND_W + 1)'(head_q.operand_a) + (OPERAND_W + 1)'(head_q.operand_b);
  assign lo_nearer = head_sum <= 0;

  always_comb begin
    square_d.pass = head_q.pass;
    square_d.lo_any = head_q.lo_any;
    square_d.hi_any = head_q.hi_any;
    square_d.distant = head_q.distant;
    square_d.sym_lo = head_q.sym_lo;
    square_d.sym_hi = head_q.sym_hi;
    square_d.sq_a = square(head_q.operand_a);
    square_d.sq_b = square(head_q.operand_b);
    square_d.a_zero = head_q.operand_a == '0;
    square_d.lo_first = head_q.pass || (head_q.lo_any && (!head_q.hi_any || lo_nearer));
    square_d.step = head_q.step;
    square_d.max_sym = head_q.max_sym;
  end

  always_ff @(posedge clk) begin
    square_q <= square_d;
    node_q2  <= node_q1;
  end

  // stage 3, side sums, first two children and key
  localparam int THIRD_W = SQR_W + 4;
  localparam int CHILD_W = SQR_W - METRIC_SHIFT + 1;

  typedef logic signed [THIRD_W-1:0] third_t;

  typedef struct packed {
    logic live;
    sym_t sym;
  } lead_t;

  function automatic wide_t clamp_third(third_t value);
    return (value[THIRD_W-1] || value >= THIRD_W'(WIDE_SAT)) ? WIDE_SAT : value[WIDE_W-1:0];
  endfunction

  // mixed row sign extended by hand, as b is
  function automatic third_t square_value(rows_t rows);
    return THIRD_W'(rows.squares) + {{(THIRD_W - MIXED_W - MIXED_SHIFT) {rows.mixed[MIXED_W-1]}},
        rows.mixed, MIXED_SHIFT'(0)};
  endfunction

  // min(METRIC_MAX, parent + floor(e^2 / 64)), which is exact because the
  // parent's wide form and the mixed row have zero low bits
  function automatic metric_t child_metric(metric_t parent, rows_t rows);
    logic [CHILD_W-1:0] sum;
    sum = CHILD_W'(parent) + CHILD_W'(rows.squares[SQUARES_W-1:METRIC_SHIFT]) +
        {{(CHILD_W - MIXED_W - MIXED_SHIFT + METRIC_SHIFT) {rows.mixed[MIXED_W-1]}},
         rows.mixed, (MIXED_SHIFT - METRIC_SHIFT)'(0)};
    return (|sum[CHILD_W-1:METRIC_W]) ? METRIC_MAX : sum[METRIC_W-1:0];
  endfunction

  logic both;
  logic swap;
  logic parent_sat;
  metric_t metric_a;
  metric_t metric_b;
  metric_t first;
  wide_t head_b;
  diff_t diff_ba;
  wide_t clamped_ba;
  third_t parent_third;
  third_t step_third;
  third_t sq_a;
  third_t sq_b;
  wide_t third_a;
  wide_t third_b;
  wide_t third_diff_a;
  wide_t third_diff_b;
  logic a_zero;
  lead_t side_lo;
  lead_t side_hi;
  logic lo_first;
  logic lo_next;
  logic hi_next;
  logic second_live;
  logic second_lo;
  logic lo_twice;
  metric_t second;
  kids_t kids_d;
  kids_t kids_q;

  assign both = square_q.lo_any && square_q.hi_any;
  assign parent_sat = node_q2.metric == METRIC_MAX;

  // The key is square a unless the upper head of two comes first. Both
  // metrics are one short sum from registers, and the choice follows them.
  assign swap = both && !square_q.lo_first;
  assign metric_a = child_metric(node_q2.metric, square_q.sq_a);
  assign metric_b = child_metric(node_q2.metric, square_q.sq_b);
  assign first = swap ? metric_b : metric_a;

  // The parent's wide form goes into the sums unsaturated, and a saturated
  // parent overrides the clamp in parallel, to keep the compare off the adders.
  assign parent_third = THIRD_W'({node_q2.metric, {METRIC_SHIFT{1'b0}}});
  assign step_third = THIRD_W'(square_q.step);
  assign sq_a = square_value(square_q.sq_a);
  assign sq_b = square_value(square_q.sq_b);
  assign head_b = parent_sat ? WIDE_SAT : clamp_third(parent_third + sq_b);

  // With both sides g = 2r - f, so (g + 2r)^2 - g^2 = g^2 - f^2 + 8r^2.
  assign diff_ba = DIFF_W'(sq_b - sq_a) + (both ? DIFF_W'(square_q.step) : '0);
  assign clamped_ba = clamp_diff(diff_ba);

  // The sides after the first two children are formed from the two squares in
  // parallel with the heads, so merge adds nothing on its fill path. With both
  // sides the next child of each is (f + 2r)^2 = 2f^2 - g^2 + 8r^2 and
  // (g + 2r)^2 = 2g^2 - f^2 + 8r^2. A lone side's third child is
  // (e + 4r)^2 = 2(e + 2r)^2 - e^2 + 8r^2, the same sum with a the head.
  assign third_a = parent_sat ? WIDE_SAT :
      clamp_third(parent_third + (sq_a <<< 1) - sq_b + step_third);
  assign third_b = parent_sat ? WIDE_SAT :
      clamp_third(parent_third + (sq_b <<< 1) - sq_a + step_third);
  assign third_diff_a = clamp_third(sq_a - sq_b + (step_third <<< 1));
  assign third_diff_b = clamp_third(sq_b - sq_a + (step_third <<< 1));
  assign a_zero = square_q.a_zero;

  always_comb begin
    side_lo = '0;
    side_hi = '0;
    if (node_q2.live && square_q.pass) begin
      side_lo = '{live: 1'b1, sym: '0};
    end else if (node_q2.live && both) begin
      side_lo = '{live: 1'b1, sym: square_q.sym_lo};
      side_hi = '{live: 1'b1, sym: square_q.sym_hi};
    end else if (node_q2.live && square_q.lo_any) begin
      side_lo = '{live: 1'b1, sym: square_q.sym_lo};
    end else if (node_q2.live) begin
      side_hi = '{live: 1'b1, sym: square_q.sym_hi};
    end
  end

  assign lo_first = node_q2.live && square_q.lo_first;

  // second child: with both sides it is the other head, or the lower side's
  // next child when b sits on a point (f = 0 ties it with g = 2r)
  assign lo_next = side_lo.live && side_lo.sym != -square_q.max_sym;
  assign hi_next = side_hi.live && side_hi.sym != square_q.max_sym;
  assign second_live = lo_first ? lo_next || side_hi.live : side_lo.live || hi_next;
  assign second_lo = (side_lo.live && side_hi.live) ? !lo_first || (a_zero && lo_next) : lo_next;
  assign lo_twice = lo_first && second_lo;
  assign second = (!second_live || square_q.distant) ? METRIC_MAX : swap ? metric_a : metric_b;

  always_comb begin
    kids_d.key = METRIC_MAX;
    if (node_q2.live && square_q.pass) kids_d.key = node_q2.metric;
    else if (node_q2.live && !square_q.distant) kids_d.key = first;
    kids_d.key_lo = lo_first;
    kids_d.second = second;
    kids_d.second_lo = second_lo;
    kids_d.lo = '{live: side_lo.live, sym: side_lo.sym, w: WIDE_SAT, diff: WIDE_SAT};
    kids_d.hi = '{live: side_hi.live, sym: side_hi.sym, w: WIDE_SAT, diff: WIDE_SAT};
    if (node_q2.live && !square_q.pass && !square_q.distant) begin
      if (both && !lo_twice) begin
        kids_d.lo.w = third_a;
        kids_d.lo.diff = third_diff_a;
        kids_d.hi.w = third_b;
        kids_d.hi.diff = third_diff_b;
      end else if (both) begin
        kids_d.lo.w = third_b;
        kids_d.lo.diff = third_diff_b;
        kids_d.hi.w = head_b;
        kids_d.hi.diff = clamped_ba;
      end else if (square_q.lo_any) begin
        kids_d.lo.w = third_b;
        kids_d.lo.diff = third_diff_b;
      end else begin
        kids_d.hi.w = third_b;
        kids_d.hi.diff = third_diff_b;
      end
    end
    kids_d.step = (square_q.step >= STEP_W'(WIDE_SAT)) ? WIDE_SAT : square_q.step[WIDE_W-1:0];
    kids_d.max_sym = square_q.pass ? '0 : square_q.max_sym;
    kids_d.node = node_q2;
  end

  always_ff @(posedge clk) begin
    kids_q <= kids_d;
  end

  // slot valid and token delay
  logic [LAT_EXPAND-1:0] slot_valid_q;
  logic [LAT_EXPAND-1:0] tok_valid_q;
  tok_t tok_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= '0;
      tok_valid_q  <= '0;
    end else begin
      slot_valid_q <= {slot_valid_q[LAT_EXPAND-2:0], node_i.valid};
      tok_valid_q  <= {tok_valid_q[LAT_EXPAND-2:0], tok_i.valid};
    end
  end

  // tokens on a lane are at least LAT_EXPAND cycles apart, so one holding register is enough
  always_ff @(posedge clk) begin
    if (tok_i.valid) tok_q <= tok_i;
  end

  always_comb begin
    kids_o = kids_q;
    kids_o.node.valid = slot_valid_q[LAT_EXPAND-1];
    tok_o = tok_q;
    tok_o.valid = tok_valid_q[LAT_EXPAND-1];
  end

  // table fields this unit does not read
  logic unused;
  always_comb begin
    unused = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      unused ^= ^{tab_i[s].col, tab_i[s].sub, tab_i[s].coef};
      for (int k = 1; k < NUM_MULT; k += 2) unused ^= ^tab_i[s].mult[k];
    end
  end

`ifndef SYNTHESIS
  if (ROW < 0 || ROW >= CFG.levels) begin : g_row_check
    $error("nks_expand: ROW %0d outside the build", ROW);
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

  default disable iff (!rst_n || !checks_on_q);

  logic in_context;
  logic in_next;
  logic [SLOT_W-1:0] burst_slot;
  logic burst_err;
  grid_t grid_tok;
  logic out_next;
  logic [RANK_W-1:0] in_rank_prev;
  logic [RANK_W-1:0] out_rank_prev;
  logic out_live;
  logic out_active;
  mult_t [LAT_EXPAND-1:0] diag_q;

  assign in_context = tok_i.valid && !tok_i.err;
  assign burst_slot = tok_i.valid ? tok_i.slot : tok_q.slot;
  assign burst_err = tok_i.valid ? tok_i.err : tok_q.err;
  assign in_next = node_i.valid && !node_i.first;
  assign out_next = kids_o.node.valid && !kids_o.node.first;
  assign in_rank_prev = node_i.rank - 1'b1;
  assign out_rank_prev = kids_o.node.rank - 1'b1;
  assign out_live = kids_o.node.valid && kids_o.node.live;
  assign out_active = out_live && kids_o.max_sym != 0;

  // symbols of the first two children and of each side's next child after them
  int first_sym;
  int second_sym;
  int lo_taken;
  int lo_third;
  int hi_third;
  logic lo_third_live;
  logic hi_third_live;

  always_comb begin
    first_sym = kids_o.key_lo ? int'(kids_o.lo.sym) : int'(kids_o.hi.sym);
    second_sym = kids_o.second_lo ? int'(kids_o.lo.sym) - 2 * int'(kids_o.key_lo) :
        int'(kids_o.hi.sym) + 2 * int'(!kids_o.key_lo);
    lo_taken = int'(kids_o.key_lo) + int'(kids_o.second_lo);
    lo_third = int'(kids_o.lo.sym) - 2 * lo_taken;
    hi_third = int'(kids_o.hi.sym) + 2 * (2 - lo_taken);
    lo_third_live = kids_o.lo.live && lo_third >= -int'(kids_o.max_sym);
    hi_third_live = kids_o.hi.live && hi_third <= int'(kids_o.max_sym);
  end

  // diagonal of each slot, for the reference sums below
  always_ff @(posedge clk) begin
    diag_q <= {diag_q[LAT_EXPAND-2:0], grid_q.point[0]};
  end

  // exact side sums from the spec's formula, in 64-bit arithmetic
  function automatic longint unsigned reference_wide(metric_t parent, sval_t value, mult_t diag,
                                                     int sym);
    longint error;
    longint unsigned sum;
    error = longint'(value) - longint'(diag) * longint'(sym);
    if (parent == METRIC_MAX) return longint'(WIDE_SAT);
    sum = (longint'(parent) << METRIC_SHIFT) + error * error;
    return (sum >= longint'(WIDE_SAT)) ? longint'(WIDE_SAT) : sum;
  endfunction

  function automatic longint unsigned reference_diff(sval_t value, mult_t diag, int sym,
                                                     logic upward);
    longint error;
    longint next;
    longint diff;
    error = longint'(value) - longint'(diag) * longint'(sym);
    next  = error + (upward ? -2 : 2) * longint'(diag);
    diff  = next * next - error * error;
    return (diff >= longint'(WIDE_SAT)) ? longint'(WIDE_SAT) : diff;
  endfunction

  function automatic metric_t reference_metric(metric_t parent, sval_t value, mult_t diag, int sym);
    return wide_metric(wide_t'(reference_wide(parent, value, diag, sym)));
  endfunction

  // symbol of a parent's child by exact square, lower symbol on ties
  function automatic int reference_child(sval_t value, mult_t diag, sym_t outer, int place);
    longint error;
    longint error_square;
    longint best_square;
    longint last_square;
    int best;
    int last;
    last_square = -1;
    last = -MAX_SYM - 2;
    best = last;
    for (int n = 0; n <= place; n++) begin
      best_square = -1;
      for (int sym = -int'(outer); sym <= int'(outer); sym += 2) begin
        error = longint'(value) - longint'(diag) * longint'(sym);
        error_square = error * error;
        if ((error_square > last_square || (error_square == last_square && sym > last)) &&
            (best_square < 0 || error_square < best_square)) begin
          best_square = error_square;
          best = sym;
        end
      end
      last_square = best_square;
      last = best;
    end
    return best;
  endfunction

  // input stream
  a_tok_first :
  assert property (tok_i.valid == (node_i.valid && node_i.first));
  a_tok_spacing :
  assert property (tok_i.valid |-> !(|tok_valid_q[LAT_EXPAND-2:0]));
  a_first_rank :
  assert property (node_i.valid && node_i.first |-> node_i.rank == '0);
  a_slot_follows :
  assert property (checks_on_q && in_next |-> $past(node_i.valid));
  a_slot_rank :
  assert property (checks_on_q && in_next |-> in_rank_prev == $past(node_i.rank));

  // slice of the burst's own slot
  always_comb begin
    grid_tok.active = tab_i[burst_slot].active;
    grid_tok.mod = tab_i[burst_slot].mod;
    for (int t = 0; t < NUM_ODD; t++) grid_tok.point[t] = tab_i[burst_slot].mult[2*t];
    grid_tok.step = tab_i[burst_slot].step;
  end

  // slicer compares against the subtractors
  logic [POINTS-1:0] below_by_sign;
  logic [POINTS-1:0] far_by_offset;
  logic [POINTS-1:0] lone;

  always_comb begin
    for (int t = 0; t < POINTS; t++) begin
      below_by_sign[t] = !offset[t][E_W-1];
      far_by_offset[t] = !(&offset[t][E_W-1:HEAD_W-1] || !(|offset[t][E_W-1:HEAD_W-1]));
    end
  end

  assign lone = lone_lo | lone_hi;

  a_below_sign :
  assert property (node_i.valid |-> below == below_by_sign);
  a_far_edge :
  assert property (node_i.valid |-> (lone & far) == (lone & far_by_offset));
  a_lo_head_onehot :
  assert property (node_i.valid && node_i.live && grid_q.active |-> $onehot0(lo_head));
  a_hi_head_onehot :
  assert property (node_i.valid && node_i.live && grid_q.active |-> $onehot0(hi_head));
  a_side_any :
  assert property (node_i.valid && node_i.live && grid_q.active |-> lo_any || hi_any);

  // announcement a cycle ahead of slot 0
  a_ann_ahead :
  assert property (ann_i.valid |=> tok_i.valid);
  a_ann_behind :
  assert property (checks_on_q && tok_i.valid |-> $past(ann_i.valid));
  a_ann_fields :
  assert property (checks_on_q && tok_i.valid |->
      {tok_i.vid, tok_i.slot} == $past({ann_i.vid, ann_i.slot}));

  // latched slice held over the burst and equal to the slot's table
  a_slice_stable :
  assert property (checks_on_q && in_next |-> $stable(grid_q));
  a_slice_matches :
  assert property (node_i.valid && !burst_err |-> grid_q == grid_tok);

  // table slice against the slot
  a_row_active :
  assert property (in_context |-> grid_q.active == (ROW < 2 * int'(slot_i[tok_i.slot].layers)));
  a_row_mod :
  assert property (in_context && grid_q.active |-> grid_q.mod == slot_i[tok_i.slot].mods[ROW/2]);
  a_mod_range :
  assert property (in_context && grid_q.active |-> grid_q.mod >= 1 && grid_q.mod <= 4);
  a_diag_min :
  assert property (in_context && grid_q.active |-> grid_q.point[0] >= MULT_W'(DIAG_MIN));
  a_step_exact :
  assert property (in_context && grid_q.active |->
      longint'(grid_q.step) == 8 * longint'(grid_q.point[0]) * longint'(grid_q.point[0]));

  // output stream
  a_out_tok_first :
  assert property (tok_o.valid == (kids_o.node.valid && kids_o.node.first));
  a_out_follows :
  assert property (checks_on_q && out_next |-> $past(kids_o.node.valid));
  a_out_rank :
  assert property (checks_on_q && out_next |-> out_rank_prev == $past(kids_o.node.rank));

  // symbols in range
  a_lo_sym :
  assert property (kids_o.node.valid && kids_o.lo.live |->
      (kids_o.max_sym == 0 ? kids_o.lo.sym == 0 : kids_o.lo.sym[0])
      && kids_o.lo.sym <= kids_o.max_sym && kids_o.lo.sym >= -kids_o.max_sym);
  a_hi_sym :
  assert property (kids_o.node.valid && kids_o.hi.live |-> kids_o.hi.sym[0]
      && kids_o.hi.sym <= kids_o.max_sym && kids_o.hi.sym >= -kids_o.max_sym);

  // sides consistent
  a_sides_adjacent :
  assert property (kids_o.node.valid && kids_o.lo.live && kids_o.hi.live |->
      kids_o.hi.sym == kids_o.lo.sym + 2);
  a_sides_live :
  assert property (kids_o.node.valid |-> kids_o.node.live == (kids_o.lo.live || kids_o.hi.live));
  a_clamped :
  assert property (kids_o.node.valid |-> kids_o.lo.w <= WIDE_SAT && kids_o.lo.diff <= WIDE_SAT
      && kids_o.hi.w <= WIDE_SAT && kids_o.hi.diff <= WIDE_SAT && kids_o.step <= WIDE_SAT);
  a_pass_metric :
  assert property (out_live && kids_o.max_sym == 0 |->
      kids_o.key == kids_o.node.metric && kids_o.second == METRIC_MAX);
  a_dead_metric :
  assert property (kids_o.node.valid && !kids_o.node.live |->
      kids_o.key == METRIC_MAX && kids_o.second == METRIC_MAX);

  // first two children against the exact residuals
  a_first_child :
  assert property (out_active |-> first_sym == reference_child(
      kids_o.node.s[ROW], diag_q[LAT_EXPAND-1], kids_o.max_sym, 0
  ));
  a_second_child :
  assert property (out_active |-> second_sym == reference_child(
      kids_o.node.s[ROW], diag_q[LAT_EXPAND-1], kids_o.max_sym, 1
  ));
  a_key_metric :
  assert property (out_active |-> kids_o.key == reference_metric(
      kids_o.node.metric, kids_o.node.s[ROW], diag_q[LAT_EXPAND-1], first_sym
  ));
  a_second_metric :
  assert property (out_active |-> kids_o.second == reference_metric(
      kids_o.node.metric, kids_o.node.s[ROW], diag_q[LAT_EXPAND-1], second_sym
  ));

  // side sums and differences after the first two children
  a_lo_wide :
  assert property (out_active && lo_third_live |-> longint'(kids_o.lo.w) == reference_wide(
      kids_o.node.metric, kids_o.node.s[ROW], diag_q[LAT_EXPAND-1], lo_third
  ));
  a_hi_wide :
  assert property (out_active && hi_third_live |-> longint'(kids_o.hi.w) == reference_wide(
      kids_o.node.metric, kids_o.node.s[ROW], diag_q[LAT_EXPAND-1], hi_third
  ));
  a_lo_diff :
  assert property (out_active && lo_third_live && lo_third != -int'(kids_o.max_sym)
      && kids_o.lo.w != WIDE_SAT |-> longint'(kids_o.lo.diff) == reference_diff(
      kids_o.node.s[ROW], diag_q[LAT_EXPAND-1], lo_third, 1'b0
  ));
  a_hi_diff :
  assert property (out_active && hi_third_live && hi_third != int'(kids_o.max_sym)
      && kids_o.hi.w != WIDE_SAT |-> longint'(kids_o.hi.diff) == reference_diff(
      kids_o.node.s[ROW], diag_q[LAT_EXPAND-1], hi_third, 1'b1
  ));
`endif

endmodule
