module nks_expand
  import nks_pkg::*;
#(
    parameter nks_cfg_t CFG = NKS_CFG,
    parameter int ROW = 0,
    parameter type node_t = nks_node_t,
    parameter type tok_t = nks_tok_t,
    parameter type tab_t = nks_row_tab_t,
    parameter type slot_t = nks_slot_t,
    parameter type kids_t = nks_kids_t
) (
    input  logic  clk,
    input  logic  rst_n,
    input  node_t node_i,
    input  tok_t  tok_i,
    input  tab_t  tab_i [SLOTS],
    input  slot_t slot_i[SLOTS],
    output kids_t kids_o,
    output tok_t  tok_o
);

  localparam int POINTS = 2 * NUM_ODD;
  localparam int MAG_W = E_W - 1;
  localparam int SQR_W = 2 * MAG_W;
  localparam int PROD_W = 2 * E_W;
  localparam int RG2_W = 2 * RG_W;
  localparam int DIFF_W = SQR_W + 1;
  localparam logic signed [E_W-1:0] SATURATING_OFFSET = E_W'(1 << (METRIC_W / 2));

  typedef struct packed {
    logic active;
    logic [MOD_W-1:0] mod;
    mult_t [NUM_ODD-1:0] point;
    sq_t step;
  } grid_t;

  typedef struct packed {
    logic pass;
    logic lo_any;
    logic hi_any;
    sym_t sym_lo;
    sym_t sym_hi;
    logic signed [E_W-1:0] offset_a;
    logic signed [E_W-1:0] offset_b;
    logic [RG_W-1:0] rg;
    sq_t step;
    sym_t max_sym;
  } head_t;

  typedef struct packed {
    logic pass;
    logic lo_any;
    logic hi_any;
    sym_t sym_lo;
    sym_t sym_hi;
    logic [SQR_W-1:0] sq_a;
    logic [SQR_W-1:0] sq_b;
    logic lo_first;
    logic [RG2_W-1:0] rg2;
    sq_t step;
    sym_t max_sym;
  } square_t;

  // upper side offsets stay negative because only their squares are used
  function automatic logic [SQR_W-1:0] square(logic signed [E_W-1:0] value);
    logic signed [PROD_W-1:0] wide;
    wide = PROD_W'(value);
    return SQR_W'(wide * wide);
  endfunction

  function automatic sq_t clamp_sq(logic [DIFF_W-1:0] value);
    return (value > DIFF_W'(SQ_SAT)) ? SQ_SAT : value[SQ_W-1:0];
  endfunction

  // table slice of the burst
  grid_t grid_in;
  grid_t grid_q;
  grid_t grid;

  always_comb begin
    grid_in.active = tab_i[tok_i.slot].active;
    grid_in.mod = tab_i[tok_i.slot].mod;
    for (int t = 0; t < NUM_ODD; t++) grid_in.point[t] = tab_i[tok_i.slot].mult[2*t];
    grid_in.step = tab_i[tok_i.slot].step;
  end

  always_ff @(posedge clk) begin
    if (tok_i.valid) grid_q <= grid_in;
  end

  assign grid = tok_i.valid ? grid_in : grid_q;

  // stage 1, slicer
  logic signed [B_W-1:0] bg;
  logic signed [E_W-1:0] offset[POINTS];
  logic [POINTS-1:0] below;
  logic [POINTS-1:0] in_range;
  logic [POINTS-1:0] below_up;
  logic [POINTS-1:0] in_range_up;
  logic [POINTS-1:0] below_down;
  logic [POINTS-1:0] in_range_down;
  logic [POINTS-1:0] lo_head;
  logic [POINTS-1:0] hi_head;
  logic lo_any;
  logic hi_any;
  logic signed [E_W-1:0] offset_lo;
  logic signed [E_W-1:0] offset_hi;
  logic signed [E_W-1:0] offset_lo_next;
  logic signed [E_W-1:0] offset_hi_next;
  logic signed [E_W-1:0] offset_a;
  logic signed [E_W-1:0] offset_b;
  sym_t sym_lo;
  sym_t sym_hi;
  sym_t max_sym;
  head_t head_d;
  head_t head_q;
  node_t node_q1;

  assign bg = B_W'(node_i.s[ROW] >>> GRID_SHIFT);

  // points are rg * (2t - 15), so offset falls as t rises
  always_comb begin
    for (int t = 0; t < POINTS; t++) begin
      if (t >= NUM_ODD) offset[t] = E_W'(bg) - $signed(E_W'(grid.point[t-NUM_ODD]));
      else offset[t] = E_W'(bg) + $signed(E_W'(grid.point[NUM_ODD-1-t]));
      below[t] = !offset[t][E_W-1];
      if (t >= NUM_ODD) in_range[t] = (t - NUM_ODD) < (1 << (grid.mod - 1'b1));
      else in_range[t] = (NUM_ODD - 1 - t) < (1 << (grid.mod - 1'b1));
    end
  end

  assign below_up = {1'b0, below[POINTS-1:1]};
  assign in_range_up = {1'b0, in_range[POINTS-1:1]};
  assign below_down = {below[POINTS-2:0], 1'b0};
  assign in_range_down = {in_range[POINTS-2:0], 1'b0};

  assign lo_head = in_range & below & ~(in_range_up & below_up);
  assign hi_head = in_range & ~below & ~(in_range_down & ~below_down);
  assign lo_any = |lo_head;
  assign hi_any = |hi_head;

  // squarer operands are both heads, or one head and the next point on its side
  always_comb begin
    offset_lo = '0;
    offset_hi = '0;
    offset_lo_next = '0;
    offset_hi_next = '0;
    sym_lo = '0;
    sym_hi = '0;
    for (int t = 0; t < POINTS; t++) begin
      offset_lo |= lo_head[t] ? offset[t] : '0;
      offset_hi |= hi_head[t] ? offset[t] : '0;
      if (t > 0) offset_lo_next |= lo_head[t] ? offset[t-1] : '0;
      if (t + 1 < POINTS) offset_hi_next |= hi_head[t] ? offset[t+1] : '0;
      sym_lo |= lo_head[t] ? sym_t'(2 * t - (POINTS - 1)) : '0;
      sym_hi |= hi_head[t] ? sym_t'(2 * t - (POINTS - 1)) : '0;
    end
  end

  assign offset_a = lo_any ? offset_lo : offset_hi;
  assign offset_b = hi_any ? (lo_any ? offset_hi : offset_hi_next) : offset_lo_next;

  assign max_sym  = grid.active ? sym_t'((1 << grid.mod) - 1) : '0;

  always_comb begin
    head_d.pass = !grid.active;
    head_d.lo_any = lo_any;
    head_d.hi_any = hi_any;
    head_d.sym_lo = sym_lo;
    head_d.sym_hi = sym_hi;
    head_d.offset_a = offset_a;
    head_d.offset_b = offset_b;
    head_d.rg = grid.point[0][RG_W-1:0];
    head_d.step = grid.step;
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
  logic signed [E_W:0] head_sum;
  logic lo_nearer;
  logic hi_saturated;

  // The lower head wins ties and wins when both squares saturate. With both
  // heads present their offsets have opposite signs, so the magnitudes are
  // compared by the sign of the sum, beside the squarers rather than after.
  assign head_sum = (E_W + 1)'(head_q.offset_a) + (E_W + 1)'(head_q.offset_b);
  assign lo_nearer = head_sum <= 0;
  assign hi_saturated = head_q.offset_b <= -SATURATING_OFFSET;

  always_comb begin
    square_d.pass = head_q.pass;
    square_d.lo_any = head_q.lo_any;
    square_d.hi_any = head_q.hi_any;
    square_d.sym_lo = head_q.sym_lo;
    square_d.sym_hi = head_q.sym_hi;
    square_d.sq_a = square(head_q.offset_a);
    square_d.sq_b = square(head_q.offset_b);
    square_d.lo_first = head_q.pass ||
        (head_q.lo_any && (!head_q.hi_any || lo_nearer || hi_saturated));
    square_d.rg2 = RG2_W'(head_q.rg) * RG2_W'(head_q.rg);
    square_d.step = head_q.step;
    square_d.max_sym = head_q.max_sym;
  end

  always_ff @(posedge clk) begin
    square_q <= square_d;
    node_q2  <= node_q1;
  end

  // stage 3, differences and key
  logic both;
  logic [DIFF_W-1:0] step8;
  logic [DIFF_W-1:0] sq_a;
  logic [DIFF_W-1:0] sq_b;
  logic [DIFF_W-1:0] diff_one;
  logic [DIFF_W-1:0] diff_lo_pair;
  logic [DIFF_W-1:0] diff_hi_pair;
  nks_side_t side_lo;
  nks_side_t side_hi;
  logic lo_first;
  sq_t key_e2;
  kids_t kids_d;
  kids_t kids_q;

  localparam nks_side_t SIDE_DEAD = '{live: 1'b0, sym: '0, e2: SQ_SAT, diff: SQ_SAT};
  localparam nks_side_t SIDE_PASS = '{live: 1'b1, sym: '0, e2: '0, diff: SQ_SAT};

  assign both = square_q.lo_any && square_q.hi_any;
  assign step8 = DIFF_W'({square_q.rg2, 3'b000});
  assign sq_a = DIFF_W'(square_q.sq_a);
  assign sq_b = DIFF_W'(square_q.sq_b);

  // f + g = 2rg between the two heads, so (f + 2rg)^2 - f^2 = f^2 - g^2 + 8rg^2
  assign diff_one = sq_b - sq_a;
  assign diff_lo_pair = sq_a + step8 - sq_b;
  assign diff_hi_pair = sq_b + step8 - sq_a;

  always_comb begin
    side_lo = SIDE_DEAD;
    side_hi = SIDE_DEAD;
    if (node_q2.live && square_q.pass) begin
      side_lo = SIDE_PASS;
    end else if (node_q2.live) begin
      if (square_q.lo_any) begin
        side_lo.live = 1'b1;
        side_lo.sym  = square_q.sym_lo;
        side_lo.e2   = clamp_sq(sq_a);
        side_lo.diff = clamp_sq(both ? diff_lo_pair : diff_one);
      end
      if (both) begin
        side_hi.live = 1'b1;
        side_hi.sym  = square_q.sym_hi;
        side_hi.e2   = clamp_sq(sq_b);
        side_hi.diff = clamp_sq(diff_hi_pair);
      end else if (square_q.hi_any) begin
        side_hi.live = 1'b1;
        side_hi.sym  = square_q.sym_hi;
        side_hi.e2   = clamp_sq(sq_a);
        side_hi.diff = clamp_sq(diff_one);
      end
    end
  end

  assign lo_first = node_q2.live && square_q.lo_first;
  assign key_e2   = lo_first ? side_lo.e2 : side_hi.e2;

  always_comb begin
    kids_d.key = metric_add(node_q2.metric, key_e2);
    kids_d.key_lo = lo_first;
    kids_d.lo = side_lo;
    kids_d.hi = side_hi;
    kids_d.step = square_q.step;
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
  default disable iff (!rst_n);

  logic in_context;
  logic in_next;
  logic out_next;
  logic [RANK_W-1:0] in_rank_prev;
  logic [RANK_W-1:0] out_rank_prev;
  metric_t out_key;

  assign in_context = tok_i.valid && !tok_i.err;
  assign in_next = node_i.valid && !node_i.first;
  assign out_next = kids_o.node.valid && !kids_o.node.first;
  assign in_rank_prev = node_i.rank - 1'b1;
  assign out_rank_prev = kids_o.node.rank - 1'b1;
  assign out_key = metric_add(kids_o.node.metric, kids_o.key_lo ? kids_o.lo.e2 : kids_o.hi.e2);

  // input stream
  a_tok_first :
  assert property (tok_i.valid == (node_i.valid && node_i.first));
  a_tok_spacing :
  assert property (tok_i.valid |-> !(|tok_valid_q[LAT_EXPAND-2:0]));
  a_first_rank :
  assert property (node_i.valid && node_i.first |-> node_i.rank == '0);
  a_slot_follows :
  assert property (in_next |-> $past(node_i.valid));
  a_slot_rank :
  assert property (in_next |-> in_rank_prev == $past(node_i.rank));

  // table slice against the slot
  a_row_active :
  assert property (in_context |-> grid_in.active == (ROW < 2 * int'(slot_i[tok_i.slot].layers)));
  a_row_mod :
  assert property (in_context && grid_in.active |-> grid_in.mod == slot_i[tok_i.slot].mods[ROW/2]);
  a_mod_range :
  assert property (in_context && grid_in.active |-> grid_in.mod >= 1 && grid_in.mod <= 4);

  // output stream
  a_out_tok_first :
  assert property (tok_o.valid == (kids_o.node.valid && kids_o.node.first));
  a_out_follows :
  assert property (out_next |-> $past(kids_o.node.valid));
  a_out_rank :
  assert property (out_next |-> out_rank_prev == $past(kids_o.node.rank));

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
  a_key_lo :
  assert property (kids_o.node.valid && kids_o.key_lo |-> kids_o.lo.live
      && (!kids_o.hi.live || kids_o.lo.e2 <= kids_o.hi.e2));
  a_key_hi :
  assert property (kids_o.node.valid && kids_o.node.live && !kids_o.key_lo |-> kids_o.hi.live
      && (!kids_o.lo.live || kids_o.hi.e2 < kids_o.lo.e2));
  a_key_metric :
  assert property (kids_o.node.valid && kids_o.node.live |-> kids_o.key == out_key);
  a_clamped :
  assert property (kids_o.node.valid |-> kids_o.lo.e2 <= SQ_SAT && kids_o.lo.diff <= SQ_SAT
      && kids_o.hi.e2 <= SQ_SAT && kids_o.hi.diff <= SQ_SAT);
`endif

endmodule
