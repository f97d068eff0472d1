module nks_qrd_form
  import nks_qrd_pkg::*;
#(
    parameter type rec_t = nks_qrd_rec_t,
    parameter type qrow_t = nks_qrd_qrow_t,
    parameter type info_t = nks_qrd_slot_info_t,
    parameter type cbeat_t = nks_qrd_cbeat_t,
    localparam int Q_ADDR_W = $clog2(SLOTS * LAYERS)
) (
    input logic clk,
    input logic rst_n,

    input logic start_i,
    input rec_t rec_i,

    output logic q_wr_en_o,
    output logic [Q_ADDR_W-1:0] q_wr_addr_o,
    output qrow_t q_wr_data_o,

    output logic  info_valid_o,
    output info_t info_o,

    output logic obeat_valid_o,
    output logic [ORD_DATA_W-1:0] obeat_data_o,

    output logic cbeat_valid_o,
    output cbeat_t cbeat_o,
    output logic [2:0] rank_add_o,
    output logic clamp_add_o,

    output logic busy_o
);

  localparam int POS_W = (LAYERS > 1) ? $clog2(LAYERS) : 1;
  localparam int LANES = DET_PER_BEAT;
  localparam int SOURCES = DET_R_BEATS * LANES;

  // bound path: 9 (|Re| + |Im|) C (2^mod - 1) per entry, one position row a cycle
  localparam int MAG_W = RW + 1;
  localparam int BSCALE_W = 20;
  localparam int BSCALE_LO = BSCALE_W / 2;
  localparam int BSCALE_HI = BSCALE_W - BSCALE_LO;
  localparam int BPART_W = MAG_W + BSCALE_HI;
  localparam int BOUND_W = MAG_W + BSCALE_W + $clog2(LAYERS) + 1;
  localparam int BTERMS = 2 * LAYERS;
  localparam int ELEN_BASE = 34;

  // entry path: R times C, rounded at 16 + e
  localparam int COEF_PARTS = 3;
  localparam int COEF_STEP = (CMOD_W + COEF_PARTS - 1) / COEF_PARTS;
  localparam int EPART_W = RW + COEF_STEP + 1;
  localparam int PROD_W = RW + CMOD_W + 1;
  localparam int ROUND_SHIFT = 16;

  // noise reciprocal
  localparam int NVR_LO = RSQ_W / 2;
  localparam int NVR_HI = RSQ_W - NVR_LO;
  localparam int NVR_PROD_W = 2 * RSQ_W;
  localparam int NVR_SHIFT = 19;
  localparam int SHIFT_CALC_W = 10;

  // schedule, in cycles after start_i
  localparam int BOUND_FIRST = 1;
  localparam int LOAD_FIRST = BOUND_FIRST + LAYERS + 4;
  localparam int LOAD_LAST = LOAD_FIRST + DET_BEATS - 1;
  localparam int OPERAND_FIRST = LOAD_FIRST + DET_HDR_BEATS - 4;
  localparam int E3_FIRST = LOAD_FIRST + DET_HDR_BEATS - 1;
  localparam int QWRITE_FIRST = 1;
  localparam int PHASE_W = $clog2(LOAD_LAST + 1);
  localparam int BEAT_W = $clog2(DET_BEATS);
  localparam int RBEAT_W = (DET_R_BEATS > 1) ? $clog2(DET_R_BEATS) : 1;

  typedef enum logic [2:0] {
    SRC_ZERO,
    SRC_DIAG,
    SRC_RE,
    SRC_IM,
    SRC_IM_NEG
  } source_kind_e;

  typedef struct packed {
    source_kind_e kind;
    logic [POS_W-1:0] row;
    logic [POS_W-1:0] col;
  } source_t;

  typedef source_t [SOURCES-1:0] source_table_t;

  typedef logic signed [RW-1:0] value_t;
  typedef logic [BOUND_W-1:0] bound_t;
  typedef logic signed [EPART_W-1:0] part_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [OUT_W-1:0] entry_t;

  // Packet order of the real triangle. Entry (2k + 1, 2k) lies below the diagonal, and entry
  // (2k, 2k + 1) is the zero imaginary part of the diagonal.
  function automatic source_table_t source_table();
    source_table_t table_value;
    int index;
    table_value = '0;
    index = 0;
    for (int i = 0; i < DET_LEVELS; i++) begin
      for (int j = i; j < DET_LEVELS; j++) begin
        source_t source;
        source.row = POS_W'(i / 2);
        source.col = POS_W'(j / 2);
        if (i / 2 == j / 2) source.kind = (i % 2 == j % 2) ? SRC_DIAG : SRC_ZERO;
        else if (i % 2 == j % 2) source.kind = SRC_RE;
        else source.kind = (i % 2 == 0) ? SRC_IM_NEG : SRC_IM;
        table_value[index] = source;
        index++;
      end
    end
    return table_value;
  endfunction

  localparam source_table_t SOURCE = source_table();

  function automatic logic [CMOD_W-1:0] symbol_scale(logic [MOD_W-1:0] mod);
    logic [CMOD_W-1:0] scale;
    scale = '0;
    for (int bits = 1; bits <= 4; bits++) begin
      if (mod == MOD_W'(bits)) scale = CMOD[bits];
    end
    return scale;
  endfunction

  // the negation of -2^(RW-1) wraps to itself, which read unsigned is its magnitude
  function automatic logic [RW-1:0] magnitude(value_t value);
    return value[RW-1] ? unsigned'(-value) : unsigned'(value);
  endfunction

  // 9 C (2^mod - 1), so that the row sum is 9 B_k
  function automatic logic [BSCALE_W-1:0] bound_scale(logic [MOD_W-1:0] mod);
    return BSCALE_W'(int'(symbol_scale(mod)) * ((1 << mod) - 1) * 9);
  endfunction

  function automatic logic [1:0][BOUND_W-1:0] csa(bound_t a, bound_t b, bound_t c);
    return {(a & b | a & c | b & c) << 1, a ^ b ^ c};
  endfunction

  function automatic logic [1:0][BOUND_W-1:0] reduce(bound_t terms[BTERMS]);
    bound_t part[BTERMS];
    int count;
    int groups;
    int rest;
    part  = terms;
    count = BTERMS;
    for (int level = 0; level < BTERMS; level++) begin
      if (count > 2) begin
        groups = count / 3;
        rest   = count % 3;
        for (int g = 0; g < BTERMS / 3; g++) begin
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
      if (start_i) begin
        running_q <= 1'b1;
        phase_q   <= PHASE_W'(1);
      end else if (running_q) begin
        running_q <= phase_q != PHASE_W'(LOAD_LAST);
        phase_q   <= phase_q + 1'b1;
      end
    end
  end

  function automatic logic in_phase(logic [PHASE_W-1:0] phase, int first, int count);
    return phase >= PHASE_W'(first) && phase < PHASE_W'(first + count);
  endfunction

  // positions of the context
  logic fault;
  logic [LAYERS-1:0] active;
  logic [LAYERS-1:0][MOD_W-1:0] pos_mod;
  logic [ANTENNAS-1:0] antenna_used;

  assign fault = rec_i.desc.fault;

  always_comb begin
    for (int p = 0; p < LAYERS; p++) begin
      active[p]  = !fault && {1'b0, rec_i.desc.layers} > (LAYERS_W + 1)'(p);
      pos_mod[p] = '0;
      for (int layer = 0; layer < LAYERS; layer++) begin
        if (active[p] && rec_i.order[p] == LAYER_IDX_W'(layer)) pos_mod[p] = rec_i.desc.mods[layer];
      end
    end
    for (int a = 0; a < ANTENNAS; a++) begin
      antenna_used[a] = {1'b0, rec_i.desc.antennas} > (ANT_W + 1)'(a);
    end
  end

  // R by position: diagonal real, r(k, order(l)) above it
  value_t pos_re[LAYERS][LAYERS];
  value_t pos_im[LAYERS][LAYERS];

  always_comb begin
    for (int k = 0; k < LAYERS; k++) begin
      for (int l = 0; l < LAYERS; l++) begin
        pos_re[k][l] = '0;
        pos_im[k][l] = '0;
        if (l == k) begin
          pos_re[k][l] = {1'b0, rec_i.rows[k].diag};
        end else if (l > k) begin
          for (int layer = 0; layer < LAYERS; layer++) begin
            if (rec_i.order[l] == LAYER_IDX_W'(layer)) begin
              pos_re[k][l] = rec_i.rows[k].entry[layer].re;
              pos_im[k][l] = rec_i.rows[k].entry[layer].im;
            end
          end
        end
      end
    end
  end

  // Q rows, one a cycle, zero where the position has no layer or is rank-deficient
  logic [POS_W-1:0] qwrite_pos;
  logic qwrite_zero;

  assign qwrite_pos = POS_W'(phase_q - PHASE_W'(QWRITE_FIRST));

  always_comb begin
    qwrite_zero = 1'b1;
    q_wr_data_o = '0;
    for (int p = 0; p < LAYERS; p++) begin
      if (qwrite_pos == POS_W'(p)) begin
        qwrite_zero = !active[p] || rec_i.deficient[p];
        q_wr_data_o = rec_i.qrows[p];
      end
    end
    for (int a = 0; a < ANTENNAS; a++) begin
      if (qwrite_zero || !antenna_used[a]) q_wr_data_o[a] = '0;
    end
  end

  assign q_wr_en_o   = running_q && in_phase(phase_q, QWRITE_FIRST, LAYERS);
  assign q_wr_addr_o = Q_ADDR_W'(rec_i.desc.slot) * Q_ADDR_W'(LAYERS) + Q_ADDR_W'(qwrite_pos);

  // bound operands of one position row
  logic [POS_W-1:0] bound_row;
  logic [LAYERS-1:0][MAG_W-1:0] b0_mag_d;
  logic [LAYERS-1:0][MAG_W-1:0] b0_mag_q;
  logic [LAYERS-1:0][BSCALE_W-1:0] b0_scale_q;

  assign bound_row = POS_W'(phase_q - PHASE_W'(BOUND_FIRST));

  always_comb begin
    for (int l = 0; l < LAYERS; l++) begin
      b0_mag_d[l] = '0;
      for (int k = 0; k <= l; k++) begin
        if (bound_row == POS_W'(k)) begin
          b0_mag_d[l] = MAG_W'(magnitude(pos_re[k][l])) + MAG_W'(magnitude(pos_im[k][l]));
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    b0_mag_q <= b0_mag_d;
    for (int l = 0; l < LAYERS; l++) b0_scale_q[l] <= bound_scale(pos_mod[l]);
  end

  // bound partial products
  logic [LAYERS-1:0][BPART_W-1:0] b1_lo_q;
  logic [LAYERS-1:0][BPART_W-1:0] b1_hi_q;

  always_ff @(posedge clk) begin
    for (int l = 0; l < LAYERS; l++) begin
      b1_lo_q[l] <= BPART_W'(b0_mag_q[l]) * BPART_W'(b0_scale_q[l][BSCALE_LO-1:0]);
      b1_hi_q[l] <= BPART_W'(b0_mag_q[l]) * BPART_W'(b0_scale_q[l][BSCALE_W-1:BSCALE_LO]);
    end
  end

  // row sum in carry-save form, then resolved
  logic [1:0][BOUND_W-1:0] b2_pair_q;
  bound_t b3_sum_q;

  bound_t bound_terms[BTERMS];

  always_comb begin
    for (int l = 0; l < LAYERS; l++) begin
      bound_terms[2*l]   = bound_t'(b1_lo_q[l]);
      bound_terms[2*l+1] = bound_t'(b1_hi_q[l]) << BSCALE_LO;
    end
  end

  always_ff @(posedge clk) begin
    b2_pair_q <= reduce(bound_terms);
    b3_sum_q  <= b2_pair_q[0] + b2_pair_q[1];
  end

  // exponent, the largest over the rows
  // The rows are summed as 9 B_k, because floor(9 B / 8) = B + floor(B / 8). The smallest e
  // with B + floor(B / 8) < 2^(31 + e) is then the bit length of 9 B less 34, or zero.
  logic [EOUT_W-1:0] row_exponent;
  logic [EOUT_W-1:0] exponent_q;

  always_comb begin
    row_exponent = '0;
    for (int i = ELEN_BASE; i < BOUND_W; i++) begin
      if (b3_sum_q[i]) row_exponent = EOUT_W'(i - ELEN_BASE + 1);
    end
  end

  always_ff @(posedge clk) begin
    if (start_i) exponent_q <= '0;
    else if (in_phase(phase_q, BOUND_FIRST + 4, LAYERS) && row_exponent > exponent_q) begin
      exponent_q <= row_exponent;
    end
  end

  // nvr = rnd(Yn^2, 19)
  logic [RSQ_W-1:0] noise_y;
  logic [RSQ_W+NVR_LO-1:0] nvr_lo_q;
  logic [RSQ_W+NVR_HI-1:0] nvr_hi_q;
  logic [NVR_PROD_W-1:0] nvr_square;
  logic [NVR_W-1:0] nvr_q;

  assign noise_y = rec_i.desc.noise_rsqrt;
  assign nvr_square = NVR_PROD_W'(nvr_lo_q) + (NVR_PROD_W'(nvr_hi_q) << NVR_LO);

  always_ff @(posedge clk) begin
    nvr_lo_q <= (RSQ_W + NVR_LO)'(noise_y) * (RSQ_W + NVR_LO)'(noise_y[NVR_LO-1:0]);
    nvr_hi_q <= (RSQ_W + NVR_HI)'(noise_y) * (RSQ_W + NVR_HI)'(noise_y[RSQ_W-1:NVR_LO]);
    nvr_q <= NVR_W'((nvr_square + (NVR_PROD_W'(1) << (NVR_SHIFT - 1))) >> NVR_SHIFT);
  end

  // LLR shift s = 3 + 2 En + 2 bs - 2 e - F, clamped to the header field
  logic signed [SHIFT_CALC_W-1:0] llr_shift;
  logic shift_clamped;
  logic [LLR_SHIFT_W-1:0] shift_field;
  logic [NVR_W-1:0] nvr_field;

  always_comb begin
    llr_shift = SHIFT_CALC_W'(3 + 2 * int'(rec_i.desc.noise_exp) + 2 * int'(rec_i.desc.block_shift)
        - 2 * int'(exponent_q) - int'(rec_i.desc.llr_frac));
    shift_clamped = llr_shift < 0 || llr_shift > SHIFT_CALC_W'(LLR_SHIFT_MAX);
    if (llr_shift < 0) shift_field = '0;
    else if (shift_clamped) shift_field = LLR_SHIFT_W'(LLR_SHIFT_MAX);
    else shift_field = LLR_SHIFT_W'(llr_shift);
    nvr_field = nvr_q;
    if (rec_i.desc.noise_zero) begin
      shift_field = '0;
      nvr_field   = '1;
    end
  end

  // header beats
  logic [CTX_DATA_W-1:0] header0;
  logic [CTX_DATA_W-1:0] header1;

  always_comb begin
    header0 = '0;
    header0[DH_TAG_LSB+:TAG_W] = rec_i.desc.tag;
    header1 = '0;
    if (!fault) begin
      header0[DH_LAYERS_LSB+:LAYERS_W] = rec_i.desc.layers;
      header0[DH_K_LSB+:K_W] = rec_i.desc.k;
      header0[DH_PRUNE_LSB+:PRUNE_W] = rec_i.desc.prune;
      for (int p = 0; p < LAYERS; p++) header0[DH_MOD_LSB+MOD_W*p+:MOD_W] = pos_mod[p];
      header0[DH_NVR_LSB+:NVR_W] = nvr_field;
      header0[DH_CLIP_LSB+:CLIP_W] = rec_i.desc.clip;
      header0[DH_SHIFT_LSB+:LLR_SHIFT_W] = shift_field;
      header1 = rec_i.desc.alphas;
    end
  end

  // order beat and counters
  logic [ORD_DATA_W-1:0] order_beat;
  logic [2:0] rank_count;

  always_comb begin
    order_beat = '0;
    order_beat[ORD_TAG_LSB+:TAG_W] = rec_i.desc.tag;
    rank_count = '0;
    for (int p = 0; p < LAYERS; p++) begin
      if (active[p]) begin
        order_beat[ORD_LAYER_LSB+LAYER_IDX_W*p+:LAYER_IDX_W] = rec_i.order[p];
        rank_count = rank_count + 3'(rec_i.deficient[p]);
      end
    end
  end

  // entry operands, four a cycle in packet order
  logic [RBEAT_W-1:0] operand_beat;
  value_t e0_value_d[LANES];
  logic [CMOD_W-1:0] e0_coef_d[LANES];
  logic [LANES-1:0] e0_negate_d;
  value_t e0_value_q[LANES];
  logic [CMOD_W-1:0] e0_coef_q[LANES];
  logic [LANES-1:0] e0_negate_q;

  assign operand_beat = RBEAT_W'(phase_q - PHASE_W'(OPERAND_FIRST));

  always_comb begin
    source_t source;
    for (int lane = 0; lane < LANES; lane++) begin
      e0_value_d[lane]  = '0;
      e0_coef_d[lane]   = '0;
      e0_negate_d[lane] = 1'b0;
      for (int beat = 0; beat < DET_R_BEATS; beat++) begin
        source = SOURCE[beat*LANES+lane];
        if (operand_beat == RBEAT_W'(beat) && beat * LANES + lane < DET_TRI) begin
          e0_coef_d[lane] = symbol_scale(pos_mod[source.col]);
          unique case (source.kind)
            SRC_DIAG, SRC_RE: e0_value_d[lane] = pos_re[source.row][source.col];
            SRC_IM: e0_value_d[lane] = pos_im[source.row][source.col];
            SRC_IM_NEG: begin
              e0_value_d[lane]  = pos_im[source.row][source.col];
              e0_negate_d[lane] = 1'b1;
            end
            default: e0_coef_d[lane] = '0;
          endcase
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    e0_value_q  <= e0_value_d;
    e0_coef_q   <= e0_coef_d;
    e0_negate_q <= e0_negate_d;
  end

  // entry products from three partial products each
  part_t e1_part_q[LANES][COEF_PARTS];
  logic [LANES-1:0] e1_negate_q;
  prod_t e2_prod_q[LANES];
  logic [LANES-1:0] e2_negate_q;
  prod_t e2_sum[LANES];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      e2_sum[lane] = '0;
      for (int part = 0; part < COEF_PARTS; part++) begin
        e2_sum[lane] += prod_t'(e1_part_q[lane][part]) <<< (part * COEF_STEP);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int part = 0; part < COEF_PARTS; part++) begin
        e1_part_q[lane][part] <=
            e0_value_q[lane] * signed'({1'b0, COEF_STEP'(e0_coef_q[lane] >> (part * COEF_STEP))});
      end
      e2_prod_q[lane] <= e2_sum[lane];
    end
    e1_negate_q <= e0_negate_q;
    e2_negate_q <= e1_negate_q;
  end

  // rnd(p, 16 + e) as floor(p / 2^e), then half an LSB and the fixed 16 bits
  prod_t e3_scaled[LANES];
  entry_t e3_entry_q[LANES];
  logic [LANES-1:0] e3_negate_q;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      e3_scaled[lane] = (e2_prod_q[lane] >>> exponent_q) + prod_t'(1 << (ROUND_SHIFT - 1));
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      e3_entry_q[lane] <= e3_scaled[lane][ROUND_SHIFT+:OUT_W];
    end
    e3_negate_q <= e2_negate_q;
  end

  logic [CTX_DATA_W-1:0] r_beat;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      r_beat[OUT_W*lane+:OUT_W] = e3_negate_q[lane] ? -e3_entry_q[lane] : e3_entry_q[lane];
    end
  end

  // packet beats, DET_BEATS consecutive cycles
  logic [BEAT_W-1:0] load_beat;
  logic cbeat_valid_q;
  cbeat_t cbeat_q;
  logic info_valid_q;
  info_t info_q;
  logic obeat_valid_q;
  logic [ORD_DATA_W-1:0] obeat_q;
  logic [2:0] rank_add_q;
  logic clamp_add_q;

  logic first_load;

  assign load_beat  = BEAT_W'(phase_q - PHASE_W'(LOAD_FIRST));
  assign first_load = running_q && phase_q == PHASE_W'(LOAD_FIRST);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cbeat_valid_q <= 1'b0;
      info_valid_q  <= 1'b0;
      obeat_valid_q <= 1'b0;
      rank_add_q    <= '0;
      clamp_add_q   <= 1'b0;
    end else begin
      cbeat_valid_q <= running_q && in_phase(phase_q, LOAD_FIRST, DET_BEATS);
      info_valid_q  <= first_load;
      obeat_valid_q <= first_load;
      rank_add_q    <= first_load ? rank_count : '0;
      clamp_add_q   <= first_load && !fault && !rec_i.desc.noise_zero && shift_clamped;
    end
  end

  always_ff @(posedge clk) begin
    cbeat_q.slot <= rec_i.desc.slot;
    cbeat_q.seq  <= rec_i.desc.seq;
    cbeat_q.last <= load_beat == BEAT_W'(DET_BEATS - 1);
    if (load_beat == '0) cbeat_q.data <= header0;
    else if (load_beat == BEAT_W'(1)) cbeat_q.data <= header1;
    else cbeat_q.data <= r_beat;

    info_q.slot <= rec_i.desc.slot;
    info_q.fault <= fault;
    info_q.zshift <= ZSHIFT_W'(16) - ZSHIFT_W'(rec_i.desc.block_shift) + ZSHIFT_W'(exponent_q);
    obeat_q <= order_beat;
  end

  assign cbeat_valid_o = cbeat_valid_q;
  assign cbeat_o = cbeat_q;
  assign info_valid_o = info_valid_q;
  assign info_o = info_q;
  assign obeat_valid_o = obeat_valid_q;
  assign obeat_data_o = obeat_q;
  assign rank_add_o = rank_add_q;
  assign clamp_add_o = clamp_add_q;
  assign busy_o = start_i || running_q || cbeat_valid_q;

  logic rec_unused;
  assign rec_unused = ^{rec_i.cols, rec_i.remaining, rec_i.desc.mmse, rec_i.desc.sort};

`ifndef SYNTHESIS

  // checks start at the first edge after reset, since the clock may stand still through it
  logic checks_on_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) checks_on_q <= 1'b0;
    else checks_on_q <= 1'b1;
  end

  logic [BEAT_W:0] beats_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) beats_seen_q <= '0;
    else if (start_i) beats_seen_q <= '0;
    else if (cbeat_valid_o) beats_seen_q <= beats_seen_q + 1'b1;
  end

  start_only_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    start_i |-> !running_q && !cbeat_valid_q);

  record_held_while_running :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    checks_on_q && running_q |-> $stable(rec_i));

  first_beat_at_fixed_latency :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    start_i |-> ##(LOAD_FIRST + 1) cbeat_valid_o && info_valid_o && obeat_valid_o);

  beats_consecutive :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    cbeat_valid_o && !cbeat_o.last |=> cbeat_valid_o);

  last_on_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    cbeat_valid_o |-> cbeat_o.last == (beats_seen_q == (BEAT_W + 1)'(DET_BEATS - 1)));

  q_rows_before_packet :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    q_wr_en_o |-> !cbeat_valid_o);

  counters_with_first_beat :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    rank_add_o != '0 || clamp_add_o |-> info_valid_o && !info_o.fault);

  for (genvar lane = 0; lane < LANES; lane++) begin : g_entry_check
    prod_t rounded;
    assign rounded = e3_scaled[lane] >>> ROUND_SHIFT;

    entry_fits :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) running_q && in_phase(
        phase_q, E3_FIRST, DET_R_BEATS
    ) |-> rounded >= -(prod_t'(1) <<< (OUT_W - 1)) && rounded < (prod_t'(1) <<< (OUT_W - 1)));
  end

  quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !cbeat_valid_o && !q_wr_en_o && !info_valid_o
      && !obeat_valid_o);

  source_read_in_range :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) running_q && in_phase(
      phase_q, OPERAND_FIRST, DET_R_BEATS
  ) |-> (32'(operand_beat) + 1) * LANES <= SOURCES);

  if (LOAD_LAST >= WINDOW) begin : g_window_check
    $error("the packet must be formed within one admission window");
  end

  if (OPERAND_FIRST <= QWRITE_FIRST || BOUND_W > ELEN_BASE + EOUT_MAX) begin : g_schedule_check
    $error("entry schedule or bound width out of range");
  end

  // the steps already leave unused Q entries at zero
  for (genvar p = 0; p < LAYERS; p++) begin : g_qrow_zero_check
    q_row_zero_off_context :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
      running_q && (!active[p] || rec_i.deficient[p]) |-> rec_i.qrows[p] == '0);

    for (genvar a = 0; a < ANTENNAS; a++) begin : g_antenna
      q_entry_zero_off_antenna :
      assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
        running_q && !antenna_used[a] |-> rec_i.qrows[p][a] == '0);
    end
  end

`endif

endmodule
