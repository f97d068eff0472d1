module nks_qrd_load
  import nks_qrd_pkg::*;
#(
    parameter type rec_t = nks_qrd_rec_t
) (
    input logic clk,
    input logic rst_n,

    input logic                  enable_i,
    input logic [LLR_FRAC_W-1:0] llr_frac_i,

    input  logic                   chan_tvalid_i,
    output logic                   chan_tready_o,
    input  logic [CHAN_DATA_W-1:0] chan_tdata_i,
    input  logic                   chan_tlast_i,

    output logic              alloc_valid_o,
    output logic [ TAG_W-1:0] alloc_tag_o,
    input  logic              alloc_ready_i,
    input  logic [SLOT_W-1:0] alloc_slot_i,
    input  logic [ SEQ_W-1:0] alloc_seq_i,

    output logic header_err_o,
    output logic framing_err_o,

    input logic ctx_credit_i,
    input logic ord_credit_i,

    output logic       admit_o,
    output rec_t       rec_o,
    output logic [6:0] ctx_free_o,
    output logic       busy_o
);

  localparam int BUFFERS = 2;
  localparam int BUF_W = 1;
  localparam int BEAT_W = $clog2(CHAN_BEATS);
  localparam int BEATS_PER_COL = ANTENNAS / CHAN_PER_BEAT;
  localparam int COL_W = $clog2(LAYERS);
  localparam int LANES = 2 * CHAN_PER_BEAT;
  localparam int ENTRY_W = 2 * IN_W;
  localparam int MAG_W = IN_W + 1;
  localparam int SQUARE_W = 2 * IN_W - 1;
  localparam int PAIR_W = SQUARE_W + 1;
  localparam int RAW_NORM_W = SQUARE_W + $clog2(2 * ANTENNAS);
  localparam int MOD_MAX = 4;
  localparam int CODE_W = N0_W;
  localparam int CODE_LIMIT_LOG = 34;
  localparam int PROD_W = MANT_W + RSQ_W;
  localparam int Y_SPLIT = RSQ_W / 2;
  localparam int PART_HI_W = MANT_W + RSQ_W - Y_SPLIT;
  localparam int PART_LO_W = MANT_W + Y_SPLIT;
  localparam int D0_SHIFT_BASE = 36;
  localparam int SHIFT_W = $clog2(PROD_W);
  localparam int D0_W = IN_W + 1;
  localparam int HALF_W = D0_W + 1;
  localparam int D0_SQUARE_W = 2 * D0_W;
  localparam int CREDIT_W = $clog2(CTX_DEPTH + 1);
  localparam int ORDER_W = $clog2(ORDER_DEPTH + 1);
  localparam int GAP_W = $clog2(WINDOW);

  // Per-buffer block maximum and raw norms hold their final values ACC_DONE cycles after the
  // last beat is taken. The noise of a packet sent without gaps is readable NOISE_READY cycles
  // after it, so the finishing stages wait for the later of the two.
  localparam int ACC_DONE = 4;
  localparam int NOISE_READY = RSQ_LATENCY + 2 - (CHAN_BEATS - 2);
  localparam int NOISE_WAIT = NOISE_READY > ACC_DONE ? NOISE_READY - ACC_DONE : 0;
  localparam int FINISH_STAGES = 6;
  localparam int LOAD_LATENCY = ACC_DONE + NOISE_WAIT + FINISH_STAGES;

  typedef logic [BUF_W-1:0] buf_t;
  typedef logic signed [IN_W-1:0] part_t;

  // packet framing
  logic live_q;
  logic [BEAT_W-1:0] beat_q;
  logic discard_q;
  buf_t wr_q;
  buf_t rd_q;
  logic [BUFFERS-1:0] occupied_q;
  logic [BUFFERS-1:0] complete_q;
  logic first;
  logic accept;
  logic take;
  logic start;
  logic last_beat;
  logic packet_end;
  logic framing;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) live_q <= 1'b0;
    else live_q <= 1'b1;
  end

  assign first = beat_q == '0 && !discard_q;
  assign chan_tready_o = live_q && enable_i
      && (discard_q || !first || (alloc_ready_i && !occupied_q[wr_q]));
  assign accept = chan_tvalid_i && chan_tready_o;
  assign take = accept && !discard_q;
  assign start = take && first;
  assign last_beat = beat_q == BEAT_W'(CHAN_BEATS - 1);
  assign packet_end = take && (chan_tlast_i || last_beat);
  assign framing = take && (chan_tlast_i != last_beat);

  assign alloc_valid_o = start;
  assign alloc_tag_o = chan_tdata_i[CH_TAG_LSB+:TAG_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
      discard_q <= 1'b0;
      wr_q <= '0;
    end else if (accept) begin
      if (discard_q) begin
        if (chan_tlast_i) discard_q <= 1'b0;
      end else begin
        beat_q <= packet_end ? '0 : beat_q + 1'b1;
        if (packet_end) wr_q <= wr_q + 1'b1;
        // a last beat without TLAST completes the packet, and beats up to the next TLAST are dropped
        if (last_beat && !chan_tlast_i) discard_q <= 1'b1;
      end
    end
  end

  // header fields, written as the first beat is taken
  logic [SLOT_W-1:0] slot_q[BUFFERS];
  logic [SEQ_W-1:0] seq_q[BUFFERS];
  logic [TAG_W-1:0] tag_q[BUFFERS];
  logic [LAYERS_W-1:0] layers_q[BUFFERS];
  logic [ANT_W-1:0] antennas_q[BUFFERS];
  logic [MAX_LAYERS-1:0][MOD_W-1:0] mods_q[BUFFERS];
  logic [BUFFERS-1:0] mmse_q;
  logic [BUFFERS-1:0] sort_q;
  logic [K_W-1:0] k_q[BUFFERS];
  logic [PRUNE_W-1:0] prune_q[BUFFERS];
  logic [CLIP_W-1:0] clip_q[BUFFERS];
  logic [LLR_FRAC_W-1:0] frac_q[BUFFERS];

  always_ff @(posedge clk) begin
    for (int b = 0; b < BUFFERS; b++) begin
      if (start && wr_q == buf_t'(b)) begin
        slot_q[b] <= alloc_slot_i;
        seq_q[b] <= alloc_seq_i;
        tag_q[b] <= chan_tdata_i[CH_TAG_LSB+:TAG_W];
        layers_q[b] <= chan_tdata_i[CH_LAYERS_LSB+:LAYERS_W];
        antennas_q[b] <= chan_tdata_i[CH_ANT_LSB+:ANT_W];
        mods_q[b] <= chan_tdata_i[CH_MOD_LSB+:MAX_LAYERS*MOD_W];
        mmse_q[b] <= chan_tdata_i[CH_MMSE_BIT];
        sort_q[b] <= chan_tdata_i[CH_SORT_BIT];
        k_q[b] <= chan_tdata_i[CH_K_LSB+:K_W];
        prune_q[b] <= chan_tdata_i[CH_PRUNE_LSB+:PRUNE_W];
        clip_q[b] <= chan_tdata_i[CH_CLIP_LSB+:CLIP_W];
      end
      // LLR_FRAC as it stands when the last beat is taken
      if (packet_end && wr_q == buf_t'(b)) frac_q[b] <= llr_frac_i;
    end
  end

  // registered beat
  logic s1_valid_q;
  logic s1_end_q;
  logic s1_framing_q;
  buf_t s1_buf_q;
  logic [BEAT_W-1:0] s1_beat_q;
  logic [CHAN_DATA_W-1:0] s1_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q   <= 1'b0;
      s1_end_q     <= 1'b0;
      s1_framing_q <= 1'b0;
    end else begin
      s1_valid_q   <= take;
      s1_end_q     <= packet_end;
      s1_framing_q <= framing;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      s1_buf_q  <= wr_q;
      s1_beat_q <= beat_q;
      s1_data_q <= chan_tdata_i;
    end
  end

  // header checks on beat 0
  logic header_beat;
  logic header_bad;

  assign header_beat = s1_valid_q && s1_beat_q == '0;

  always_comb begin
    logic [LAYERS_W-1:0] layers;
    logic [ANT_W-1:0] antennas;
    logic [MOD_W-1:0] mod;
    layers = s1_data_q[CH_LAYERS_LSB+:LAYERS_W];
    antennas = s1_data_q[CH_ANT_LSB+:ANT_W];
    header_bad = layers == '0 || layers > LAYERS_W'(LAYERS)
        || antennas == '0 || antennas > ANT_W'(ANTENNAS)
        || (!s1_data_q[CH_MMSE_BIT] && {1'b0, antennas} < (ANT_W + 1)'(layers));
    for (int l = 0; l < MAX_LAYERS; l++) begin
      mod = s1_data_q[CH_MOD_LSB+MOD_W*l+:MOD_W];
      if (LAYERS_W'(l) < layers && (mod == '0 || mod > MOD_W'(MOD_MAX))) header_bad = 1'b1;
    end
  end

  assign header_err_o  = header_beat && header_bad;
  assign framing_err_o = s1_framing_q;

  logic [BUFFERS-1:0] fault_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_q <= '0;
    end else begin
      for (int b = 0; b < BUFFERS; b++) begin
        if (start && wr_q == buf_t'(b)) fault_q[b] <= framing;
        else if ((framing && wr_q == buf_t'(b)) || (header_err_o && s1_buf_q == buf_t'(b)))
          fault_q[b] <= 1'b1;
      end
    end
  end

  // noise code and carried alphas
  logic [  CODE_W-1:0] code_q  [BUFFERS];
  logic [ALPHAS_W-1:0] alphas_q[BUFFERS];

  always_ff @(posedge clk) begin
    for (int b = 0; b < BUFFERS; b++) begin
      if (s1_valid_q && s1_buf_q == buf_t'(b) && s1_beat_q == BEAT_W'(1)) begin
        code_q[b] <= s1_data_q[CODE_W-1:0];
      end
      if (s1_valid_q && s1_buf_q == buf_t'(b) && s1_beat_q == BEAT_W'(2)) begin
        alphas_q[b] <= s1_data_q[ALPHAS_W-1:0];
      end
    end
  end

  // inverse square root of the noise code
  // The result is tagged with its buffer and that buffer's allocation parity, so a late result of
  // a packet cut short before its noise returned never lands in the buffer's next packet.
  logic [BUFFERS-1:0] parity_q;
  logic rsq_start;
  logic [NW-1:0] rsq_x;
  logic rsq_valid;
  logic [MANT_W-1:0] rsq_mant;
  logic [EXP_W-1:0] rsq_exp;
  logic [RSQ_W-1:0] rsq_y;
  logic [RSQ_LATENCY-1:0] rsq_pending_q;
  buf_t rsq_buf_q[RSQ_LATENCY];
  logic [RSQ_LATENCY-1:0] rsq_parity_q;
  logic rsq_keep;

  assign rsq_start = s1_valid_q && s1_beat_q == BEAT_W'(1);
  assign rsq_x = NW'(s1_data_q[CODE_W-1:0]);

  nks_qrd_rsqrt u_rsqrt (
      .clk(clk),
      .rst_n(rst_n),
      .valid_i(rsq_start),
      .x_i(rsq_x),
      .valid_o(rsq_valid),
      .mant_o(rsq_mant),
      .exp_o(rsq_exp),
      .y_o(rsq_y)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity_q <= '0;
      rsq_pending_q <= '0;
      rsq_parity_q <= '0;
      for (int d = 0; d < RSQ_LATENCY; d++) rsq_buf_q[d] <= '0;
    end else begin
      for (int b = 0; b < BUFFERS; b++) begin
        if (start && wr_q == buf_t'(b)) parity_q[b] <= !parity_q[b];
      end
      rsq_pending_q <= {rsq_pending_q[RSQ_LATENCY-2:0], rsq_start};
      rsq_buf_q[0]  <= s1_buf_q;
      rsq_parity_q  <= {rsq_parity_q[RSQ_LATENCY-2:0], parity_q[s1_buf_q]};
      for (int d = 1; d < RSQ_LATENCY; d++) rsq_buf_q[d] <= rsq_buf_q[d-1];
    end
  end

  logic rsq_parity;

  assign rsq_parity = parity_q[rsq_buf_q[RSQ_LATENCY-1]];
  assign rsq_keep   = rsq_valid && rsq_parity_q[RSQ_LATENCY-1] == rsq_parity;

  logic [MANT_W-1:0] noise_mant_q[BUFFERS];
  logic [EXP_W-1:0] noise_exp_q[BUFFERS];
  logic [RSQ_W-1:0] noise_y_q[BUFFERS];

  always_ff @(posedge clk) begin
    for (int b = 0; b < BUFFERS; b++) begin
      if (rsq_keep && rsq_buf_q[RSQ_LATENCY-1] == buf_t'(b)) begin
        noise_mant_q[b] <= rsq_mant;
        noise_exp_q[b]  <= rsq_exp;
        noise_y_q[b]    <= rsq_y;
      end
    end
  end

  // matrix entries, squares and magnitudes
  logic s1_matrix;
  logic [COL_W-1:0] s1_col;
  logic [ANT_W-1:0] s1_antenna;
  logic [CHAN_PER_BEAT-1:0] s1_used;

  always_comb begin
    s1_matrix  = 1'b0;
    s1_col     = '0;
    s1_antenna = '0;
    for (int h = 0; h < CHAN_H_BEATS; h++) begin
      if (s1_beat_q == BEAT_W'(CHAN_HDR_BEATS + h)) begin
        s1_matrix  = 1'b1;
        s1_col     = COL_W'(h / BEATS_PER_COL);
        s1_antenna = ANT_W'(CHAN_PER_BEAT * (h % BEATS_PER_COL));
      end
    end
    for (int e = 0; e < CHAN_PER_BEAT; e++) begin
      s1_used[e] = s1_antenna + ANT_W'(e) < antennas_q[s1_buf_q]
          && LAYERS_W'(s1_col) < layers_q[s1_buf_q];
    end
  end

  logic [ENTRY_W-1:0] h_q[BUFFERS][LAYERS][ANTENNAS];

  always_ff @(posedge clk) begin
    for (int b = 0; b < BUFFERS; b++) begin
      for (int l = 0; l < LAYERS; l++) begin
        for (int a = 0; a < ANTENNAS; a++) begin
          if (s1_valid_q && s1_buf_q == buf_t'(b)
              && s1_beat_q == BEAT_W'(CHAN_HDR_BEATS + (l * ANTENNAS + a) / CHAN_PER_BEAT)) begin
            h_q[b][l][a] <= s1_used[a%CHAN_PER_BEAT] ? s1_data_q[ENTRY_W*(a%CHAN_PER_BEAT)+:ENTRY_W]
                : '0;
          end
        end
      end
    end
  end

  logic s2_valid_q;
  logic s2_end_q;
  logic s2_matrix_q;
  buf_t s2_buf_q;
  logic [BEAT_W-1:0] s2_beat_q;
  logic [COL_W-1:0] s2_col_q;
  logic s2_col_first_q;
  logic s2_col_last_q;
  logic [LANES-1:0][SQUARE_W-1:0] s2_square_q;
  logic [LANES-1:0][MAG_W-1:0] s2_mag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
      s2_end_q   <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
      s2_end_q   <= s1_end_q;
    end
  end

  logic [LANES-1:0][SQUARE_W-1:0] s1_square;
  logic [LANES-1:0][MAG_W-1:0] s1_mag;

  always_comb begin
    logic signed [2*IN_W-1:0] part;
    for (int j = 0; j < LANES; j++) begin
      part = (2 * IN_W)'(part_t'(s1_data_q[IN_W*j+:IN_W]));
      s1_square[j] = s1_used[j/2] ? SQUARE_W'(part * part) : '0;
      s1_mag[j] = s1_used[j/2] ? MAG_W'(part < 0 ? -part : part) : '0;
    end
  end

  always_ff @(posedge clk) begin
    s2_matrix_q <= s1_matrix;
    s2_buf_q <= s1_buf_q;
    s2_beat_q <= s1_beat_q;
    s2_col_q <= s1_col;
    s2_col_first_q <= s1_antenna == '0;
    s2_col_last_q <= s1_antenna == ANT_W'(ANTENNAS - CHAN_PER_BEAT);
    s2_square_q <= s1_square;
    s2_mag_q <= s1_mag;
  end

  // pair sums and beat maximum
  logic s3_valid_q;
  logic s3_end_q;
  logic s3_matrix_q;
  buf_t s3_buf_q;
  logic [BEAT_W-1:0] s3_beat_q;
  logic [COL_W-1:0] s3_col_q;
  logic s3_col_first_q;
  logic s3_col_last_q;
  logic [CHAN_PER_BEAT-1:0][PAIR_W-1:0] s3_pair_q;
  logic [MAG_W-1:0] s3_mag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid_q <= 1'b0;
      s3_end_q   <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
      s3_end_q   <= s2_end_q;
    end
  end

  logic [MAG_W-1:0] s2_mag_low;
  logic [MAG_W-1:0] s2_mag_high;

  assign s2_mag_low  = s2_mag_q[0] > s2_mag_q[1] ? s2_mag_q[0] : s2_mag_q[1];
  assign s2_mag_high = s2_mag_q[2] > s2_mag_q[3] ? s2_mag_q[2] : s2_mag_q[3];

  always_ff @(posedge clk) begin
    s3_matrix_q <= s2_matrix_q;
    s3_buf_q <= s2_buf_q;
    s3_beat_q <= s2_beat_q;
    s3_col_q <= s2_col_q;
    s3_col_first_q <= s2_col_first_q;
    s3_col_last_q <= s2_col_last_q;
    for (int e = 0; e < CHAN_PER_BEAT; e++) begin
      s3_pair_q[e] <= PAIR_W'(s2_square_q[2*e]) + PAIR_W'(s2_square_q[2*e+1]);
    end
    s3_mag_q <= s2_mag_low > s2_mag_high ? s2_mag_low : s2_mag_high;
  end

  // column norms and block maximum
  logic s3_matrix;
  logic [RAW_NORM_W-1:0] norm_acc_q;
  logic [MAG_W-1:0] max_acc_q;
  logic [RAW_NORM_W-1:0] norm_acc;
  logic [MAG_W-1:0] max_acc;
  logic [RAW_NORM_W-1:0] raw_norm_q[BUFFERS][LAYERS];
  logic [MAG_W-1:0] block_max_q[BUFFERS];

  assign s3_matrix = s3_valid_q && s3_matrix_q;

  always_comb begin
    logic [MAG_W-1:0] prior;
    norm_acc = (s3_col_first_q ? '0 : norm_acc_q) + RAW_NORM_W'(s3_pair_q[0])
        + RAW_NORM_W'(s3_pair_q[1]);
    prior = s3_beat_q == BEAT_W'(CHAN_HDR_BEATS) ? '0 : max_acc_q;
    max_acc = s3_mag_q > prior ? s3_mag_q : prior;
  end

  always_ff @(posedge clk) begin
    if (s3_matrix) begin
      norm_acc_q <= norm_acc;
      max_acc_q  <= max_acc;
    end
    for (int b = 0; b < BUFFERS; b++) begin
      for (int l = 0; l < LAYERS; l++) begin
        if (s3_matrix && s3_col_last_q && s3_buf_q == buf_t'(b) && s3_col_q == COL_W'(l)) begin
          raw_norm_q[b][l] <= norm_acc;
        end
      end
      if (s3_matrix && s3_buf_q == buf_t'(b) && s3_beat_q == BEAT_W'(CHAN_BEATS - 1)) begin
        block_max_q[b] <= max_acc;
      end
    end
  end

  // wait for the noise
  logic [NOISE_WAIT:0] wait_valid_q;
  buf_t wait_buf_q[NOISE_WAIT+1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_valid_q <= '0;
      for (int d = 0; d <= NOISE_WAIT; d++) wait_buf_q[d] <= '0;
    end else begin
      wait_valid_q[0] <= s3_end_q;
      wait_buf_q[0]   <= s3_buf_q;
      for (int d = 1; d <= NOISE_WAIT; d++) begin
        wait_valid_q[d] <= wait_valid_q[d-1];
        wait_buf_q[d]   <= wait_buf_q[d-1];
      end
    end
  end

  // block shift
  logic f1_valid;
  buf_t f1_buf;
  logic f1_use_d0;
  logic [BS_W-1:0] f1_shift;
  logic [SHIFT_W-1:0] f1_d0_shift;

  assign f1_valid = wait_valid_q[NOISE_WAIT];
  assign f1_buf   = wait_buf_q[NOISE_WAIT];

  always_comb begin
    logic [MAG_W-1:0] block_max;
    logic [CODE_W-1:0] code;
    logic fits;
    block_max = block_max_q[f1_buf];
    code = code_q[f1_buf];
    f1_shift = '0;
    for (int s = 1; s <= BS_MAX; s++) begin
      fits = block_max <= MAG_W'(1) << (IN_W - 1 - s);
      if (mmse_q[f1_buf] && 2 * s > CODE_LIMIT_LOG - CODE_W) begin
        fits = fits && (CODE_W + 1)'(code) <= (CODE_W + 1)'(1) << (CODE_LIMIT_LOG - 2 * s);
      end
      if (fits) f1_shift = BS_W'(s);
    end
    f1_use_d0   = mmse_q[f1_buf] && code != '0;
    // d0 rounds at 36 - En - bs, taken here as a truncation one bit short and a final half add
    f1_d0_shift = SHIFT_W'(D0_SHIFT_BASE - 1) - SHIFT_W'(noise_exp_q[f1_buf]) - SHIFT_W'(f1_shift);
  end

  // noise diagonal d0 and norms
  logic f2_valid_q;
  buf_t f2_buf_q;
  logic f2_use_d0_q;
  logic [BS_W-1:0] f2_shift_q;
  logic [SHIFT_W-1:0] f2_d0_shift_q;
  logic [MANT_W-1:0] f2_mant_q;
  logic [RSQ_W-1:0] f2_y_q;

  logic f3_valid_q;
  buf_t f3_buf_q;
  logic f3_use_d0_q;
  logic [BS_W-1:0] f3_shift_q;
  logic [SHIFT_W-1:0] f3_d0_shift_q;
  logic [PART_HI_W-1:0] f3_part_hi_q;
  logic [PART_LO_W-1:0] f3_part_lo_q;

  logic f4_valid_q;
  buf_t f4_buf_q;
  logic f4_use_d0_q;
  logic [BS_W-1:0] f4_shift_q;
  logic [HALF_W-1:0] f4_half_q;
  logic [PROD_W-1:0] f3_product;
  logic [PROD_W-1:0] f3_scaled;

  logic f5_valid_q;
  buf_t f5_buf_q;
  logic [BS_W-1:0] f5_shift_q;
  logic [D0_W-1:0] f5_d0_q;

  logic f6_valid_q;
  buf_t f6_buf_q;
  logic [BS_W-1:0] f6_shift_q;
  logic [D0_W-1:0] f6_d0_q;
  logic [D0_SQUARE_W-1:0] f6_d0_square_q;
  logic [LAYERS-1:0][NW-1:0] f6_norm_q;

  assign f3_product = (PROD_W'(f3_part_hi_q) << Y_SPLIT) + PROD_W'(f3_part_lo_q);
  assign f3_scaled  = f3_product >> f3_d0_shift_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f2_valid_q <= 1'b0;
      f3_valid_q <= 1'b0;
      f4_valid_q <= 1'b0;
      f5_valid_q <= 1'b0;
      f6_valid_q <= 1'b0;
    end else begin
      f2_valid_q <= f1_valid;
      f3_valid_q <= f2_valid_q;
      f4_valid_q <= f3_valid_q;
      f5_valid_q <= f4_valid_q;
      f6_valid_q <= f5_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    f2_buf_q <= f1_buf;
    f2_use_d0_q <= f1_use_d0;
    f2_shift_q <= f1_shift;
    f2_d0_shift_q <= f1_d0_shift;
    f2_mant_q <= noise_mant_q[f1_buf];
    f2_y_q <= noise_y_q[f1_buf];

    f3_buf_q <= f2_buf_q;
    f3_use_d0_q <= f2_use_d0_q;
    f3_shift_q <= f2_shift_q;
    f3_d0_shift_q <= f2_d0_shift_q;
    f3_part_hi_q <= PART_HI_W'(f2_mant_q) * PART_HI_W'(f2_y_q[RSQ_W-1:Y_SPLIT]);
    f3_part_lo_q <= PART_LO_W'(f2_mant_q) * PART_LO_W'(f2_y_q[Y_SPLIT-1:0]);

    f4_buf_q <= f3_buf_q;
    f4_use_d0_q <= f3_use_d0_q;
    f4_shift_q <= f3_shift_q;
    f4_half_q <= HALF_W'(f3_scaled);

    f5_buf_q <= f4_buf_q;
    f5_shift_q <= f4_shift_q;
    f5_d0_q <= f4_use_d0_q ? D0_W'((f4_half_q + 1'b1) >> 1) : '0;

    f6_buf_q <= f5_buf_q;
    f6_shift_q <= f5_shift_q;
    f6_d0_q <= f5_d0_q;
    f6_d0_square_q <= f5_d0_q * f5_d0_q;
    for (int l = 0; l < LAYERS; l++) begin
      f6_norm_q[l] <= NW'(raw_norm_q[f5_buf_q][l]) << (2 * f5_shift_q);
    end
  end

  logic [BS_W-1:0] shift_q[BUFFERS];
  logic [D0_W-1:0] d0_q[BUFFERS];
  logic [LAYERS-1:0][NW-1:0] norm_q[BUFFERS];

  always_ff @(posedge clk) begin
    for (int b = 0; b < BUFFERS; b++) begin
      if (f6_valid_q && f6_buf_q == buf_t'(b)) begin
        shift_q[b] <= f6_shift_q;
        d0_q[b] <= f6_d0_q;
        for (int l = 0; l < LAYERS; l++) norm_q[b][l] <= f6_norm_q[l] + NW'(f6_d0_square_q);
      end
    end
  end

  // admission
  logic admit;
  logic [GAP_W-1:0] gap_q;
  logic [CREDIT_W-1:0] ctx_credits_q;
  logic [ORDER_W-1:0] ord_credits_q;

  assign admit = complete_q[rd_q] && gap_q == '0 && ctx_credits_q >= CREDIT_W'(DET_BEATS)
      && ord_credits_q != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_q <= '0;
      occupied_q <= '0;
      complete_q <= '0;
      gap_q <= '0;
      ctx_credits_q <= CREDIT_W'(CTX_DEPTH);
      ord_credits_q <= ORDER_W'(ORDER_DEPTH);
    end else begin
      for (int b = 0; b < BUFFERS; b++) begin
        if (start && wr_q == buf_t'(b)) occupied_q[b] <= 1'b1;
        else if (admit && rd_q == buf_t'(b)) occupied_q[b] <= 1'b0;
        if (f6_valid_q && f6_buf_q == buf_t'(b)) complete_q[b] <= 1'b1;
        else if (admit && rd_q == buf_t'(b)) complete_q[b] <= 1'b0;
      end
      if (admit) rd_q <= rd_q + 1'b1;

      if (admit) gap_q <= GAP_W'(WINDOW - 1);
      else if (gap_q != '0) gap_q <= gap_q - 1'b1;

      ctx_credits_q <= ctx_credits_q - (admit ? CREDIT_W'(DET_BEATS) : '0)
          + CREDIT_W'(ctx_credit_i);
      ord_credits_q <= ord_credits_q - ORDER_W'(admit) + ORDER_W'(ord_credit_i);
    end
  end

  assign admit_o = admit;
  assign ctx_free_o = 7'(ctx_credits_q);
  assign busy_o = occupied_q != '0;

  // record of the oldest buffer
  logic [LAYERS-1:0] live_cols;

  always_comb begin
    logic fault;
    logic [BS_W-1:0] shift;
    logic [ENTRY_W-1:0] entry;
    fault = fault_q[rd_q];
    shift = shift_q[rd_q];
    entry = '0;
    for (int l = 0; l < LAYERS; l++) live_cols[l] = !fault && LAYERS_W'(l) < layers_q[rd_q];

    rec_o = '0;
    rec_o.desc.slot = slot_q[rd_q];
    rec_o.desc.seq = seq_q[rd_q];
    rec_o.desc.tag = tag_q[rd_q];
    rec_o.desc.fault = fault;
    rec_o.desc.layers = layers_q[rd_q];
    rec_o.desc.antennas = antennas_q[rd_q];
    rec_o.desc.mods = mods_q[rd_q];
    rec_o.desc.mmse = mmse_q[rd_q];
    rec_o.desc.sort = sort_q[rd_q];
    rec_o.desc.k = k_q[rd_q];
    rec_o.desc.prune = prune_q[rd_q];
    rec_o.desc.clip = clip_q[rd_q];
    rec_o.desc.llr_frac = frac_q[rd_q];
    // fields of beats that a cut packet may never have delivered
    if (!fault) begin
      rec_o.desc.alphas = alphas_q[rd_q];
      rec_o.desc.block_shift = shift_q[rd_q];
      rec_o.desc.noise_zero = code_q[rd_q] == '0;
      rec_o.desc.noise_rsqrt = noise_y_q[rd_q];
      rec_o.desc.noise_exp = noise_exp_q[rd_q];
    end

    for (int l = 0; l < LAYERS; l++) begin
      if (live_cols[l]) begin
        for (int a = 0; a < ANTENNAS; a++) begin
          entry = h_q[rd_q][l][a];
          rec_o.cols[l].comp[a].re = CW'(part_t'(entry[IN_W-1:0])) <<< shift;
          rec_o.cols[l].comp[a].im = CW'(part_t'(entry[ENTRY_W-1:IN_W])) <<< shift;
        end
        rec_o.cols[l].comp[ANTENNAS+l].re = CW'(d0_q[rd_q]);
        rec_o.cols[l].norm = norm_q[rd_q][l];
      end
    end
    rec_o.remaining = live_cols;
  end

`ifndef SYNTHESIS

  // checks start at the first edge after reset, since the clock may stand still through it
  logic checks_on_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) checks_on_q <= 1'b0;
    else checks_on_q <= 1'b1;
  end

  quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !chan_tready_o);

  logic [CHAN_DATA_W:0] chan_beat;
  assign chan_beat = {chan_tdata_i, chan_tlast_i};

  logic chan_stall;
  assign chan_stall = chan_tvalid_i && !chan_tready_o;

  channel_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    chan_stall |=> chan_tvalid_i);

  channel_data_held :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    chan_stall |=> $stable(chan_beat));

  alloc_only_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    alloc_valid_o |-> alloc_ready_i);

  start_into_free_buffer :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) start |-> !occupied_q[wr_q]);

  loading_buffer_held :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    take && !first |-> occupied_q[wr_q] && !complete_q[wr_q]);

  complete_only_occupied :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    (complete_q & ~occupied_q) == '0);

  finish_once :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    f6_valid_q |-> occupied_q[f6_buf_q] && !complete_q[f6_buf_q]);

  noise_result_expected :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    rsq_valid == rsq_pending_q[RSQ_LATENCY-1]);

  admission_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    admit |=> !admit [* WINDOW - 1]);

  context_credit_bounds :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    ctx_credits_q <= CREDIT_W'(CTX_DEPTH));

  order_credit_bounds :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    ord_credits_q <= ORDER_W'(ORDER_DEPTH));

  no_context_credit_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    ctx_credit_i && !admit |-> ctx_credits_q < CREDIT_W'(CTX_DEPTH));

  no_order_credit_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    ord_credit_i && !admit |-> ord_credits_q < ORDER_W'(ORDER_DEPTH));

  header_error_on_first_beat :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    header_err_o |-> s1_beat_q == '0);

  // the noise of a whole packet is in its buffer before the finishing stages read it
  logic [BUFFERS-1:0] noise_ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      noise_ready_q <= '0;
    end else begin
      for (int b = 0; b < BUFFERS; b++) begin
        if (start && wr_q == buf_t'(b)) noise_ready_q[b] <= 1'b0;
        else if (rsq_keep && rsq_buf_q[RSQ_LATENCY-1] == buf_t'(b)) noise_ready_q[b] <= 1'b1;
      end
    end
  end

  noise_ready_when_read :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    f1_valid && !fault_q[f1_buf] |-> noise_ready_q[f1_buf]);

  // working values of an admitted context
  function automatic logic [63:0] column_energy(nks_qrd_cplx_t [EXT_ROWS-1:0] comp);
    logic [63:0] energy;
    energy = '0;
    for (int r = 0; r < EXT_ROWS; r++) begin
      energy += 64'(longint'(comp[r].re) * longint'(comp[r].re));
      energy += 64'(longint'(comp[r].im) * longint'(comp[r].im));
    end
    return energy;
  endfunction

  function automatic logic within_scale(nks_qrd_cplx_t [EXT_ROWS-1:0] comp);
    logic fits;
    fits = 1'b1;
    for (int r = 0; r < EXT_ROWS; r++) begin
      if (int'(comp[r].re) > 32768 || int'(comp[r].re) < -32768) fits = 1'b0;
      if (int'(comp[r].im) > 32768 || int'(comp[r].im) < -32768) fits = 1'b0;
    end
    return fits;
  endfunction

  for (genvar l = 0; l < LAYERS; l++) begin : g_column_check
    logic energy_matches;
    logic scaled;

    assign energy_matches = 64'(rec_o.cols[l].norm) == column_energy(rec_o.cols[l].comp);
    assign scaled = within_scale(rec_o.cols[l].comp);

    norm_is_column_energy :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
      admit && live_cols[l] |-> energy_matches);

    column_within_scale :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
      admit && live_cols[l] |-> scaled);

    for (genvar a = 0; a < ANTENNAS; a++) begin : g_antenna
      h_zero_off_antenna :
      assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
        admit && {1'b0, rec_o.desc.antennas} <= (ANT_W + 1)'(a) |-> rec_o.cols[l].comp[a] == '0);
    end
  end

  // a packet is complete a fixed number of cycles after its last beat
  for (genvar b = 0; b < BUFFERS; b++) begin : g_latency_check
    logic ends;

    assign ends = packet_end && wr_q == buf_t'(b);

    fixed_load_latency :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
      ends |-> !complete_q[b] [* LOAD_LATENCY] ##1 complete_q[b]);
  end

  d0_not_truncated :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    f3_valid_q && f3_use_d0_q && !fault_q[f3_buf_q] |-> (f3_scaled >> HALF_W) == '0);

`endif

endmodule
