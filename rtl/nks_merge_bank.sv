module nks_merge_bank #(
    parameter nks_pkg::nks_cfg_t CFG = nks_pkg::NKS_CFG,
    parameter int ROW = 0,
    parameter int FILL = CFG.k_max,
    parameter type kids_t = nks_pkg::nks_kids_t,
    parameter type node_t = nks_pkg::nks_node_t,
    parameter type tok_t = nks_pkg::nks_tok_t
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        fill_valid_i,
    input  logic  [nks_pkg::RANK_W-1:0] fill_rank_i,
    input  logic                        fill_last_i,
    input  kids_t                       fill_kids_i,
    input  logic                        tok_valid_i,
    input  tok_t                        tok_i,
    output logic                        retire_o,
    output node_t                       node_o,
    output tok_t                        tok_o
);

  import nks_pkg::*;

  localparam int INDEX_W = (FILL > 1) ? $clog2(FILL) : 1;
  localparam logic [RANK_W-1:0] LAST_SLOT = RANK_W'(CFG.k_max - 1);

  // The payload keeps the symbols of the rows above this one and the values
  // of the rows below it, the only fields that cancel, the next levels and
  // the LLR unit read. An empty group keeps one constant element.
  localparam int DONE = int'(CFG.levels) - 1 - ROW;
  localparam int AHEAD = ROW;
  localparam int DONE_N = (DONE > 0) ? DONE : 1;
  localparam int AHEAD_N = (AHEAD > 0) ? AHEAD : 1;

  typedef logic [INDEX_W-1:0] index_t;
  typedef nks_side_t side_t;

  typedef struct packed {
    sym_t [DONE_N-1:0] sym;
    sval_t [AHEAD_N-1:0] s;
  } payload_t;

  typedef struct packed {
    logic dead;
    metric_t metric;
    logic [RANK_W-1:0] rank;
  } key_t;

  // enumeration state of one parent; in saturated order lo.live marks the
  // lower segment, lo.sym its end and hi.sym the start of the upper one
  typedef struct packed {
    logic sat;
    logic next_live;
    metric_t next_metric;
    sym_t next_sym;
    sym_t sym;
    side_t lo;
    side_t hi;
  } walk_t;

  typedef struct packed {
    logic live;
    sym_t sym;
    logic lower;
  } count_t;

  typedef enum logic [1:0] {
    BANK_IDLE,
    BANK_FILL,
    BANK_READY,
    BANK_RETIRE
  } bank_state_e;

  // A child is saturated once its metric is METRIC_MAX, which starts 64 below
  // WIDE_SAT, so the test is on the metric and not on the clamp.
  function automatic logic saturated(wide_t w);
    return wide_metric(w) == METRIC_MAX;
  endfunction

  // symbol and liveness of a side one child further on
  function automatic side_t side_hop(side_t side, sym_t limit, logic upward);
    side_t next;
    next = side;
    next.live = side.live && (side.sym != limit);
    next.sym = upward ? side.sym + sym_t'(2) : side.sym - sym_t'(2);
    return next;
  endfunction

  // one hop along a stored side
  function automatic side_t side_next(side_t side, wide_t step, sym_t limit, logic upward);
    side_t next;
    next = side_hop(side, limit, upward);
    next.w = wide_add(side.w, side.diff);
    next.diff = wide_add(side.diff, step);
    return next;
  endfunction

  // saturated order: lower segment from its edge up, then upper segment up
  function automatic count_t count_up(sym_t sym, logic lower, sym_t lower_end, logic upper_live,
                                      sym_t upper_start, sym_t max_sym);
    count_t count;
    count.live  = 1'b1;
    count.sym   = sym + sym_t'(2);
    count.lower = lower;
    if (lower && sym == lower_end) begin
      count.live  = upper_live;
      count.sym   = upper_start;
      count.lower = 1'b0;
    end else if (!lower && sym == max_sym) begin
      count.live = 1'b0;
    end
    return count;
  endfunction

  function automatic logic pick_lower(logic lo_live, wide_t lo_w, logic hi_live, wide_t hi_w);
    return lo_live && (!hi_live || lo_w <= hi_w);
  endfunction

  function automatic logic all_saturated(logic lo_live, wide_t lo_w, logic hi_live, wide_t hi_w);
    return (!lo_live || saturated(lo_w)) && (!hi_live || saturated(hi_w));
  endfunction

  // The first child goes to the frontier and the second is taken from expand
  // with its metric, so only symbols are worked out here. The sides are left
  // at the third child, whose sums expand has formed.
  function automatic walk_t walk_start(logic live, metric_t key, logic key_lo, metric_t second,
                                       logic second_lo, side_t lo, side_t hi, sym_t max_sym);
    walk_t walk;
    side_t lo0, lo1, lo2, hi0, hi1, hi2;
    side_t lo_rest, hi_rest, lo_after, hi_after;
    count_t count;
    lo0 = lo;
    hi0 = hi;
    lo1 = side_hop(lo0, -max_sym, 1'b0);
    lo2 = side_hop(lo1, -max_sym, 1'b0);
    hi1 = side_hop(hi0, max_sym, 1'b1);
    hi2 = side_hop(hi1, max_sym, 1'b1);

    if (key_lo) begin
      walk.sym = lo0.sym;
      lo_rest  = lo1;
      hi_rest  = hi0;
      lo_after = lo2;
      hi_after = hi1;
    end else begin
      walk.sym = hi0.sym;
      lo_rest  = lo0;
      hi_rest  = hi1;
      lo_after = lo1;
      hi_after = hi2;
    end

    walk.sat = 1'b0;
    walk.next_live = lo_rest.live || hi_rest.live;
    walk.next_metric = second;
    walk.next_sym = '0;
    walk.lo = second_lo ? lo_after : lo_rest;
    walk.hi = second_lo ? hi_rest : hi_after;
    walk.lo.w = lo.w;
    walk.lo.diff = lo.diff;
    walk.hi.w = hi.w;
    walk.hi.diff = hi.diff;

    // Every child from the first or the second on is saturated. The walk then
    // counts symbols, and the sums are never read again.
    if (key == METRIC_MAX) begin
      walk.sat = 1'b1;
      walk.sym = lo0.live ? -max_sym : hi0.sym;
      count = count_up(walk.sym, lo0.live, lo0.sym, hi0.live, hi0.sym, max_sym);
      walk.next_live = count.live;
      walk.next_sym = count.sym;
      walk.lo.live = count.lower;
      walk.lo.sym = lo0.sym;
      walk.hi.live = hi0.live;
      walk.hi.sym = hi0.sym;
    end else if (walk.next_live && second == METRIC_MAX) begin
      walk.sat = 1'b1;
      walk.next_sym = lo_rest.live ? -max_sym : hi_rest.sym;
      walk.lo.live = lo_rest.live;
      walk.lo.sym = lo_rest.sym;
      walk.hi.live = hi_rest.live;
      walk.hi.sym = hi_rest.sym;
    end else if (walk.next_live) begin
      walk.next_sym = second_lo ? lo_rest.sym : hi_rest.sym;
    end

    // an empty slot must never come back from the tail
    if (!live) begin
      walk.sat = 1'b0;
      walk.next_live = 1'b0;
      walk.next_metric = METRIC_MAX;
    end
    return walk;
  endfunction

  function automatic payload_t payload_trim(sym_t [MAX_LEVELS-1:0] sym, sval_t [MAX_LEVELS-1:0] s);
    payload_t payload;
    payload = '0;
    for (int k = 0; k < DONE; k++) payload.sym[k] = sym[ROW+1+k];
    for (int i = 0; i < AHEAD; i++) payload.s[i] = s[i];
    return payload;
  endfunction

  function automatic node_t payload_node(payload_t payload);
    node_t node;
    node = '0;
    for (int k = 0; k < DONE; k++) node.sym[ROW+1+k] = payload.sym[k];
    for (int i = 0; i < AHEAD; i++) node.s[i] = payload.s[i];
    return node;
  endfunction

  // the precomputed child enters the frontier and the one after it is chosen
  function automatic walk_t walk_step(walk_t walk, wide_t step, sym_t max_sym);
    walk_t  next;
    count_t count;
    next = walk;
    next.sym = walk.next_sym;
    if (!walk.next_live) begin
      next.next_live = 1'b0;
    end else if (walk.sat) begin
      count =
          count_up(walk.next_sym, walk.lo.live, walk.lo.sym, walk.hi.live, walk.hi.sym, max_sym);
      next.next_live = count.live;
      next.next_sym = count.sym;
      next.lo.live = count.lower;
    end else if (!walk.lo.live && !walk.hi.live) begin
      next.next_live = 1'b0;
    end else if (all_saturated(walk.lo.live, walk.lo.w, walk.hi.live, walk.hi.w)) begin
      next.sat = 1'b1;
      next.next_metric = METRIC_MAX;
      next.next_sym = walk.lo.live ? -max_sym : walk.hi.sym;
    end else if (pick_lower(walk.lo.live, walk.lo.w, walk.hi.live, walk.hi.w)) begin
      next.next_metric = wide_metric(walk.lo.w);
      next.next_sym = walk.lo.sym;
      next.lo = side_next(walk.lo, step, -max_sym, 1'b0);
    end else begin
      next.next_metric = wide_metric(walk.hi.w);
      next.next_sym = walk.hi.sym;
      next.hi = side_next(walk.hi, step, max_sym, 1'b1);
    end
    if (!next.next_live) next.next_metric = METRIC_MAX;
    return next;
  endfunction

  // control
  bank_state_e state_q;
  logic [RANK_W-1:0] slot_q;
  logic held_q;
  tok_t tok_q;
  logic [FILL-1:0] occupied_q;

  // frontier and state file
  key_t entry_q[FILL];
  key_t entry_d[FILL];
  walk_t walk_q[FILL];
  payload_t payload_q[FILL];

  // the row's step and size are the same for every parent of a vector
  wide_t step_q;
  sym_t max_sym_q;

  logic fill_valid;
  logic [RANK_W-1:0] fill_rank;
  logic fill_last;
  kids_t fill_kids;
  logic retiring;
  logic filling;
  logic full;
  logic token;
  logic retire_last;
  index_t fill_index;
  index_t head_index;
  walk_t walk_head;
  walk_t walk_fill;
  walk_t walk_next;
  payload_t payload_head;
  key_t retire_key;
  key_t fill_key;
  logic [FILL-1:0] retire_smaller;
  logic [FILL-1:0] fill_smaller;
  logic [FILL-1:0] fill_before;
  logic [FILL-1:0] occupied;

  if (FILL == 1) begin : g_staged
    // The root waits outside the frontier until its token arrives, because
    // the bank may still be retiring the vector before it.
    logic  staged_q;
    kids_t staged_kids_q;

    assign fill_valid = staged_q && (held_q || tok_valid_i) && !retiring;
    assign fill_rank  = '0;
    assign fill_last  = 1'b1;
    assign fill_kids  = staged_kids_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) staged_q <= 1'b0;
      else if (fill_valid_i) staged_q <= 1'b1;
      else if (fill_valid) staged_q <= 1'b0;
    end

    always_ff @(posedge clk) begin
      if (fill_valid_i) staged_kids_q <= fill_kids_i;
    end

`ifndef SYNTHESIS
    a_staged_free :
    assert property (@(posedge clk) disable iff (!rst_n || !nks_merge_bank.checks_on_q)
      fill_valid_i |-> !staged_q)
    else $error("root arrived before the previous root of its bank entered");
    a_single_slot :
    assert property (@(posedge clk) disable iff (!rst_n || !nks_merge_bank.checks_on_q)
      fill_valid_i |-> fill_rank_i == '0 && fill_last_i)
    else $error("more than one parent at the root level");
`endif
  end else begin : g_direct
    assign fill_valid = fill_valid_i;
    assign fill_rank  = fill_rank_i;
    assign fill_last  = fill_last_i;
    assign fill_kids  = fill_kids_i;
  end

  assign retiring = (state_q == BANK_RETIRE);
  assign filling = fill_valid;
  assign full = (state_q == BANK_READY) || (fill_valid && fill_last);
  assign token = held_q || tok_valid_i;
  assign retire_last = retiring && (slot_q == LAST_SLOT);
  assign fill_index = (FILL > 1) ? index_t'(fill_rank) : '0;
  assign head_index = (FILL > 1) ? index_t'(entry_q[0].rank) : '0;

  // The head's own state is kept in a register beside the state file, so the
  // retire loop reads no 16:1 mux. The next head is the second entry, read
  // here one cycle early, or the head itself re-entering.
  if (FILL > 1) begin : g_read
    walk_t  head_q;
    walk_t  head_d;
    walk_t  second;
    index_t second_index;
    logic   second_wins;

    assign payload_head = payload_q[head_index];
    assign second_index = index_t'(entry_q[1].rank);
    assign second = walk_q[second_index];

    assign second_wins = retire_smaller[1];

    always_comb begin
      head_d = head_q;
      if (retiring) begin
        head_d = second_wins ? second : walk_next;
      end else if (filling && !fill_before[0]) begin
        head_d = walk_fill;
      end
    end

    always_ff @(posedge clk) begin
      head_q <= head_d;
    end

    assign walk_head = head_q;
  end else begin : g_read_single
    assign payload_head = payload_q[0];
    assign walk_head = walk_q[0];
  end

  // sequencing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= BANK_IDLE;
      slot_q <= '0;
      held_q <= 1'b0;
      occupied_q <= '0;
    end else begin
      if (retiring) begin
        slot_q <= slot_q + 1'b1;
        if (retire_last) state_q <= BANK_IDLE;
      end else if (full && token) begin
        state_q <= BANK_RETIRE;
        slot_q  <= '0;
      end else if (filling) begin
        state_q <= fill_last ? BANK_READY : BANK_FILL;
      end

      if (tok_valid_i) held_q <= 1'b1;
      else if (retire_last) held_q <= 1'b0;

      if (filling) occupied_q <= FILL'({occupied, 1'b1});
    end
  end

  always_ff @(posedge clk) begin
    if (tok_valid_i) tok_q <= tok_i;
  end

  // key compare
  // Retire and fill have a comparator per entry each, both fed from
  // registers, so the bank state's fan-out tree stays off the compare and
  // only steers the insert.
  always_comb begin
    retire_key.dead = !walk_head.next_live;
    retire_key.metric = walk_head.next_metric;
    retire_key.rank = entry_q[0].rank;
    fill_key.dead = !fill_kids.node.live;
    fill_key.metric = fill_kids.key;
    fill_key.rank = fill_rank;
    occupied = (fill_rank == '0) ? '0 : occupied_q;
    for (int i = 0; i < FILL; i++) begin
      retire_smaller[i] = (entry_q[i] < retire_key);
      fill_smaller[i] = (entry_q[i] < fill_key);
      fill_before[i] = occupied[i] && fill_smaller[i];
    end
  end

  // insert: retire drops the head and shifts down, fill shifts up
  for (genvar i = 0; i < FILL; i++) begin : g_entry
    logic next_before;
    logic prev_before;
    key_t next_entry;
    key_t prev_entry;

    if (i + 1 < FILL) begin : g_next
      assign next_before = retire_smaller[i+1];
      assign next_entry  = entry_q[i+1];
    end else begin : g_last
      assign next_before = 1'b0;
      assign next_entry  = entry_q[i];
    end

    if (i > 0) begin : g_prev
      assign prev_before = fill_before[i-1];
      assign prev_entry  = entry_q[i-1];
    end else begin : g_first
      assign prev_before = 1'b1;
      assign prev_entry  = entry_q[i];
    end

    always_comb begin
      entry_d[i] = entry_q[i];
      if (retiring) begin
        if (next_before) entry_d[i] = next_entry;
        else if (i == 0 || retire_smaller[i]) entry_d[i] = retire_key;
      end else if (filling && !fill_before[i]) begin
        entry_d[i] = prev_before ? fill_key : prev_entry;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < FILL; i++) entry_q[i] <= entry_d[i];
  end

  // state file, written by parent rank
  assign walk_fill = walk_start(
      fill_kids.node.live,
      fill_kids.key,
      fill_kids.key_lo,
      fill_kids.second,
      fill_kids.second_lo,
      fill_kids.lo,
      fill_kids.hi,
      fill_kids.max_sym
  );
  assign walk_next = walk_step(walk_head, step_q, max_sym_q);

  always_ff @(posedge clk) begin
    if (filling) begin
      walk_q[fill_index] <= walk_fill;
      step_q <= fill_kids.step;
      max_sym_q <= fill_kids.max_sym;
      payload_q[fill_index] <= payload_trim(fill_kids.node.sym, fill_kids.node.s);
    end else if (retiring) begin
      walk_q[head_index] <= walk_next;
    end
  end

  // survivor
  always_comb begin
    node_o = payload_node(payload_head);
    node_o.valid = retiring;
    node_o.first = retiring && (slot_q == '0);
    node_o.live = retiring && !entry_q[0].dead && !tok_q.err &&
        ({1'b0, slot_q} < tok_q.k) && (entry_q[0].metric <= tok_q.thr[ROW]);
    node_o.rank = slot_q;
    node_o.metric = entry_q[0].metric;
    node_o.sym[ROW] = walk_head.sym;
    tok_o = tok_q;
    tok_o.valid = retiring && (slot_q == '0);
  end

  assign retire_o = retiring;

`ifndef SYNTHESIS
  // checks start at the first edge after reset, since the clock may stand still through it
  // look-back properties sample the flag in the body too, as disable iff sees it set at that edge
  logic checks_on_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) checks_on_q <= 1'b0;
    else checks_on_q <= 1'b1;
  end

  logic sorted;
  logic [METRIC_W:0] head_order;
  assign head_order = {entry_q[0].dead, entry_q[0].metric};
  always_comb begin
    sorted = 1'b1;
    for (int i = 0; i + 1 < FILL; i++) begin
      if (!(entry_q[i] < entry_q[i+1])) sorted = 1'b0;
    end
  end

  a_fill_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    fill_valid |-> (state_q == BANK_IDLE && fill_rank == '0) ||
                   (state_q == BANK_FILL && fill_rank != '0))
  else $error("fill into a busy bank");

  a_fill_rank :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    fill_valid && fill_rank != '0 |-> occupied_q == FILL'((1 << fill_rank) - 1))
  else $error("fill slot out of order");

  a_burst_row :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    fill_valid && fill_rank != '0 |-> fill_kids.step == step_q && fill_kids.max_sym == max_sym_q)
  else $error("row step or size changed within a vector");

  a_empty_key :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    fill_valid && !fill_kids.node.live |-> fill_kids.key == METRIC_MAX)
  else $error("metric given for an empty slot");

  a_second_after_key :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    fill_valid && fill_kids.node.live |-> fill_kids.second >= fill_kids.key)
  else $error("second child of a parent below its first");

  a_second_absent :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    fill_valid && fill_kids.node.live && fill_kids.key != METRIC_MAX && !walk_fill.next_live |->
        fill_kids.second == METRIC_MAX)
  else $error("metric given for a second child that does not exist");

  a_token_free :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) tok_valid_i |-> !held_q)
  else $error("token while the bank holds one");

  a_retire_full :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) retiring |-> &occupied_q)
  else $error("retire from a partly filled bank");

  a_sorted :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) retiring |-> sorted)
  else $error("frontier out of order");

  a_key_grows :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    retiring && !entry_q[0].dead && walk_head.next_live |->
        walk_head.next_metric >= entry_q[0].metric)
  else $error("next child of a parent below its last");

  a_sides_clamped :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    retiring |-> walk_head.lo.w <= WIDE_SAT && walk_head.lo.diff <= WIDE_SAT &&
        walk_head.hi.w <= WIDE_SAT && walk_head.hi.diff <= WIDE_SAT && step_q <= WIDE_SAT)
  else $error("side sum above the saturation point");

  a_head_grows :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    checks_on_q && retiring && slot_q != '0 |-> head_order >= $past(
      head_order
  ))
  else $error("frontier head decreased");
`endif

endmodule
