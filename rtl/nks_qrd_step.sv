module nks_qrd_step
  import nks_qrd_pkg::*;
#(
    parameter int  POSITION = 0,
    parameter type rec_t    = nks_qrd_rec_t
) (
    input logic clk,
    input logic rst_n,

    input logic start_i,
    input rec_t rec_i,

    output logic done_o,
    output rec_t rec_o,
    output logic busy_o
);

  localparam int ROWS = EXT_ROWS;
  localparam int ROW_W = $clog2(ROWS);
  localparam int COL_W = $clog2(LAYERS);
  localparam int ANT_IDX_W = $clog2(ANTENNAS);
  localparam int LANES = LAYERS - 1 - POSITION;
  localparam int LANE_SLOTS = (LANES > 0) ? LANES : 1;

  // pipeline depths of the pivot products, the lane products and the squares
  localparam int PIVOT_STAGES = 3;
  localparam int LANE_STAGES = 3;
  localparam int SQUARE_STAGES = 3;

  // schedule, in cycles after start_i
  localparam int SELECT_TICK = 1;
  localparam int DOT_FIRST = 2;
  localparam int INV_TICK = DOT_FIRST + RSQ_LATENCY;
  localparam int COEF_TICK = INV_TICK + 1;
  localparam int Q_FIRST = COEF_TICK;
  localparam int LAST_NORM_TICK = Q_FIRST + ROWS - 1 + PIVOT_STAGES + LANE_STAGES + SQUARE_STAGES;
  localparam int COPY_TICK = LAST_NORM_TICK + 1;
  localparam int STEP_LATENCY = COPY_TICK + 1;
  localparam int TICK_W = $clog2(WINDOW + 1);

  // product widths: components below 2^18, lane coefficients up to rnd(g, E)
  localparam int VAL_W = CW - 1;
  localparam int LOW_W = 10;
  localparam int ACC_W = NW + 2;
  localparam int PIVOT_PROD_W = VAL_W + RSQ_W + 1;
  localparam int PIVOT_RND_W = RW + 1;
  localparam int Y_LOW_W = RSQ_W / 2;
  localparam int SHIFT_W = 6;
  localparam int SQUARE_W = 2 * VAL_W;

  typedef logic signed [VAL_W-1:0] val_t;
  typedef logic signed [GW-1:0] coef_t;
  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [PIVOT_PROD_W-1:0] pivot_prod_t;
  typedef logic [TICK_W-1:0] tick_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [COL_W-1:0] col_t;
  typedef nks_qrd_cplx_t [ROWS-1:0] comps_t;

  typedef enum logic [1:0] {
    LANE_IDLE,
    LANE_DOT,
    LANE_COEF,
    LANE_UPDATE
  } lane_mode_e;

  typedef enum logic [1:0] {
    PIVOT_IDLE,
    PIVOT_DIAG,
    PIVOT_Q
  } pivot_mode_e;

  localparam acc_t ROUND_HALF = acc_t'(1) <<< (QF - 1);
  localparam logic [SHIFT_W-1:0] DIAG_SHIFT_BASE = SHIFT_W'(34);

  // rnd(value, shift) for shift >= 1: shift one bit short, then add the last bit out
  function automatic logic signed [PIVOT_RND_W-1:0] pivot_round(pivot_prod_t value, logic [SHIFT_W-1:0] shift);
    logic signed [PIVOT_RND_W:0] scaled;
    scaled = (PIVOT_RND_W + 1)'(value >>> (shift - 1'b1));
    return scaled[PIVOT_RND_W:1] + PIVOT_RND_W'(scaled[0]);
  endfunction

  function automatic coef_t dot_round(acc_t value, logic [EXP_W-1:0] shift);
    logic signed [GW:0] scaled;
    scaled = (GW + 1)'(value >>> (shift - 1'b1));
    return scaled[GW:1] + GW'(scaled[0]);
  endfunction

  // control
  tick_t tick_q;
  logic busy_q;
  logic done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_q <= '0;
      busy_q <= 1'b0;
      done_q <= 1'b0;
    end else begin
      done_q <= busy_q && tick_q == tick_t'(COPY_TICK);
      if (start_i) begin
        tick_q <= tick_t'(1);
        busy_q <= 1'b1;
      end else if (busy_q) begin
        tick_q <= tick_q + 1'b1;
        if (tick_q == tick_t'(COPY_TICK)) busy_q <= 1'b0;
      end
    end
  end

  assign done_o = done_q;
  assign busy_o = busy_q || done_q;

  logic at_select;
  logic at_inv;
  logic at_coef;
  logic at_copy;
  logic dot_issue;
  logic q_issue;
  row_t dot_row;
  row_t q_row;

  assign at_select = busy_q && tick_q == tick_t'(SELECT_TICK);
  assign at_inv = busy_q && tick_q == tick_t'(INV_TICK);
  assign at_coef = busy_q && tick_q == tick_t'(COEF_TICK);
  assign at_copy = busy_q && tick_q == tick_t'(COPY_TICK);
  assign dot_issue = busy_q && tick_q >= tick_t'(DOT_FIRST) && tick_q < tick_t'(DOT_FIRST + ROWS);
  assign q_issue = busy_q && tick_q >= tick_t'(Q_FIRST) && tick_q < tick_t'(Q_FIRST + ROWS);
  assign dot_row = row_t'(tick_q - tick_t'(DOT_FIRST));
  assign q_row = row_t'(tick_q - tick_t'(Q_FIRST));

  // input copy, updated in place
  rec_t rec_in;
  rec_t rec_start;

  // Positions from this one on are cleared, which is what the earlier units
  // deliver, so that their rows never take flip-flops.
  always_comb begin
    rec_start = rec_i;
    for (int k = POSITION; k < LAYERS; k++) begin
      rec_start.order[k] = '0;
      rec_start.deficient[k] = 1'b0;
      rec_start.rows[k] = '0;
      rec_start.qrows[k] = '0;
    end
  end

  // pivot and lane assignment
  logic [LAYERS-1:0] pivot_hot;
  col_t pivot_d;
  logic [NW-1:0] pivot_norm_d;
  logic [LAYERS-1:0] others;
  col_t lane_col_d[LANE_SLOTS];
  logic [LANE_SLOTS-1:0] lane_on_d;

  always_comb begin
    for (int c = 0; c < LAYERS; c++) begin
      pivot_hot[c] = rec_in.remaining[c];
      for (int d = 0; d < LAYERS; d++) begin
        if (d != c && rec_in.remaining[d]) begin
          if (!rec_in.desc.sort) pivot_hot[c] &= d > c;
          else if (d < c) pivot_hot[c] &= rec_in.cols[c].norm < rec_in.cols[d].norm;
          else pivot_hot[c] &= rec_in.cols[c].norm <= rec_in.cols[d].norm;
        end
      end
    end
    pivot_d = '0;
    pivot_norm_d = '0;
    for (int c = 0; c < LAYERS; c++) begin
      if (pivot_hot[c]) begin
        pivot_d = col_t'(c);
        pivot_norm_d = rec_in.cols[c].norm;
      end
    end
  end

  always_comb begin
    int count;
    others = rec_in.remaining & ~pivot_hot;
    count = 0;
    lane_on_d = '0;
    for (int l = 0; l < LANE_SLOTS; l++) lane_col_d[l] = '0;
    for (int c = 0; c < LAYERS; c++) begin
      if (others[c]) begin
        for (int l = 0; l < LANES; l++) begin
          if (count == l) begin
            lane_col_d[l] = col_t'(c);
            lane_on_d[l]  = 1'b1;
          end
        end
        count++;
      end
    end
  end

  col_t pivot_q;
  logic [NW-1:0] pivot_norm_q;
  col_t lane_col_q[LANE_SLOTS];
  logic [LANE_SLOTS-1:0] lane_on_q;
  logic active_q;
  logic deficient_q;
  logic working;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pivot_q <= '0;
      lane_on_q <= '0;
      active_q <= 1'b0;
      deficient_q <= 1'b0;
      for (int l = 0; l < LANE_SLOTS; l++) lane_col_q[l] <= '0;
    end else if (at_select) begin
      pivot_q <= pivot_d;
      lane_on_q <= lane_on_d;
      active_q <= !rec_in.desc.fault && int'(rec_in.desc.layers) > POSITION;
      deficient_q <= pivot_norm_d < NORM_FLOOR;
      for (int l = 0; l < LANE_SLOTS; l++) lane_col_q[l] <= lane_col_d[l];
    end
  end

  always_ff @(posedge clk) begin
    if (at_select) pivot_norm_q <= pivot_norm_d;
  end

  // a faulty context, a position without a layer and a deficient pivot compute nothing
  assign working = active_q && !deficient_q;

  // inverse square root of the pivot norm
  logic rsq_valid;
  logic [MANT_W-1:0] rsq_mant;
  logic [EXP_W-1:0] rsq_exp;
  logic [RSQ_W-1:0] rsq_y;

  nks_qrd_rsqrt u_rsqrt (
      .clk(clk),
      .rst_n(rst_n),
      .valid_i(working && busy_q && tick_q == tick_t'(DOT_FIRST)),
      .x_i(pivot_norm_q),
      .valid_o(rsq_valid),
      .mant_o(rsq_mant),
      .exp_o(rsq_exp),
      .y_o(rsq_y)
  );

  // row reads, the pivot apart from the lanes
  row_t lane_row;
  row_t pivot_row;
  nks_qrd_cplx_t [LAYERS-1:0] column_row;
  nks_qrd_cplx_t pivot_data;
  lane_mode_e mode_b_q;
  row_t row_b_q;

  assign lane_row  = (mode_b_q == LANE_UPDATE) ? row_b_q : dot_row;
  assign pivot_row = dot_issue ? dot_row : q_row;

  // Row counters never pass the last row, and the reads say so, so that the
  // unused counter codes select a defined row.
  function automatic nks_qrd_cplx_t row_of(comps_t comps, row_t row);
    row_of = comps[0];
    for (int i = 1; i < ROWS; i++) begin
      if (row == row_t'(i)) row_of = comps[i];
    end
  endfunction

  always_comb begin
    for (int c = 0; c < LAYERS; c++) column_row[c] = row_of(rec_in.cols[c].comp, lane_row);
    pivot_data = row_of(rec_in.cols[pivot_q].comp, pivot_row);
  end

  // pivot products: q_i = rnd(h_p,i * Y, E), and the diagonal rnd(M * Y, 34 - E) ahead of them
  pivot_mode_e pivot_mode_a_q;
  pivot_mode_e pivot_mode_b_q;
  pivot_mode_e pivot_mode_c_q;
  row_t pivot_row_a_q;
  row_t pivot_row_b_q;
  row_t pivot_row_c_q;
  logic [SHIFT_W-1:0] pivot_shift_a_q;
  logic [SHIFT_W-1:0] pivot_shift_b_q;
  logic [SHIFT_W-1:0] pivot_shift_c_q;
  val_t pivot_re_q;
  val_t pivot_im_q;
  logic signed [VAL_W+Y_LOW_W:0] pivot_part_q[2][2];
  pivot_prod_t pivot_prod_q[2];
  logic signed [PIVOT_RND_W-1:0] q_re;
  logic signed [PIVOT_RND_W-1:0] q_im;
  nks_qrd_qcplx_t q_value;
  logic [RW-2:0] diag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pivot_mode_a_q <= PIVOT_IDLE;
      pivot_mode_b_q <= PIVOT_IDLE;
      pivot_mode_c_q <= PIVOT_IDLE;
    end else begin
      if (working && at_inv) pivot_mode_a_q <= PIVOT_DIAG;
      else if (working && q_issue) pivot_mode_a_q <= PIVOT_Q;
      else pivot_mode_a_q <= PIVOT_IDLE;
      pivot_mode_b_q <= pivot_mode_a_q;
      pivot_mode_c_q <= pivot_mode_b_q;
    end
  end

  always_ff @(posedge clk) begin
    if (working && at_inv) begin
      pivot_re_q <= val_t'({1'b0, rsq_mant});
      pivot_im_q <= '0;
      pivot_shift_a_q <= DIAG_SHIFT_BASE - SHIFT_W'(rsq_exp);
    end else if (working && q_issue) begin
      pivot_re_q <= val_t'(pivot_data.re);
      pivot_im_q <= val_t'(pivot_data.im);
      pivot_shift_a_q <= SHIFT_W'(rsq_exp);
      pivot_row_a_q <= q_row;
    end

    if (pivot_mode_a_q != PIVOT_IDLE) begin
      pivot_part_q[0][0] <= pivot_re_q * $signed({1'b0, rsq_y[Y_LOW_W-1:0]});
      pivot_part_q[0][1] <= pivot_re_q * $signed({1'b0, rsq_y[RSQ_W-1:Y_LOW_W]});
      pivot_part_q[1][0] <= pivot_im_q * $signed({1'b0, rsq_y[Y_LOW_W-1:0]});
      pivot_part_q[1][1] <= pivot_im_q * $signed({1'b0, rsq_y[RSQ_W-1:Y_LOW_W]});
      pivot_shift_b_q <= pivot_shift_a_q;
      pivot_row_b_q <= pivot_row_a_q;
    end

    if (pivot_mode_b_q != PIVOT_IDLE) begin
      for (int part = 0; part < 2; part++) begin
        pivot_prod_q[part] <= PIVOT_PROD_W'(pivot_part_q[part][0])
            + (PIVOT_PROD_W'(pivot_part_q[part][1]) <<< Y_LOW_W);
      end
      pivot_shift_c_q <= pivot_shift_b_q;
      pivot_row_c_q <= pivot_row_b_q;
    end

    if (pivot_mode_c_q == PIVOT_DIAG) diag_q <= (RW - 1)'(q_re);
  end

  assign q_re = pivot_round(pivot_prod_q[0], pivot_shift_c_q);
  assign q_im = pivot_round(pivot_prod_q[1], pivot_shift_c_q);
  assign q_value.re = nks_qrd_q_t'(q_re);
  assign q_value.im = nks_qrd_q_t'(q_im);

  // lane control, shared by every lane
  lane_mode_e mode_a_q;
  lane_mode_e mode_c_q;
  row_t row_a_q;
  row_t row_c_q;
  logic fresh_valid_q;
  logic square_valid_q;
  logic sum_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_a_q <= LANE_IDLE;
      mode_b_q <= LANE_IDLE;
      mode_c_q <= LANE_IDLE;
      fresh_valid_q <= 1'b0;
      square_valid_q <= 1'b0;
      sum_valid_q <= 1'b0;
    end else begin
      if (working && dot_issue) mode_a_q <= LANE_DOT;
      else if (working && at_coef) mode_a_q <= LANE_COEF;
      else if (pivot_mode_c_q == PIVOT_Q) mode_a_q <= LANE_UPDATE;
      else mode_a_q <= LANE_IDLE;
      mode_b_q <= mode_a_q;
      mode_c_q <= mode_b_q;
      fresh_valid_q <= mode_c_q == LANE_UPDATE;
      square_valid_q <= fresh_valid_q;
      sum_valid_q <= square_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    row_a_q <= pivot_row_c_q;
    row_b_q <= row_a_q;
    row_c_q <= row_b_q;
  end

  // lanes, one per remaining column besides the pivot
  nks_qrd_cplx_t lane_fresh[LANE_SLOTS];
  nks_qrd_rcplx_t lane_r[LANE_SLOTS];
  logic [NW-1:0] lane_norm[LANE_SLOTS];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    // Four multipliers serve three phases: dot products h_p^H h_j, the
    // coefficients rnd(g, E) * Y, and the update products r * q_i. Sums are
    // always m0 - m1 and m2 + m3, so the dot product takes -Im h_p.
    coef_t coef_q[4];
    val_t data_q[4];
    logic signed [GW+LOW_W:0] part_low_q[4];
    logic signed [GW+VAL_W-LOW_W-1:0] part_high_q[4];
    acc_t sum_q[2];
    acc_t dot_q[2];
    nks_qrd_cplx_t hold_q;
    nks_qrd_cplx_t fresh_q;
    acc_t product[4];
    acc_t sum_d[2];
    acc_t bias;
    coef_t coef_re;
    coef_t coef_im;
    nks_qrd_comp_t fresh_re;
    nks_qrd_comp_t fresh_im;
    coef_t pivot_re;
    coef_t pivot_im_neg;
    nks_qrd_cplx_t lane_data;
    logic lane_working;

    // an idle lane keeps its operands
    assign lane_working = working && lane_on_q[lane];
    assign lane_data = column_row[lane_col_q[lane]];
    assign pivot_re = coef_t'(val_t'(pivot_data.re));
    assign pivot_im_neg = -coef_t'(val_t'(pivot_data.im));
    assign coef_re = dot_round(dot_q[0], rsq_exp);
    assign coef_im = dot_round(dot_q[1], rsq_exp);

    // operands
    always_ff @(posedge clk) begin
      if (lane_working && dot_issue) begin
        coef_q[0] <= pivot_re;
        coef_q[1] <= pivot_im_neg;
        coef_q[2] <= pivot_re;
        coef_q[3] <= pivot_im_neg;
        data_q[0] <= val_t'(lane_data.re);
        data_q[1] <= val_t'(lane_data.im);
        data_q[2] <= val_t'(lane_data.im);
        data_q[3] <= val_t'(lane_data.re);
      end else if (lane_working && at_coef) begin
        coef_q[0] <= coef_re;
        coef_q[1] <= '0;
        coef_q[2] <= coef_im;
        coef_q[3] <= '0;
        for (int m = 0; m < 4; m++) data_q[m] <= val_t'({1'b0, rsq_y});
      end else if (lane_working) begin
        // r(k, j) stays in the coefficients through the update
        if (mode_c_q == LANE_COEF) begin
          coef_q[0] <= coef_t'(sum_q[0] >>> QF);
          coef_q[1] <= coef_t'(sum_q[1] >>> QF);
          coef_q[2] <= coef_t'(sum_q[0] >>> QF);
          coef_q[3] <= coef_t'(sum_q[1] >>> QF);
        end
        if (pivot_mode_c_q == PIVOT_Q) begin
          data_q[0] <= val_t'(q_value.re);
          data_q[1] <= val_t'(q_value.im);
          data_q[2] <= val_t'(q_value.im);
          data_q[3] <= val_t'(q_value.re);
        end
      end
    end

    // partial products
    always_ff @(posedge clk) begin
      if (mode_a_q != LANE_IDLE) begin
        for (int m = 0; m < 4; m++) begin
          part_low_q[m]  <= coef_q[m] * $signed({1'b0, data_q[m][LOW_W-1:0]});
          part_high_q[m] <= coef_q[m] * $signed(data_q[m][VAL_W-1:LOW_W]);
        end
      end
    end

    // sums of two products, with half an LSB for the rounded ones
    always_comb begin
      for (int m = 0; m < 4; m++) begin
        product[m] = acc_t'(part_low_q[m]) + (acc_t'(part_high_q[m]) <<< LOW_W);
      end
      bias = (mode_b_q == LANE_DOT) ? '0 : ROUND_HALF;
      sum_d[0] = product[0] - product[1] + bias;
      sum_d[1] = product[2] + product[3] + bias;
    end

    always_ff @(posedge clk) begin
      if (mode_b_q != LANE_IDLE) sum_q <= sum_d;
    end

    // accumulate g, or subtract the rounded update from the old component
    assign fresh_re = hold_q.re - nks_qrd_comp_t'(sum_q[0] >>> QF);
    assign fresh_im = hold_q.im - nks_qrd_comp_t'(sum_q[1] >>> QF);

    always_ff @(posedge clk) begin
      if (start_i) begin
        dot_q[0] <= '0;
        dot_q[1] <= '0;
      end else if (mode_c_q == LANE_DOT) begin
        dot_q[0] <= dot_q[0] + sum_q[0];
        dot_q[1] <= dot_q[1] + sum_q[1];
      end
      if (lane_on_q[lane] && mode_b_q == LANE_UPDATE) hold_q <= lane_data;
      if (lane_on_q[lane] && mode_c_q == LANE_UPDATE) begin
        fresh_q.re <= fresh_re;
        fresh_q.im <= fresh_im;
      end
    end

    assign lane_fresh[lane].re = fresh_re;
    assign lane_fresh[lane].im = fresh_im;
    assign lane_r[lane].re = nks_qrd_r_t'(coef_q[0]);
    assign lane_r[lane].im = nks_qrd_r_t'(coef_q[1]);

    // squares of the new components
    logic signed [VAL_W+LOW_W:0] square_low_q[2];
    logic signed [SQUARE_W-LOW_W-1:0] square_high_q[2];
    logic [SQUARE_W:0] square_sum_q;
    logic [ACC_W-1:0] norm_q;
    val_t fresh_part[2];

    assign fresh_part[0] = val_t'(fresh_q.re);
    assign fresh_part[1] = val_t'(fresh_q.im);

    always_ff @(posedge clk) begin
      if (fresh_valid_q) begin
        for (int part = 0; part < 2; part++) begin
          square_low_q[part]  <= fresh_part[part] * $signed({1'b0, fresh_part[part][LOW_W-1:0]});
          square_high_q[part] <= fresh_part[part] * $signed(fresh_part[part][VAL_W-1:LOW_W]);
        end
      end
      if (square_valid_q) begin
        square_sum_q <= (SQUARE_W + 1)'(square_low_q[0]) + ((SQUARE_W + 1)'(square_high_q[0]) << LOW_W)
            + (SQUARE_W + 1)'(square_low_q[1]) + ((SQUARE_W + 1)'(square_high_q[1]) << LOW_W);
      end
      if (start_i) norm_q <= '0;
      else if (sum_valid_q) norm_q <= norm_q + ACC_W'(square_sum_q);
    end

    assign lane_norm[lane] = norm_q[NW-1:0];

`ifndef SYNTHESIS
    a_fresh_range :
    assert property (@(posedge clk)
        lane_on_q[lane] && mode_c_q == LANE_UPDATE |-> nks_qrd_comp_t'(val_t'(fresh_re)) == fresh_re
        && nks_qrd_comp_t'(val_t'(fresh_im)) == fresh_im
        && acc_t'(fresh_re) == acc_t'(hold_q.re) - (sum_q[0] >>> QF)
        && acc_t'(fresh_im) == acc_t'(hold_q.im) - (sum_q[1] >>> QF));
    a_coef_range :
    assert property (@(posedge clk)
        lane_working && at_coef |-> acc_t'(coef_re) == ((dot_q[0] >>> (rsq_exp - 1'b1)) + acc_t'(1)) >>> 1
        && acc_t'(coef_im) == ((dot_q[1] >>> (rsq_exp - 1'b1)) + acc_t'(1)) >>> 1);
    a_r_range :
    assert property (@(posedge clk)
        lane_on_q[lane] && mode_c_q == LANE_COEF |-> acc_t'(nks_qrd_r_t'(sum_q[0] >>> QF)) == sum_q[0] >>> QF
        && acc_t'(nks_qrd_r_t'(sum_q[1] >>> QF)) == sum_q[1] >>> QF);
    a_norm_range :
    assert property (@(posedge clk) lane_working && at_copy |-> norm_q[ACC_W-1:NW] == '0);
    a_data_range :
    assert property (@(posedge clk)
        lane_working && dot_issue |-> nks_qrd_comp_t'(val_t'(lane_data.re)) == lane_data.re
        && nks_qrd_comp_t'(val_t'(lane_data.im)) == lane_data.im);
`endif
  end

  if (LANES == 0) begin : g_no_lane
    assign lane_fresh[0] = '0;
    assign lane_r[0] = '0;
    assign lane_norm[0] = '0;

    logic unused_lanes;
    assign unused_lanes = ^{lane_fresh[0], lane_r[0], lane_norm[0], lane_col_q[0], lane_on_q, lane_col_d[0],
                            lane_on_d, column_row, row_a_q, row_c_q, mode_c_q, square_valid_q, sum_valid_q};
  end

  // in-place updates of the input copy
  always_ff @(posedge clk) begin
    if (start_i) begin
      rec_in <= rec_start;
    end else begin
      if (pivot_mode_c_q == PIVOT_Q && int'(pivot_row_c_q) < ANTENNAS) begin
        rec_in.qrows[POSITION][ANT_IDX_W'(pivot_row_c_q)] <= q_value;
      end
      for (int l = 0; l < LANES; l++) begin
        if (mode_c_q == LANE_UPDATE && lane_on_q[l]) rec_in.cols[lane_col_q[l]].comp[row_c_q] <= lane_fresh[l];
      end
    end
  end

  // output record
  rec_t rec_next;

  always_comb begin
    rec_next = rec_in;
    if (active_q) begin
      rec_next.remaining[pivot_q] = 1'b0;
      rec_next.order[POSITION] = LAYER_IDX_W'(pivot_q);
      rec_next.deficient[POSITION] = deficient_q;
    end
    if (working) begin
      rec_next.rows[POSITION].diag = diag_q;
      for (int l = 0; l < LANES; l++) begin
        if (lane_on_q[l]) begin
          rec_next.cols[lane_col_q[l]].norm = lane_norm[l];
          rec_next.rows[POSITION].entry[lane_col_q[l]] = lane_r[l];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (at_copy) rec_o <= rec_next;
  end

  logic unused_rsqrt;
  assign unused_rsqrt = rsq_valid;

`ifndef SYNTHESIS
  if (STEP_LATENCY > WINDOW) begin : g_latency_check
    $error("nks_qrd_step: latency %0d exceeds the window of %0d cycles", STEP_LATENCY, WINDOW);
  end
  if (DOT_FIRST + ROWS + LANE_STAGES > COEF_TICK) begin : g_dot_check
    $error("nks_qrd_step: the dot products end after the coefficient start");
  end
  if (POSITION < 0 || POSITION >= LAYERS) begin : g_position_check
    $error("nks_qrd_step: POSITION %0d outside the build", POSITION);
  end

  // checks start at the first edge after reset, since the clock may stand still through it
  logic checks_on_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) checks_on_q <= 1'b0;
    else checks_on_q <= 1'b1;
  end

  default clocking cb @(posedge clk);
  endclocking
  logic in_reset;
  assign in_reset = !rst_n || !checks_on_q;
  default disable iff (in_reset);

  a_start_spacing :
  assert property (start_i |=> !start_i [* WINDOW - 1]);
  a_done_latency :
  assert property (start_i |-> ##STEP_LATENCY done_o);
  a_done_pulse :
  assert property (done_o |=> !done_o);
  a_inv_ready :
  assert property (working && at_inv |-> rsq_valid);
  a_pivot_exists :
  assert property (at_select && !rec_in.desc.fault && int'(rec_in.desc.layers) > POSITION |-> $onehot(pivot_hot));
  a_lanes_enough :
  assert property (at_select && !rec_in.desc.fault && int'(rec_in.desc.layers) > POSITION
      |-> $countones(others) <= LANES);
  a_pivot_range :
  assert property (working && q_issue |-> nks_qrd_comp_t'(val_t'(pivot_data.re)) == pivot_data.re
      && nks_qrd_comp_t'(val_t'(pivot_data.im)) == pivot_data.im);
  a_diag_range :
  assert property (pivot_mode_c_q == PIVOT_DIAG |-> q_re >= 0 && q_re < (1 << (RW - 1)));
  a_q_range :
  assert property (pivot_mode_c_q == PIVOT_Q |-> q_re == PIVOT_RND_W'(q_value.re) && q_im == PIVOT_RND_W'(q_value.im));

  logic lane_read;
  logic pivot_read;
  assign lane_read  = dot_issue || mode_b_q == LANE_UPDATE;
  assign pivot_read = dot_issue || q_issue;

  a_row_range :
  assert property ((!lane_read || int'(lane_row) < ROWS) && (!pivot_read || int'(pivot_row) < ROWS));
`endif

endmodule
