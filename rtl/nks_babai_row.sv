module nks_babai_row
  import nks_pkg::*;
#(
    parameter nks_cfg_t CFG = NKS_CFG,
    parameter int ROW = 0,
    parameter type tab_t = nks_row_tab_t
) (
    input logic clk,
    input logic rst_n,

    input logic load_i,
    input logic err_i,
    input tab_t tab_i,

    input logic decide_i,
    input sval_t b_i,
    input sval_t next_sum_i,
    input sval_t next_carry_i,
    input sval_t fold_term_i,
    input logic fold_fix_i,
    output sym_t sym_o,
    output logic [2*NUM_ODD-1:0] hot_o,
    output sval_t next_o,
    output sval_t skip_term_o,
    output logic skip_fix_o,

    input  sval_t                        late_b_i,
    input  sym_t                         late_sym_i,
    output logic signed [       E_W-1:0] e_o,
    output rval_t       [MAX_LEVELS-1:0] col_o
);

  localparam int POINTS = 2 * NUM_ODD;
  localparam int MIDS = POINTS - 1;
  localparam int CENTRE = NUM_ODD - 1;
  localparam int MAG_W = SYM_W - 1;
  localparam int LOW_W = (S_W + 1) / 2;
  localparam int HIGH_W = S_W - LOW_W;

  typedef logic signed [E_W-1:0] err_t;

  typedef struct packed {
    logic active;
    logic [MOD_W-1:0] mod;
    logic [MIDS-1:0] below_bottom;
    logic [MIDS-1:0] below_top;
    mult_t [MIDS-1:0] mult;
    sub_t [NUM_ODD-1:0] sub;
    rval_t [MAX_LEVELS-1:0] col;
  } row_t;

  function automatic logic [1:0][S_W-1:0] csa(sval_t a, sval_t b, sval_t c, logic fix);
    logic [S_W-1:0] sum;
    logic [S_W-2:0] majority;
    sum = a ^ b ^ c;
    majority = (S_W - 1)'((a & b) | (a & c) | (b & c));
    return {majority, fix, sum};
  endfunction

  // r * mag for odd mag with at most three shifted terms
  function automatic sub_t odd_multiple(rval_t r, int mag);
    sub_t base;
    base = SUB_W'(r);
    case (mag)
      1: return base;
      3: return (base <<< 1) + base;
      5: return (base <<< 2) + base;
      7: return (base <<< 3) - base;
      9: return (base <<< 3) + base;
      11: return (base <<< 3) + (base <<< 1) + base;
      13: return (base <<< 3) + (base <<< 2) + base;
      default: return (base <<< 4) - base;
    endcase
  endfunction

  function automatic sval_t widen(sub_t value);
    return {{(S_W - SUB_W) {value[SUB_W-1]}}, value};
  endfunction

  // The upper half is added for both carries and chosen by the carry of the lower
  // half. Synthesis trades slack for area and otherwise builds a full-width ripple
  // adder here, which misses the clock in the large build.
  function automatic sval_t split_add(sval_t a, sval_t b);
    logic [LOW_W:0] low;
    logic [HIGH_W-1:0] high_plain;
    logic [HIGH_W-1:0] high_carried;
    low = {1'b0, a[LOW_W-1:0]} + {1'b0, b[LOW_W-1:0]};
    high_plain = a[S_W-1:LOW_W] + b[S_W-1:LOW_W];
    high_carried = a[S_W-1:LOW_W] + b[S_W-1:LOW_W] + HIGH_W'(1);
    return {low[LOW_W] ? high_carried : high_plain, low[LOW_W-1:0]};
  endfunction

  // table slice, latched the cycle before the decision
  row_t row_d;
  row_t row;

  always_comb begin
    int unsigned half;
    half = 1 << (tab_i.mod - 1);
    row_d.active = tab_i.active && !err_i;
    row_d.mod = tab_i.mod;
    for (int p = 0; p < MIDS; p++) begin
      row_d.below_bottom[p] = p < (POINTS / 2) - int'(half);
      row_d.below_top[p] = p < (POINTS / 2) - 1 + int'(half);
    end
    for (int k = 0; k < MIDS; k++) row_d.mult[k] = tab_i.mult[k];
    row_d.sub = tab_i.sub;
    row_d.col = tab_i.col;
  end

  always_ff @(posedge clk) begin
    if (load_i) row <= row_d;
  end

  assign col_o = row.col;

  // slicer against the exact midpoints r * 2u
  err_t b;
  logic [MIDS-1:0] above;
  logic [MIDS-1:0] step;
  logic [POINTS-1:0] hot;

  assign b = {b_i[S_W-1], b_i};

  // Negative midpoints are compared as ~b < m with a separate test for b + m == 0, so no
  // negated copy of the table is needed and the test stays one comparator deep.
  always_comb begin
    for (int p = 0; p < MIDS; p++) begin
      err_t midpoint;
      if (p > CENTRE) begin
        midpoint = err_t'(row.mult[2*p-MIDS]);
        above[p] = b > midpoint;
      end else if (p == CENTRE) begin
        above[p] = b > 0;
      end else begin
        midpoint = err_t'(row.mult[MIDS-2-2*p]);
        above[p] = (~b < midpoint) && ((b ^ midpoint) != ((b | midpoint) << 1));
      end
      step[p] = (above[p] || row.below_bottom[p]) && row.below_top[p];
    end
    for (int p = 0; p < POINTS; p++) begin
      hot[p] = row.active && (p == 0 || step[p-1]) && (p == MIDS || !step[p]);
    end
  end

  assign hot_o = hot;

  always_comb begin
    sym_o = '0;
    for (int p = 0; p < POINTS; p++) begin
      if (hot[p]) sym_o |= sym_t'(2 * p - MIDS);
    end
  end

  if (ROW > 0) begin : g_next
    // next row for every symbol, then one mux
    sval_t candidate[POINTS];
    sval_t zero;

    // A subtracted multiple is its complement plus one, and the one rides in a carry.
    // The row's own multiple is added first, so every net that feeds all sixteen
    // candidates comes straight from a register.
    always_comb begin
      logic [1:0][S_W-1:0] fold;
      for (int p = 0; p < POINTS; p++) begin
        logic [1:0][S_W-1:0] part;
        if (p > CENTRE) part = csa(next_sum_i, next_carry_i, ~widen(row.sub[p-NUM_ODD]), 1'b1);
        else part = csa(next_sum_i, next_carry_i, widen(row.sub[CENTRE-p]), 1'b0);
        part = csa(part[0], part[1], fold_term_i, fold_fix_i);
        candidate[p] = split_add(part[0], part[1]);
      end
      fold = csa(next_sum_i, next_carry_i, fold_term_i, fold_fix_i);
      zero = split_add(fold[0], fold[1]);
    end

    always_comb begin
      next_o = row.active ? '0 : zero;
      for (int p = 0; p < POINTS; p++) begin
        if (hot[p]) next_o |= candidate[p];
      end
    end

    // error of the decided symbol, the cycle after
    err_t late_b;
    logic [MAG_W-2:0] late_half;
    err_t late_point;

    assign late_b = {late_b_i[S_W-1], late_b_i};
    assign late_half = (MAG_W - 1)'((late_sym_i[SYM_W-1] ? -late_sym_i : late_sym_i) >> 1);
    assign late_point = err_t'(row.mult[2*late_half]);

    always_comb begin
      if (late_sym_i == '0) e_o = '0;
      else if (late_sym_i[SYM_W-1]) e_o = late_b + late_point;
      else e_o = late_b - late_point;
    end

  end else begin : g_last
    // last row: its error is chosen with the symbol to save a cycle on C
    err_t error[POINTS];

    always_comb begin
      for (int p = 0; p < POINTS; p++) begin
        if (p > CENTRE) error[p] = b - err_t'(row.mult[2*p-POINTS]);
        else error[p] = b + err_t'(row.mult[MIDS-1-2*p]);
      end
    end

    always_comb begin
      e_o = '0;
      for (int p = 0; p < POINTS; p++) begin
        if (hot[p]) e_o |= error[p];
      end
    end

    assign next_o = '0;

    logic unused;
    assign unused = ^{next_sum_i, next_carry_i, fold_term_i, fold_fix_i, late_b_i, late_sym_i, row.sub};
  end

  // The term of the row two below is selected here, in the cycle of the decision, so
  // that the next cycle folds it in from a register and no select precedes its adders.
  // Its multiples are formed from the latched entry while the slicer compares, which
  // keeps their adders off the table read.
  if (ROW >= 2) begin : g_skip
    sub_t skip[NUM_ODD];

    always_comb begin
      for (int t = 0; t < NUM_ODD; t++) skip[t] = odd_multiple(row.col[ROW-2], 2 * t + 1);
    end

    always_comb begin
      skip_term_o = '0;
      for (int p = 0; p < POINTS; p++) begin
        sval_t option;
        option = p > CENTRE ? ~widen(skip[p-NUM_ODD]) : widen(skip[CENTRE-p]);
        if (hot[p]) skip_term_o |= option;
      end
      skip_fix_o = |hot[POINTS-1:NUM_ODD];
    end
  end else begin : g_no_skip
    assign skip_term_o = '0;
    assign skip_fix_o  = 1'b0;
  end

  logic unused_tab;
  assign unused_tab = ^{tab_i.step, tab_i.mult[NUM_MULT-1], tab_i.coef};

`ifndef SYNTHESIS
  if (ROW < 0 || ROW >= CFG.levels) begin : g_row_check
    $error("nks_babai_row: ROW %0d outside the build", ROW);
  end

  default clocking cb @(posedge clk);
  endclocking

  // checks start at the first edge after reset, since the clock may stand still through it
  logic checks_on_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) checks_on_q <= 1'b0;
    else checks_on_q <= 1'b1;
  end

  logic in_reset;
  assign in_reset = !rst_n || !checks_on_q;
  default disable iff (in_reset);

  logic [MAG_W-1:0] mag;
  assign mag = sym_o[SYM_W-1] ? MAG_W'(-sym_o) : MAG_W'(sym_o);

  a_mod_range :
  assert property (decide_i && row.active |-> row.mod >= 1 && row.mod <= 4);
  a_one_point :
  assert property (decide_i && row.active |-> $onehot(hot));
  a_sym_range :
  assert property (decide_i |->
      (row.active ? sym_o[0] && int'(mag) < (1 << row.mod) : sym_o == '0));

  // nearest point by the exact residual, a value on a midpoint taking the lower symbol
  longint value;
  longint diag;
  longint symbol;
  longint outer;

  assign value  = longint'(b);
  assign diag   = longint'(row.mult[0]);
  assign symbol = longint'(sym_o);
  assign outer  = (longint'(1) << row.mod) - 1;

  a_nearest :
  assert property (decide_i && row.active |->
      (symbol == -outer || value > diag * (symbol - 1))
      && (symbol == outer || value <= diag * (symbol + 1)));

  a_diag_raised :
  assert property (decide_i && row.active |-> row.mult[0] >= mult_t'(DIAG_MIN));
`endif

endmodule
