module nks_qrd_rsqrt
  import nks_qrd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic          valid_i,
    input logic [NW-1:0] x_i,

    output logic              valid_o,
    output logic [MANT_W-1:0] mant_o,
    output logic [ EXP_W-1:0] exp_o,
    output logic [ RSQ_W-1:0] y_o
);

  localparam int PAIRS = NW / 2;
  localparam int INDEX_W = MANT_W - SEED_INDEX_LSB;
  localparam int NEWTON_STAGES = 6;
  localparam int SEED_STAGE = 2;
  localparam int LAST_STAGE = SEED_STAGE + NEWTON_STAGES * RSQ_STEPS;

  // operand widths of the three products, each split in two parts
  localparam int T_W = RSQ_W + 1;
  localparam int V_W = RSQ_W;
  localparam int PART_W = 9;
  localparam int T_LOW_W = T_W - PART_W;
  localparam int V_ACC_W = MANT_W + T_W + 2;

  // v = 3 * 2^16 - rnd(M * t, 18) folded into one floor: (V_BIAS - M * t) >> 18
  localparam logic signed [V_ACC_W-1:0] V_BIAS = V_ACC_W'((64'd3 << 34) + (64'd1 << 17) - 64'd1);

  localparam int TABLE_SIZE = 2 ** INDEX_W;

  typedef logic [MANT_W-1:0] mant_t;
  typedef logic [EXP_W-1:0] exp_t;
  typedef logic [RSQ_W-1:0] y_t;

  logic [LAST_STAGE:1] valid_q;
  mant_t mant_q[LAST_STAGE+1];
  exp_t exp_q[LAST_STAGE+1];
  y_t y_q[RSQ_STEPS+1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_q <= '0;
    else valid_q <= {valid_q[LAST_STAGE-1:1], valid_i};
  end

  // normalize by bit pairs, so the top pair lands in bits 39:38
  logic [NW-1:0] operand;
  exp_t exponent;
  logic [NW-1:0] normal;

  always_comb begin
    operand = (x_i == '0) ? NW'(1) : x_i;
    exponent = '0;
    for (int p = 0; p < PAIRS; p++) begin
      if (operand[2*p+:2] != 2'b00) exponent = exp_t'(p + 1);
    end
    normal = operand << (2 * (PAIRS - int'(exponent)));
  end

  always_ff @(posedge clk) begin
    if (valid_i) begin
      mant_q[1] <= normal[NW-1-:MANT_W];
      exp_q[1]  <= exponent;
    end
  end

  logic unused_normal;
  assign unused_normal = ^normal[NW-MANT_W-1:0];

  // seed, in a table padded below its first index so that every index reads a defined entry
  function automatic logic [TABLE_SIZE-1:0][RSQ_W-1:0] seed_table();
    for (int i = 0; i < TABLE_SIZE; i++) seed_table[i] = (i >= SEED_FIRST) ? RSQ_SEED[i-SEED_FIRST] : '0;
  endfunction

  localparam logic [TABLE_SIZE-1:0][RSQ_W-1:0] SEED_TABLE = seed_table();

  always_ff @(posedge clk) begin
    if (valid_q[1]) y_q[0] <= SEED_TABLE[mant_q[1][MANT_W-1:SEED_INDEX_LSB]];
  end

  // m and e ride along every stage
  for (genvar stage = 2; stage <= LAST_STAGE; stage++) begin : g_carry
    always_ff @(posedge clk) begin
      if (valid_q[stage-1]) begin
        mant_q[stage] <= mant_q[stage-1];
        exp_q[stage]  <= exp_q[stage-1];
      end
    end
  end

  // Newton steps, two stages per product
  for (genvar step = 0; step < RSQ_STEPS; step++) begin : g_newton
    localparam int FIRST = SEED_STAGE + NEWTON_STAGES * step;

    logic [RSQ_W+PART_W-1:0] square_low_q;
    logic [RSQ_W+PART_W-1:0] square_high_q;
    logic [T_W-1:0] t_q;
    logic [MANT_W+T_LOW_W-1:0] mt_low_q;
    logic [MANT_W+PART_W-1:0] mt_high_q;
    logic [V_W-1:0] v_q;
    logic [RSQ_W+PART_W-1:0] yv_low_q;
    logic [RSQ_W+PART_W-1:0] yv_high_q;
    y_t y_a_q;
    y_t y_b_q;
    y_t y_c_q;
    y_t y_d_q;

    logic [RSQ_W+RSQ_W:0] square;
    logic signed [V_ACC_W-1:0] v_wide;
    logic [RSQ_W+RSQ_W:0] yv;

    assign square = (RSQ_W + RSQ_W + 1)'(square_low_q) + ((RSQ_W + RSQ_W + 1)'(square_high_q) << PART_W)
        + (RSQ_W + RSQ_W + 1)'(1 << 15);
    assign v_wide = (V_BIAS - $signed(V_ACC_W'(mt_low_q)) - $signed(V_ACC_W'(mt_high_q) << T_LOW_W)) >>> 18;
    assign yv = (RSQ_W + RSQ_W + 1)'(yv_low_q) + ((RSQ_W + RSQ_W + 1)'(yv_high_q) << PART_W)
        + (RSQ_W + RSQ_W + 1)'(1 << 16);

    // t = rnd(y * y, 16)
    always_ff @(posedge clk) begin
      if (valid_q[FIRST]) begin
        square_low_q  <= y_q[step] * y_q[step][PART_W-1:0];
        square_high_q <= y_q[step] * y_q[step][RSQ_W-1:PART_W];
        y_a_q         <= y_q[step];
      end
      if (valid_q[FIRST+1]) begin
        t_q   <= square[16+:T_W];
        y_b_q <= y_a_q;
      end
    end

    // v = 3 * 2^16 - rnd(m * t, 18)
    always_ff @(posedge clk) begin
      if (valid_q[FIRST+2]) begin
        mt_low_q <= mant_q[FIRST+2] * t_q[T_LOW_W-1:0];
        mt_high_q <= mant_q[FIRST+2] * t_q[T_W-1:T_LOW_W];
        y_c_q <= y_b_q;
      end
      if (valid_q[FIRST+3]) begin
        v_q   <= v_wide[V_W-1:0];
        y_d_q <= y_c_q;
      end
    end

    // y = rnd(y * v, 17)
    always_ff @(posedge clk) begin
      if (valid_q[FIRST+4]) begin
        yv_low_q  <= y_d_q * v_q[PART_W-1:0];
        yv_high_q <= y_d_q * v_q[V_W-1:PART_W];
      end
      if (valid_q[FIRST+5]) y_q[step+1] <= yv[17+:RSQ_W];
    end

    logic unused_fraction;
    assign unused_fraction = ^{square[15:0], yv[16:0]};

`ifndef SYNTHESIS
    a_t_fits :
    assert property (@(posedge clk) valid_q[FIRST+1] |-> square[RSQ_W+RSQ_W:16+T_W] == '0);
    a_v_fits :
    assert property (@(posedge clk)
        valid_q[FIRST+3] |-> v_wide > 0 && v_wide < (V_ACC_W'(1) << V_W));
    a_y_fits :
    assert property (@(posedge clk) valid_q[FIRST+5] |-> yv[RSQ_W+RSQ_W:17+RSQ_W] == '0);
`endif
  end

  assign valid_o = valid_q[LAST_STAGE];
  assign mant_o = mant_q[LAST_STAGE];
  assign exp_o = exp_q[LAST_STAGE];
  assign y_o = y_q[RSQ_STEPS];

`ifndef SYNTHESIS
  if (LAST_STAGE != RSQ_LATENCY) begin : g_latency_check
    $error("nks_qrd_rsqrt: %0d stages against RSQ_LATENCY %0d", LAST_STAGE, RSQ_LATENCY);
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

  a_mant_range :
  assert property (valid_q[1] |-> mant_q[1] >= mant_t'(1 << 16) && int'(mant_q[1][MANT_W-1:SEED_INDEX_LSB]) >= SEED_FIRST);
  a_exp_range :
  assert property (valid_q[1] |-> exp_q[1] >= 1 && int'(exp_q[1]) <= PAIRS);
  a_result_range :
  assert property (valid_o |-> y_o >= y_t'(1 << RSQ_FRAC) && y_o <= y_t'(1 << (RSQ_FRAC + 1)));
  a_latency :
  assert property (valid_i |-> ##RSQ_LATENCY valid_o);
`endif

endmodule
