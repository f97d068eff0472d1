module nks_dmrs_noise
  import nks_dmrs_pkg::*;
#(
    parameter type admit_t = nks_dmrs_admit_t,
    parameter type block_t = nks_dmrs_block_t
) (
    input logic clk,
    input logic rst_n,

    input logic   admit_valid_i,
    input admit_t admit_i,

    output logic   block_valid_o,
    output block_t block_o,

    output logic busy_o
);

  localparam int ENTRIES = LAYERS * ANTENNAS;
  localparam int PARTS = 2 * ENTRIES;
  localparam int STEPS = 16;
  localparam int SQUARERS = (PARTS + STEPS - 1) / STEPS;
  localparam int STEP_W = $clog2(STEPS);
  localparam int PHASE_W = $clog2(WINDOW);

  // each square from two partial products, the low ten operand bits and the signed rest
  localparam int SQUARE_LO = 10;
  localparam int SQUARE_HI = SUM_W - SQUARE_LO;
  localparam int SQUARE_PART_W = SUM_W + SQUARE_HI;
  localparam int TERMS = 2 * SQUARERS + 2;

  localparam int ENERGY_SUM_W = ENERGY_W + $clog2(GROUPS * ANTENNAS);
  localparam int ENERGY_ROW_W = ENERGY_W + $clog2(GROUPS);

  // schedule, in cycles after the admission
  localparam int OPERAND_FIRST = 1;
  localparam int ACCUMULATE_FIRST = OPERAND_FIRST + 2;
  localparam int ACCUMULATE_LAST = ACCUMULATE_FIRST + STEPS - 1;
  localparam int ENERGY_FIRST = 1;
  localparam int ENERGY_SUM_FIRST = ENERGY_FIRST + 2;
  localparam int SCALE_PHASE = ENERGY_SUM_FIRST + ANTENNAS;
  localparam int SQUARE_SUM_PHASE = ACCUMULATE_LAST + 1;
  localparam int RESIDUAL_PHASE = SQUARE_SUM_PHASE + 1;
  localparam int HAND_PHASE = WINDOW - 1;

  typedef logic signed [SQUARE_PART_W-1:0] square_part_t;
  typedef logic [RES_W-1:0] wide_t;

  function automatic logic in_phase(logic [PHASE_W-1:0] phase, int first, int count);
    return phase >= PHASE_W'(first) && phase < PHASE_W'(first + count);
  endfunction

  function automatic logic [1:0][RES_W-1:0] csa(wide_t a, wide_t b, wide_t c);
    return {(a & b | a & c | b & c) << 1, a ^ b ^ c};
  endfunction

  function automatic logic [1:0][RES_W-1:0] reduce(wide_t terms[TERMS]);
    wide_t part[TERMS];
    int count;
    int groups;
    int rest;
    part  = terms;
    count = TERMS;
    for (int level = 0; level < TERMS; level++) begin
      if (count > 2) begin
        groups = count / 3;
        rest   = count % 3;
        for (int g = 0; g < TERMS / 3; g++) begin
          if (g < groups) {part[2*g+1], part[2*g]} = csa(part[3*g], part[3*g+1], part[3*g+2]);
        end
        for (int r = 0; r < 2; r++) begin
          if (r < rest) part[2*groups+r] = part[3*groups+r];
        end
        count = 2 * groups + rest;
      end
    end
    return {part[1], part[0]};
  endfunction

  // schedule
  logic running_q;
  logic [PHASE_W-1:0] phase_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      phase_q   <= '0;
    end else begin
      if (admit_valid_i) begin
        running_q <= 1'b1;
        phase_q   <= PHASE_W'(1);
      end else if (running_q) begin
        running_q <= phase_q != PHASE_W'(HAND_PHASE);
        phase_q   <= phase_q + 1'b1;
      end
    end
  end

  // admitted block, held for the window
  admit_t held_q;

  always_ff @(posedge clk) begin
    if (admit_valid_i) held_q <= admit_i;
  end

  logic block_token;
  logic [LAYERS-1:0] layer_on;
  logic [ANTENNAS-1:0] antenna_on;

  assign block_token = held_q.token.kind == TOKEN_BLOCK;

  always_comb begin
    for (int l = 0; l < LAYERS; l++) begin
      layer_on[l] = {1'b0, held_q.token.job.layers} > (LAYERS_W + 1)'(l);
    end
    for (int a = 0; a < ANTENNAS; a++) begin
      antenna_on[a] = {1'b0, held_q.token.job.antennas} > (ANT_W + 1)'(a);
    end
  end

  // square operands, SQUARERS parts a step in part order (layer, antenna, real then imaginary)
  logic [STEP_W-1:0] square_step;
  nks_dmrs_sum_t operand_d[SQUARERS];
  nks_dmrs_sum_t operand_q[SQUARERS];

  assign square_step = STEP_W'(phase_q - PHASE_W'(OPERAND_FIRST));

  always_comb begin
    for (int lane = 0; lane < SQUARERS; lane++) begin
      operand_d[lane] = '0;
      for (int step = 0; step < STEPS; step++) begin
        if (square_step == STEP_W'(step) && step * SQUARERS + lane < PARTS) begin
          if (layer_on[(step*SQUARERS+lane)/2/ANTENNAS] && antenna_on[(step*SQUARERS+lane)/2%ANTENNAS])
          begin
            operand_d[lane] = ((step * SQUARERS + lane) % 2 == 0)
                ? held_q.sums[(step*SQUARERS+lane)/2/ANTENNAS][(step*SQUARERS+lane)/2%ANTENNAS].re
                : held_q.sums[(step*SQUARERS+lane)/2/ANTENNAS][(step*SQUARERS+lane)/2%ANTENNAS].im;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < SQUARERS; lane++) operand_q[lane] <= operand_d[lane];
  end

  // partial products
  square_part_t square_lo_q[SQUARERS];
  square_part_t square_hi_q[SQUARERS];

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < SQUARERS; lane++) begin
      square_lo_q[lane] <= operand_q[lane] * signed'({1'b0, operand_q[lane][SQUARE_LO-1:0]});
      square_hi_q[lane] <= operand_q[lane] * signed'(operand_q[lane][SUM_W-1:SQUARE_LO]);
    end
  end

  // sum of squares in carry-save form
  // The partial products are signed, so the sum is kept modulo 2^RES_W. The total is below
  // 2 N E, which fits, so the resolved value is exact.
  logic [1:0][RES_W-1:0] square_total_q;
  wide_t accumulate_terms[TERMS];

  always_comb begin
    for (int lane = 0; lane < SQUARERS; lane++) begin
      accumulate_terms[2*lane]   = wide_t'(square_lo_q[lane]);
      accumulate_terms[2*lane+1] = wide_t'(square_hi_q[lane]) << SQUARE_LO;
    end
    accumulate_terms[TERMS-2] = square_total_q[0];
    accumulate_terms[TERMS-1] = square_total_q[1];
    if (phase_q == PHASE_W'(ACCUMULATE_FIRST)) begin
      accumulate_terms[TERMS-2] = '0;
      accumulate_terms[TERMS-1] = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (running_q && in_phase(phase_q, ACCUMULATE_FIRST, STEPS))
      square_total_q <= reduce(accumulate_terms);
  end

  // energies of the used groups, one antenna a step
  logic [GROUPS-1:0][ENERGY_W-1:0] energy_select_q;
  logic [ENERGY_ROW_W-1:0] energy_row_q;
  logic [ENERGY_SUM_W-1:0] energy_sum_q;
  logic [PHASE_W-1:0] energy_step;

  logic [ENERGY_ROW_W-1:0] energy_row;

  assign energy_step = phase_q - PHASE_W'(ENERGY_FIRST);

  always_comb begin
    energy_row = '0;
    for (int g = 0; g < GROUPS; g++) energy_row += ENERGY_ROW_W'(energy_select_q[g]);
  end

  always_ff @(posedge clk) begin
    for (int g = 0; g < GROUPS; g++) begin
      energy_select_q[g] <= '0;
      for (int a = 0; a < ANTENNAS; a++) begin
        if (energy_step == PHASE_W'(a) && held_q.token.job.group_used[g] && antenna_on[a]) begin
          energy_select_q[g] <= held_q.energy[g][a];
        end
      end
    end
    energy_row_q <= energy_row;
    if (phase_q == PHASE_W'(ENERGY_SUM_FIRST)) energy_sum_q <= ENERGY_SUM_W'(energy_row_q);
    else if (in_phase(phase_q, ENERGY_SUM_FIRST + 1, ANTENNAS - 1)) begin
      energy_sum_q <= energy_sum_q + ENERGY_SUM_W'(energy_row_q);
    end
  end

  // 2 N times the energy, N from 4 to 12 by its bits
  wide_t scaled_lo_q;
  wide_t scaled_hi_q;
  wide_t scaled_q;

  always_ff @(posedge clk) begin
    if (phase_q == PHASE_W'(SCALE_PHASE)) begin
      scaled_lo_q <= (held_q.token.job.elements[0] ? wide_t'(energy_sum_q) << 1 : '0)
          + (held_q.token.job.elements[1] ? wide_t'(energy_sum_q) << 2 : '0);
      scaled_hi_q <= (held_q.token.job.elements[2] ? wide_t'(energy_sum_q) << 3 : '0)
          + (held_q.token.job.elements[3] ? wide_t'(energy_sum_q) << 4 : '0);
    end
    if (phase_q == PHASE_W'(SCALE_PHASE + 1)) scaled_q <= scaled_lo_q + scaled_hi_q;
  end

  // residual
  wide_t square_sum_q;
  wide_t residual_q;

  always_ff @(posedge clk) begin
    if (phase_q == PHASE_W'(SQUARE_SUM_PHASE))
      square_sum_q <= square_total_q[0] + square_total_q[1];
    if (phase_q == PHASE_W'(RESIDUAL_PHASE)) begin
      residual_q <= block_token ? scaled_q - square_sum_q : '0;
    end
  end

  // hand-over
  logic block_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) block_valid_q <= 1'b0;
    else block_valid_q <= running_q && phase_q == PHASE_W'(HAND_PHASE);
  end

  always_comb begin
    block_o = '0;
    block_o.token = held_q.token;
    block_o.sums = held_q.sums;
    block_o.residual = residual_q;
  end

  assign block_valid_o = block_valid_q;
  assign busy_o = admit_valid_i || running_q || block_valid_q;

`ifndef SYNTHESIS

  // checks start at the first edge after reset, since the clock may stand still through it
  logic checks_on_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) checks_on_q <= 1'b0;
    else checks_on_q <= 1'b1;
  end

  if (RESIDUAL_PHASE >= HAND_PHASE || SCALE_PHASE + 1 >= RESIDUAL_PHASE) begin : g_schedule_check
    $error("residual schedule does not fit the window");
  end

  if (SQUARERS * STEPS < PARTS || SUM_W + SUM_W - 1 > RES_W) begin : g_width_check
    $error("square lanes or widths out of range");
  end

  // residual per group and antenna, recomputed directly
  function automatic longint group_residual(admit_t admit, int group, int antenna);
    longint value;
    value = 2 * longint'(admit.token.job.elements) * longint'(admit.energy[group][antenna]);
    for (int l = 0; l < LAYERS; l++) begin
      if (l < int'(admit.token.job.layers) && int'(admit.token.job.layer_group[l]) == group) begin
        value -= longint'(admit.sums[l][antenna].re) * longint'(admit.sums[l][antenna].re);
        value -= longint'(admit.sums[l][antenna].im) * longint'(admit.sums[l][antenna].im);
      end
    end
    return value;
  endfunction

  function automatic longint block_residual(admit_t admit);
    longint value;
    value = 0;
    for (int g = 0; g < GROUPS; g++) begin
      for (int a = 0; a < ANTENNAS; a++) begin
        if (admit.token.job.group_used[g] && a < int'(admit.token.job.antennas)) begin
          value += group_residual(admit, g, a);
        end
      end
    end
    return value;
  endfunction

  for (genvar g = 0; g < GROUPS; g++) begin : g_group_check
    for (genvar a = 0; a < ANTENNAS; a++) begin : g_antenna_check
      group_residual_not_negative :
      assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
        running_q && phase_q == PHASE_W'(1) && block_token && held_q.token.job.group_used[g] && antenna_on[a]
        |-> group_residual(
          held_q, g, a
      ) >= 0);
    end
  end

  residual_exact :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    block_valid_o && block_token |-> longint'(block_o.residual) == block_residual(
      held_q
  ));

  admissions_one_window_apart :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    admit_valid_i |-> !running_q);

  hand_over_at_window :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    admit_valid_i |-> ##WINDOW block_valid_o);

  valid_known :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) !$isunknown(block_valid_o));

  block_known :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    block_valid_o |-> !$isunknown(
      block_o
  ));

  quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !block_valid_o);

`endif

endmodule
