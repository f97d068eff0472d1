module nks_dmrs_smooth
  import nks_dmrs_pkg::*;
#(
    parameter type block_t = nks_dmrs_block_t,
    parameter type beat_t  = nks_dmrs_beat_t,
    parameter type done_t  = nks_dmrs_done_t
) (
    input logic clk,
    input logic rst_n,

    input logic   block_valid_i,
    input block_t block_i,

    output logic  beat_valid_o,
    output beat_t beat_o,

    output logic  done_valid_o,
    output done_t done_o,

    output logic busy_o
);

  localparam int STORE_DEPTH = 3;
  localparam int STORE_W = 2;
  localparam int AGE_W = $clog2(WINDOW + 1);

  // H scaling, one beat of two entries a step, one lane per real or imaginary part
  localparam int LANES = 2 * CHAN_PER_BEAT;
  localparam int STEPS = CHAN_H_BEATS;
  localparam int STEP_W = $clog2(STEPS);
  localparam int SCALE_LO = H_SCALE_W / 2;
  localparam int SCALE_HI = H_SCALE_W - SCALE_LO;
  localparam int HPART_W = SMOOTH_W + SCALE_HI + 1;
  localparam int HPROD_W = SMOOTH_W + H_SCALE_W + 1;
  localparam int HVALUE_W = HPROD_W - H_SCALE_SHIFT;

  // N0 products, left operand in 16-bit chunks, right operand in two parts
  localparam int CHUNK_W = 16;
  localparam int CHUNKS = 3;
  localparam int CHUNK_INDEX_W = 2;
  localparam int LEFT_W = CHUNK_W * CHUNKS;
  localparam int RIGHT_W = DOF_RECIP_W;
  localparam int RIGHT_LO = 12;
  localparam int RIGHT_HI = RIGHT_W - RIGHT_LO;
  localparam int PRODUCT_W = CHUNK_W + RIGHT_W;
  localparam int ACCUMULATOR_W = PRODUCT_W + 1;
  localparam int HIGH_W = ACCUMULATOR_W + CHUNK_W;
  localparam int RECIP_LAST = 69;

  // X at or above 2^36 is replaced by a flag before the second product. Every N0_SCALE entry is
  // at least 2^16, so such an X always gives the largest code.
  localparam int X_W = 36;

  // schedule, in cycles after the window start
  localparam int HEAD_PHASE = 1;
  localparam int ALPHA_PHASE = 2;
  localparam int SELECT_FIRST = 1;
  localparam int BEAT_FIRST = SELECT_FIRST + 4;
  localparam int TERMS_PHASE = 1;
  localparam int LOAD1_PHASE = 2;
  localparam int PRODUCT1_FIRST = LOAD1_PHASE + 1;
  localparam int LOAD2_PHASE = PRODUCT1_FIRST + CHUNKS + 2;
  localparam int PRODUCT2_FIRST = LOAD2_PHASE + 1;
  localparam int CODE_PHASE = PRODUCT2_FIRST + CHUNKS + 2;
  localparam int N0_PHASE = (CODE_PHASE + 1 > BEAT_FIRST + STEPS) ? CODE_PHASE + 1 : BEAT_FIRST + STEPS;
  localparam int DONE_PHASE = N0_PHASE + 1;
  localparam int PHASE_W = $clog2(DONE_PHASE + 1);

  typedef logic [STORE_W-1:0] store_index_t;
  typedef logic signed [SMOOTH_W-1:0] tap_t;
  typedef logic signed [HPART_W-1:0] hpart_t;
  typedef logic signed [HPROD_W-1:0] hprod_t;
  typedef logic signed [HVALUE_W-1:0] hvalue_t;
  typedef logic signed [OUT_W-1:0] entry_t;

  function automatic logic in_phase(logic [PHASE_W-1:0] phase, int first, int count);
    return phase >= PHASE_W'(first) && phase < PHASE_W'(first + count);
  endfunction

  // phases of both N0 products, offset from the first chunk of each
  function automatic logic in_products(logic [PHASE_W-1:0] phase, int offset, int count);
    return in_phase(phase, PRODUCT1_FIRST + offset, count) ||
        in_phase(phase, PRODUCT2_FIRST + offset, count);
  endfunction

  function automatic store_index_t slot_after(store_index_t slot);
    return (slot == store_index_t'(STORE_DEPTH - 1)) ? '0 : slot + 1'b1;
  endfunction

  function automatic store_index_t slot_before(store_index_t slot);
    return (slot == '0) ? store_index_t'(STORE_DEPTH - 1) : slot - 1'b1;
  endfunction

  nks_dmrs_token_t block_token;
  assign block_token = block_i.token;

  // the incoming token continues the job of the previous hand-over
  logic last_block_q;
  logic [TAG_W-1:0] last_tag_q;
  logic [BLOCKS_W-1:0] last_index_q;
  logic link;

  assign link = block_token.kind == TOKEN_BLOCK && !block_token.job_first && last_block_q
      && block_token.job.tag == last_tag_q && block_token.block == last_index_q + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_block_q <= 1'b0;
      last_tag_q   <= '0;
      last_index_q <= '0;
    end else if (block_valid_i) begin
      last_block_q <= block_token.kind == TOKEN_BLOCK;
      last_tag_q   <= block_token.job.tag;
      last_index_q <= block_token.block;
    end
  end

  // the last three hand-overs
  store_index_t write_slot_q;
  nks_dmrs_despread_t store_sums_q[STORE_DEPTH];
  logic [RES_W-1:0] store_residual_q[STORE_DEPTH];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) write_slot_q <= '0;
    else if (block_valid_i) write_slot_q <= slot_after(write_slot_q);
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < STORE_DEPTH; s++) begin
      if (block_valid_i && write_slot_q == store_index_t'(s)) begin
        store_sums_q[s] <= block_i.sums;
        store_residual_q[s] <= block_i.residual;
      end
    end
  end

  // token waiting for its window
  logic pending_valid_q;
  logic [AGE_W-1:0] pending_age_q;
  logic pending_wait_q;
  logic pending_previous_q;
  store_index_t pending_slot_q;
  nks_dmrs_token_t pending_token_q;
  logic needs_next;
  logic start;

  assign needs_next = block_token.kind == TOKEN_BLOCK && !block_token.block_last
      && (block_token.job.smoothing || block_token.job.n0_mode == N0_WINDOW);

  // A token that needs its successor starts at the successor's hand-over, which is never
  // earlier than WINDOW cycles after its own.
  assign start = pending_valid_q && (pending_wait_q ? block_valid_i : pending_age_q == AGE_W'(WINDOW));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_valid_q <= 1'b0;
      pending_age_q <= '0;
      pending_wait_q <= 1'b0;
      pending_previous_q <= 1'b0;
      pending_slot_q <= '0;
    end else if (block_valid_i) begin
      pending_valid_q <= 1'b1;
      pending_age_q <= AGE_W'(1);
      pending_wait_q <= needs_next;
      pending_previous_q <= link;
      pending_slot_q <= write_slot_q;
    end else begin
      if (start) pending_valid_q <= 1'b0;
      if (pending_age_q != AGE_W'(WINDOW)) pending_age_q <= pending_age_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (block_valid_i) pending_token_q <= block_token;
  end

  // forming window
  logic running_q;
  logic [PHASE_W-1:0] phase_q;
  nks_dmrs_token_t form_q;
  store_index_t current_slot_q;
  logic use_previous_q;
  logic use_next_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q  <= 1'b0;
      phase_q    <= '0;
      current_slot_q <= '0;
      use_previous_q <= 1'b0;
      use_next_q <= 1'b0;
    end else begin
      if (start) begin
        running_q  <= 1'b1;
        phase_q    <= PHASE_W'(1);
        current_slot_q <= pending_slot_q;
        use_previous_q <= pending_previous_q;
        use_next_q <= pending_wait_q && link;
      end else if (running_q) begin
        running_q <= phase_q != PHASE_W'(DONE_PHASE);
        phase_q   <= phase_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) form_q <= pending_token_q;
  end

  nks_dmrs_job_t job;
  logic good;
  logic poison;
  logic previous_tap;
  logic next_tap;
  logic previous_noise;
  logic next_noise;
  store_index_t previous_slot;
  store_index_t next_slot;
  logic [LAYERS-1:0] layer_on;
  logic [ANTENNAS-1:0] antenna_on;

  assign job = form_q.job;
  assign good = form_q.kind == TOKEN_BLOCK;
  assign poison = form_q.kind == TOKEN_POISON;
  assign previous_tap = job.smoothing && use_previous_q;
  assign next_tap = job.smoothing && use_next_q;
  assign previous_noise = job.n0_mode == N0_WINDOW && use_previous_q;
  assign next_noise = job.n0_mode == N0_WINDOW && use_next_q;
  assign previous_slot = slot_before(current_slot_q);
  assign next_slot = slot_after(current_slot_q);

  always_comb begin
    for (int l = 0; l < LAYERS; l++) layer_on[l] = {1'b0, job.layers} > (LAYERS_W + 1)'(l);
    for (int a = 0; a < ANTENNAS; a++) antenna_on[a] = {1'b0, job.antennas} > (ANT_W + 1)'(a);
  end

  // lane operands of one step from the three slots, lane j holds part j % 2 of entry 2 step + j / 2
  logic [STEP_W-1:0] select_step;
  nks_dmrs_sum_t slot_value[STORE_DEPTH][LANES];
  logic [LANES-1:0] lane_on;

  assign select_step = STEP_W'(phase_q - PHASE_W'(SELECT_FIRST));

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_on[lane] = 1'b0;
      for (int s = 0; s < STORE_DEPTH; s++) slot_value[s][lane] = '0;
      for (int step = 0; step < STEPS; step++) begin
        if (select_step == STEP_W'(step)) begin
          lane_on[lane] = good && layer_on[(2*step+lane/2)/ANTENNAS]
              && antenna_on[(2*step+lane/2)%ANTENNAS];
          for (int s = 0; s < STORE_DEPTH; s++) begin
            slot_value[s][lane] = (lane % 2 == 0)
                ? store_sums_q[s][(2*step+lane/2)/ANTENNAS][(2*step+lane/2)%ANTENNAS].re
                : store_sums_q[s][(2*step+lane/2)/ANTENNAS][(2*step+lane/2)%ANTENNAS].im;
          end
        end
      end
    end
  end

  nks_dmrs_sum_t previous_q[LANES];
  nks_dmrs_sum_t current_q[LANES];
  nks_dmrs_sum_t next_q[LANES];
  logic [LANES-1:0] lane_on_q;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int s = 0; s < STORE_DEPTH; s++) begin
        if (previous_slot == store_index_t'(s)) previous_q[lane] <= slot_value[s][lane];
        if (current_slot_q == store_index_t'(s)) current_q[lane] <= slot_value[s][lane];
        if (next_slot == store_index_t'(s)) next_q[lane] <= slot_value[s][lane];
      end
    end
    lane_on_q <= lane_on;
  end

  // filter: 2 S(b) plus each neighbour that is present, or S(b) in its place
  nks_dmrs_sum_t left[LANES];
  nks_dmrs_sum_t right[LANES];
  tap_t tap_q[LANES];
  logic [LANES-1:0] tap_on_q;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      left[lane]  = previous_tap ? previous_q[lane] : current_q[lane];
      right[lane] = next_tap ? next_q[lane] : current_q[lane];
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      tap_q[lane] <= '0;
      if (lane_on_q[lane]) begin
        tap_q[lane] <= (tap_t'(current_q[lane]) <<< 1) + tap_t'(left[lane]) + tap_t'(right[lane]);
      end
    end
    tap_on_q <= lane_on_q;
  end

  // scaling products
  hpart_t scale_lo_q[LANES];
  hpart_t scale_hi_q[LANES];
  logic [LANES-1:0] part_on_q;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      scale_lo_q[lane] <= tap_q[lane] * signed'({1'b0, job.h_scale[SCALE_LO-1:0]});
      scale_hi_q[lane] <= tap_q[lane] * signed'({1'b0, job.h_scale[H_SCALE_W-1:SCALE_LO]});
    end
    part_on_q <= tap_on_q;
  end

  hprod_t scaled_q[LANES];
  logic [LANES-1:0] prod_on_q;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      scaled_q[lane] <= hprod_t'(scale_lo_q[lane]) + (hprod_t'(scale_hi_q[lane]) <<< SCALE_LO)
          + hprod_t'(1 <<< (H_SCALE_SHIFT - 1));
    end
    prod_on_q <= part_on_q;
  end

  // rounding and saturation
  hvalue_t rounded[LANES];
  logic [LANES-1:0] limited;
  entry_t entry[LANES];
  logic [CHAN_DATA_W-1:0] h_beat;
  logic [SAT_ADD_W-1:0] beat_saturated;

  always_comb begin
    h_beat = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      rounded[lane] = hvalue_t'(scaled_q[lane] >>> H_SCALE_SHIFT);
      limited[lane] = prod_on_q[lane] && rounded[lane][HVALUE_W-1:OUT_W-1] != '0
          && rounded[lane][HVALUE_W-1:OUT_W-1] != '1;
      if (!limited[lane]) entry[lane] = entry_t'(rounded[lane]);
      else if (rounded[lane] < 0) entry[lane] = {1'b1, {(OUT_W - 1) {1'b0}}};
      else entry[lane] = {1'b0, {(OUT_W - 1) {1'b1}}};
      h_beat[OUT_W*lane+:OUT_W] = entry[lane];
    end
    beat_saturated = SAT_ADD_W'(limited[0] || limited[1]) + SAT_ADD_W'(limited[2] || limited[3]);
  end

  // N0 window residuals and degrees of freedom
  logic [2:0][RES_W-1:0] residual_term_q;
  logic [DOF_SUM_W-1:0] dof_q;

  always_ff @(posedge clk) begin
    if (phase_q == PHASE_W'(TERMS_PHASE)) begin
      residual_term_q <= '0;
      for (int s = 0; s < STORE_DEPTH; s++) begin
        if (current_slot_q == store_index_t'(s)) residual_term_q[0] <= store_residual_q[s];
        if (previous_noise && previous_slot == store_index_t'(s))
          residual_term_q[1] <= store_residual_q[s];
        if (next_noise && next_slot == store_index_t'(s)) residual_term_q[2] <= store_residual_q[s];
      end
      dof_q <= DOF_SUM_W'(job.dof) * (DOF_SUM_W'(1) + DOF_SUM_W'(previous_noise) + DOF_SUM_W'(next_noise));
    end
  end

  // serial products, one 16-bit chunk of the left operand a cycle, low bits retired
  logic [LEFT_W-1:0] left_q;
  logic [RIGHT_W-1:0] right_q;
  logic [CHUNK_INDEX_W-1:0] chunk_index;
  logic [CHUNK_W-1:0] chunk;
  logic [CHUNK_W+RIGHT_LO-1:0] product_lo_q;
  logic [CHUNK_W+RIGHT_HI-1:0] product_hi_q;
  logic [PRODUCT_W-1:0] product_q;
  logic [ACCUMULATOR_W-1:0] accumulator_q;
  logic [ACCUMULATOR_W-1:0] accumulator;
  logic [CHUNK_W-1:0] retired_q;
  logic [HIGH_W-1:0] product_high;
  logic [RIGHT_W-1:0] reciprocal;
  logic accumulate;
  logic retire;
  logic x_limit_q;
  logic [N0_W-1:0] code_q;

  assign accumulate = in_products(phase_q, 2, CHUNKS);
  assign retire = in_products(phase_q, 3, 1);

  always_comb begin
    chunk_index = '0;
    if (in_phase(phase_q, PRODUCT1_FIRST, CHUNKS))
      chunk_index = CHUNK_INDEX_W'(phase_q - PHASE_W'(PRODUCT1_FIRST));
    if (in_phase(phase_q, PRODUCT2_FIRST, CHUNKS))
      chunk_index = CHUNK_INDEX_W'(phase_q - PHASE_W'(PRODUCT2_FIRST));
    chunk = '0;
    for (int i = 0; i < CHUNKS; i++) begin
      if (chunk_index == CHUNK_INDEX_W'(i)) chunk = left_q[CHUNK_W*i+:CHUNK_W];
    end
  end

  always_comb begin
    if (phase_q == PHASE_W'(PRODUCT1_FIRST + 2))
      accumulator = ACCUMULATOR_W'(1) << (DOF_RECIP_SHIFT - 1);
    else if (phase_q == PHASE_W'(PRODUCT2_FIRST + 2))
      accumulator = ACCUMULATOR_W'(1) << (N0_SCALE_SHIFT - 1);
    else accumulator = accumulator_q >> CHUNK_W;
    accumulator  = accumulator + ACCUMULATOR_W'(product_q);
    product_high = {accumulator_q, retired_q};
    reciprocal   = (dof_q <= DOF_SUM_W'(RECIP_LAST)) ? nks_dmrs_tables_pkg::DOF_RECIP[dof_q] : '0;
  end

  always_ff @(posedge clk) begin
    product_lo_q <= chunk * right_q[RIGHT_LO-1:0];
    product_hi_q <= chunk * right_q[RIGHT_W-1:RIGHT_LO];
    product_q <= PRODUCT_W'(product_lo_q) + (PRODUCT_W'(product_hi_q) << RIGHT_LO);
    if (accumulate) accumulator_q <= accumulator;
    if (retire) retired_q <= accumulator[CHUNK_W-1:0];

    // Rw times the reciprocal of x
    if (phase_q == PHASE_W'(LOAD1_PHASE)) begin
      left_q <= LEFT_W'(residual_term_q[0]) + LEFT_W'(residual_term_q[1]) + LEFT_W'(residual_term_q[2]);
      right_q <= reciprocal;
    end

    // X times the N0 scale
    if (phase_q == PHASE_W'(LOAD2_PHASE)) begin
      left_q <= LEFT_W'(product_high[DOF_RECIP_SHIFT-CHUNK_W+:X_W]);
      right_q <= RIGHT_W'(job.n0_scale);
      x_limit_q <= (product_high >> (DOF_RECIP_SHIFT - CHUNK_W + X_W)) != '0;
    end

    if (phase_q == PHASE_W'(CODE_PHASE)) begin
      if (x_limit_q || (product_high >> (N0_SCALE_SHIFT - CHUNK_W + N0_W)) != '0) code_q <= N0_MAX;
      else code_q <= product_high[N0_SCALE_SHIFT-CHUNK_W+:N0_W];
    end
  end

  // packet header
  logic [CHAN_DATA_W-1:0] head_beat;
  logic [CHAN_DATA_W-1:0] alpha_beat;
  logic [CHAN_DATA_W-1:0] n0_beat;
  logic [N0_W-1:0] n0_code;

  always_comb begin
    head_beat = '0;
    head_beat[CH_TAG_LSB+:TAG_W] = job.tag + form_q.block[TAG_W-1:0];
    if (good) begin
      head_beat[CH_LAYERS_LSB+:LAYERS_W] = job.layers;
      head_beat[JH_K_LSB+:K_W] = job.carry.k;
      head_beat[JH_PRUNE_LSB+:PRUNE_W] = job.carry.prune;
      head_beat[JH_MOD_LSB+:MOD_W] = job.carry.mods;
      head_beat[CH_ANT_LSB+:ANT_W] = job.antennas;
      head_beat[JH_MMSE_BIT] = job.carry.mmse;
      head_beat[JH_SORT_BIT] = job.carry.sort;
      head_beat[JH_CLIP_LSB+:CLIP_W] = job.carry.clip;
    end
    alpha_beat = good ? job.carry.alphas : '0;
    n0_code = '0;
    if (good) n0_code = (job.n0_mode == N0_JOB) ? job.job_n0 : code_q;
    n0_beat = CHAN_DATA_W'(n0_code);
  end

  // packet beats, one a cycle at most
  logic beat_valid_q;
  beat_t beat_q;
  logic [SAT_ADD_W-1:0] saturated_q;
  logic h_phase;
  logic beat_load;

  assign h_phase = in_phase(phase_q, BEAT_FIRST, STEPS);
  assign beat_load = running_q && (good || poison) && (h_phase || phase_q == PHASE_W'(HEAD_PHASE)
      || phase_q == PHASE_W'(ALPHA_PHASE) || phase_q == PHASE_W'(N0_PHASE));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
      saturated_q  <= '0;
    end else begin
      beat_valid_q <= beat_load;
      if (start) saturated_q <= '0;
      else if (running_q && h_phase) begin
        saturated_q <= saturated_q + beat_saturated;
      end
    end
  end

  always_ff @(posedge clk) begin
    beat_q <= '0;
    if (phase_q == PHASE_W'(HEAD_PHASE)) begin
      beat_q.beat <= CHAN_BEAT_W'(0);
      beat_q.data <= head_beat;
    end else if (phase_q == PHASE_W'(ALPHA_PHASE)) begin
      beat_q.beat <= CHAN_BEAT_W'(2);
      beat_q.data <= alpha_beat;
    end else if (phase_q == PHASE_W'(N0_PHASE)) begin
      beat_q.beat <= CHAN_BEAT_W'(1);
      beat_q.data <= n0_beat;
    end else begin
      beat_q.beat <= CHAN_BEAT_W'(CHAN_HDR_BEATS) + CHAN_BEAT_W'(phase_q - PHASE_W'(BEAT_FIRST));
      beat_q.last <= phase_q == PHASE_W'(BEAT_FIRST + STEPS - 1);
      beat_q.data <= h_beat;
    end
  end

  // end of the window
  logic  done_valid_q;
  done_t done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) done_valid_q <= 1'b0;
    else done_valid_q <= running_q && phase_q == PHASE_W'(DONE_PHASE);
  end

  always_ff @(posedge clk) begin
    done_q <= '0;
    done_q.kind <= form_q.kind;
    done_q.job_last <= form_q.job_last;
    done_q.faults <= form_q.faults;
    done_q.tag <= job.tag;
    done_q.layers <= job.header_fault ? '0 : job.layers;
    done_q.n0 <= n0_code;
    done_q.saturated <= saturated_q;
  end

  assign beat_valid_o = beat_valid_q;
  assign beat_o = beat_q;
  assign done_valid_o = done_valid_q;
  assign done_o = done_q;
  assign busy_o = block_valid_i || pending_valid_q || running_q || beat_valid_q || done_valid_q;

  logic form_unused;
  assign form_unused = ^{form_q.job_first, form_q.block_last, form_q.block[BLOCKS_W-1:TAG_W], job.type2,
      job.double_symbol, job.cdm_groups, job.start, job.count, job.layer_group, job.layer_wf, job.layer_wt,
      job.group_used, job.elements};

`ifndef SYNTHESIS

  // checks start at the first edge after reset, since the clock may stand still through it
  logic checks_on_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) checks_on_q <= 1'b0;
    else checks_on_q <= 1'b1;
  end

  if (DONE_PHASE + 1 > WINDOW || RIGHT_W < N0_SCALE_W || RES_W + 2 > LEFT_W) begin : g_schedule_check
    $error("forming schedule or product widths out of range");
  end

  logic [CHAN_BEATS-1:0] beats_seen_q;
  logic [1:0] tokens_open_q;
  logic window_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_seen_q  <= '0;
      tokens_open_q <= '0;
      window_q      <= 1'b0;
    end else begin
      if (start) beats_seen_q <= '0;
      else if (beat_valid_o) beats_seen_q[beat_o.beat] <= 1'b1;
      tokens_open_q <= tokens_open_q + 2'(block_valid_i) - 2'(done_valid_o);
      if (start) window_q <= 1'b1;
      else if (done_valid_o) window_q <= 1'b0;
    end
  end

  hand_overs_one_window_apart :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    block_valid_i |=> !block_valid_i [* (WINDOW - 1)]);

  waiting_token_started_at_hand_over :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    block_valid_i && pending_valid_q |-> start);

  windows_never_overlap :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    start |-> !window_q || done_valid_o);

  done_at_fixed_phase :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    start |-> ##(DONE_PHASE+1) done_valid_o);

  one_done_per_token :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    done_valid_o |-> tokens_open_q != '0 && window_q);

  tokens_in_flight_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) tokens_open_q <= 2'd2);

  beats_within_window :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    beat_valid_o |-> window_q && !done_valid_o && !beats_seen_q[beat_o.beat]);

  beat_index_in_range :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    beat_valid_o |-> int'(beat_o.beat) < CHAN_BEATS
      && beat_o.last == (int'(beat_o.beat) == CHAN_BEATS - 1));

  every_beat_before_done :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    done_valid_o |-> (done_o.kind == TOKEN_REPORT) ? beats_seen_q == '0 : beats_seen_q == '1);

  valids_known :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) !$isunknown(
      {beat_valid_o, done_valid_o}
  ));

  beat_known :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) beat_valid_o |-> !$isunknown(
      beat_o
  ));

  done_known :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) done_valid_o |-> !$isunknown(
      done_o
  ));

  quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !beat_valid_o && !done_valid_o);

`endif

endmodule
