module nks_ctx_load
  import nks_pkg::*;
#(
    parameter nks_cfg_t CFG = NKS_CFG,
    parameter type slot_t = nks_slot_t,
    parameter type tab_t = nks_row_tab_t
) (
    input logic clk,
    input logic rst_n,

    input logic                               accept_en_i,
    input logic [MAX_LEVELS-1:0][ALPHA_W-1:0] alpha_i,

    input  logic                  ctx_tvalid,
    output logic                  ctx_tready,
    input  logic [CTX_DATA_W-1:0] ctx_tdata,
    input  logic                  ctx_tlast,

    input  logic              alloc_free_i,
    input  logic [SLOT_W-1:0] alloc_ptr_i,
    output logic              alloc_o,
    output logic              open_o,
    output logic [SLOT_W-1:0] open_slot_o,
    output logic              err_header_o,
    output logic              err_framing_o,

    output slot_t slot_o[SLOTS],
    output tab_t  tab_o [SLOTS][MAX_LEVELS]
);

  localparam int LEVELS = int'(CFG.levels);
  localparam int LAYERS = int'(CFG.layers);
  localparam int K_MAX = int'(CFG.k_max);
  localparam int ENTRIES = LEVELS * (LEVELS + 1) / 2;
  localparam int OFF_ENTRIES = LEVELS * (LEVELS - 1) / 2;
  localparam int OFF_MAX = MAX_LEVELS * (MAX_LEVELS - 1) / 2;
  localparam int R_BEATS = (ENTRIES + R_PER_BEAT - 1) / R_PER_BEAT;
  localparam int BEATS = HDR_BEATS + R_BEATS;
  localparam int BEAT_W = $clog2(BEATS);
  localparam int MAP_W = 8;
  localparam int ROW_W = $clog2(MAX_LEVELS);
  localparam int MULT_BITS = $clog2(NUM_MULT) + 1;
  localparam int LOW_W = 8;
  localparam int HIGH_W = DIAG_W - LOW_W;
  localparam int SQUARE_W = 2 * DIAG_W;
  localparam int PROD_W = ALPHA_W + FRAC_W;
  localparam int CLIP_MAX = 127;
  localparam int MOD_MAX = 4;

  // tables are written up to three edges after a beat, so a slot opens three edges after its last
  // beat and never changes while it is open
  localparam int OPEN_DELAY = 3;

  typedef logic [MAX_LEVELS-1:0][MAP_W-1:0] row_map_t;
  typedef logic [OFF_MAX-1:0][MAP_W-1:0] off_map_t;
  typedef logic [MAX_LEVELS-1:0][MAX_LEVELS-1:0][MAP_W-1:0] col_map_t;

  // placement of R entries in the packet
  function automatic int entry_index(int row, int col);
    int index;
    index = 0;
    for (int i = 0; i < row; i++) index += LEVELS - i;
    return index + col - row;
  endfunction

  function automatic int entry_beat(int row, int col);
    return HDR_BEATS + entry_index(row, col) / R_PER_BEAT;
  endfunction

  function automatic int entry_lane(int row, int col);
    return entry_index(row, col) % R_PER_BEAT;
  endfunction

  // entries of one kind that share a beat go to units 0, 1, ...
  function automatic int diag_unit(int row);
    int position;
    position = 0;
    for (int k = 0; k < row; k++) if (entry_beat(k, k) == entry_beat(row, row)) position++;
    return position;
  endfunction

  function automatic int sub_unit(int row);
    int position;
    position = 0;
    for (int k = 1; k < row; k++) if (entry_beat(k - 1, k) == entry_beat(row - 1, row)) position++;
    return position;
  endfunction

  function automatic int diag_units();
    int total;
    total = 1;
    for (int j = 0; j < LEVELS; j++) if (diag_unit(j) >= total) total = diag_unit(j) + 1;
    return total;
  endfunction

  function automatic int sub_units();
    int total;
    total = 1;
    for (int j = 1; j < LEVELS; j++) if (sub_unit(j) >= total) total = sub_unit(j) + 1;
    return total;
  endfunction

  function automatic row_map_t diag_map(bit lane);
    row_map_t map;
    map = '0;
    for (int j = 0; j < LEVELS; j++) map[j] = MAP_W'(lane ? entry_lane(j, j) : entry_beat(j, j));
    return map;
  endfunction

  function automatic row_map_t diag_unit_map();
    row_map_t map;
    map = '0;
    for (int j = 0; j < LEVELS; j++) map[j] = MAP_W'(diag_unit(j));
    return map;
  endfunction

  function automatic row_map_t sub_map(bit lane);
    row_map_t map;
    map = '0;
    for (int j = 1; j < LEVELS; j++) begin
      map[j] = MAP_W'(lane ? entry_lane(j - 1, j) : entry_beat(j - 1, j));
    end
    return map;
  endfunction

  function automatic row_map_t sub_unit_map();
    row_map_t map;
    map = '0;
    for (int j = 1; j < LEVELS; j++) map[j] = MAP_W'(sub_unit(j));
    return map;
  endfunction

  // off-diagonal entries o, row by row
  function automatic off_map_t off_map(bit lane);
    off_map_t map;
    int o;
    map = '0;
    o   = 0;
    for (int i = 0; i < LEVELS; i++) begin
      for (int j = i + 1; j < LEVELS; j++) begin
        map[o] = MAP_W'(lane ? entry_lane(i, j) : entry_beat(i, j));
        o++;
      end
    end
    return map;
  endfunction

  function automatic col_map_t col_entry_map();
    col_map_t map;
    int o;
    map = '0;
    o   = 0;
    for (int i = 0; i < LEVELS; i++) begin
      for (int j = i + 1; j < LEVELS; j++) begin
        map[j][i] = MAP_W'(o);
        o++;
      end
    end
    return map;
  endfunction

  localparam int DIAG_UNITS = diag_units();
  localparam int SUB_UNITS = sub_units();
  localparam row_map_t DIAG_BEAT = diag_map(1'b0);
  localparam row_map_t DIAG_LANE = diag_map(1'b1);
  localparam row_map_t DIAG_UNIT = diag_unit_map();
  localparam row_map_t SUB_BEAT = sub_map(1'b0);
  localparam row_map_t SUB_LANE = sub_map(1'b1);
  localparam row_map_t SUB_UNIT = sub_unit_map();
  localparam off_map_t OFF_BEAT = off_map(1'b0);
  localparam off_map_t OFF_LANE = off_map(1'b1);
  localparam col_map_t COL_ENTRY = col_entry_map();

  // constant multiples by shifted adds
  function automatic mult_t diag_multiple(logic [DIAG_W-1:0] diag, int k);
    mult_t value;
    value = '0;
    for (int b = 0; b < MULT_BITS; b++) if (k[b]) value = value + (mult_t'(diag) << b);
    return value;
  endfunction

  function automatic sub_t odd_multiple(rval_t r, int k);
    sub_t value;
    value = '0;
    for (int b = 0; b < MULT_BITS; b++) if (k[b]) value = value + (sub_t'(r) <<< b);
    return value;
  endfunction

  // packet framing
  logic [BEAT_W-1:0] beat_q;
  logic discard_q;
  logic [SLOT_W-1:0] cur_slot_q;
  logic first;
  logic accept;
  logic take;
  logic last_beat;
  logic packet_end;
  logic framing;
  logic [SLOT_W-1:0] beat_slot;

  assign first = beat_q == '0 && !discard_q;
  assign ctx_tready = accept_en_i && (discard_q || !first || alloc_free_i);
  assign accept = ctx_tvalid && ctx_tready;
  assign take = accept && !discard_q;
  assign last_beat = beat_q == BEAT_W'(BEATS - 1);
  assign packet_end = take && (ctx_tlast || last_beat);
  assign framing = take && (ctx_tlast != last_beat);
  assign beat_slot = first ? alloc_ptr_i : cur_slot_q;
  assign alloc_o = take && first;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
      discard_q <= 1'b0;
      cur_slot_q <= '0;
    end else if (accept) begin
      if (discard_q) begin
        if (ctx_tlast) discard_q <= 1'b0;
      end else begin
        cur_slot_q <= beat_slot;
        beat_q <= packet_end ? '0 : beat_q + 1'b1;
        // a last beat without TLAST completes the slot, and the beats up to the next TLAST are dropped
        if (last_beat && !ctx_tlast) discard_q <= 1'b1;
      end
    end
  end

  // header of the packet being loaded
  logic [LAYERS_W-1:0] hdr_layers_q;
  logic [ PRUNE_W-1:0] hdr_prune_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_layers_q <= '0;
      hdr_prune_q  <= '0;
    end else if (alloc_o) begin
      hdr_layers_q <= ctx_tdata[HDR_LAYERS_LSB+:LAYERS_W];
      hdr_prune_q  <= ctx_tdata[HDR_PRUNE_LSB+:PRUNE_W];
    end
  end

  // registered beat
  logic beat_valid_q;
  logic [BEAT_W-1:0] beat_index_q;
  logic [SLOT_W-1:0] beat_slot_q;
  logic [CTX_DATA_W-1:0] beat_data_q;
  logic framing_q;
  logic [MAX_LEVELS-1:0][ALPHA_W-1:0] alpha_snap_q;
  logic [OPEN_DELAY-1:0] open_valid_q;
  logic [SLOT_W-1:0] open_slot_q[OPEN_DELAY];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
      beat_index_q <= '0;
      beat_slot_q <= '0;
      framing_q <= 1'b0;
      open_valid_q <= '0;
      for (int d = 0; d < OPEN_DELAY; d++) open_slot_q[d] <= '0;
    end else begin
      beat_valid_q <= take;
      framing_q <= framing;
      if (take) begin
        beat_index_q <= beat_q;
        beat_slot_q  <= beat_slot;
      end

      open_valid_q   <= {open_valid_q[OPEN_DELAY-2:0], packet_end};
      open_slot_q[0] <= beat_slot;
      for (int d = 1; d < OPEN_DELAY; d++) open_slot_q[d] <= open_slot_q[d-1];
    end
  end

  always_ff @(posedge clk) begin
    if (take) beat_data_q <= ctx_tdata;
    // prune mode 1 takes the ALPHA registers as they stand when beat 1 is accepted
    if (take && beat_q == BEAT_W'(1)) alpha_snap_q <= alpha_i;
  end

  assign open_o = open_valid_q[OPEN_DELAY-1];
  assign open_slot_o = open_slot_q[OPEN_DELAY-1];

  logic hdr_beat;
  logic alpha_beat;
  logic r_beat;
  rval_t entry[R_PER_BEAT];

  assign hdr_beat = beat_valid_q && beat_index_q == '0;
  assign alpha_beat = beat_valid_q && beat_index_q == BEAT_W'(1);
  assign r_beat = beat_valid_q && beat_index_q >= BEAT_W'(HDR_BEATS);

  always_comb begin
    for (int p = 0; p < R_PER_BEAT; p++) entry[p] = beat_data_q[R_W*p+:R_W];
  end

  // header checks
  logic [LAYERS_W-1:0] head_layers;
  logic [K_W-1:0] head_k;
  logic [PRUNE_W-1:0] head_prune;
  logic [CLIP_W-1:0] head_clip;
  logic head_bad;

  assign head_layers = beat_data_q[HDR_LAYERS_LSB+:LAYERS_W];
  assign head_k = beat_data_q[HDR_K_LSB+:K_W];
  assign head_prune = beat_data_q[HDR_PRUNE_LSB+:PRUNE_W];
  assign head_clip = beat_data_q[HDR_CLIP_LSB+:CLIP_W];

  always_comb begin
    logic [MOD_W-1:0] mod;
    head_bad = head_layers == '0 || head_layers > LAYERS_W'(LAYERS)
        || head_k == '0 || head_k > K_W'(K_MAX)
        || head_prune == PRUNE_RESERVED
        || head_clip == '0 || head_clip > CLIP_W'(CLIP_MAX);
    for (int l = 0; l < MAX_LAYERS; l++) begin
      mod = beat_data_q[HDR_MOD_LSB+MOD_W*l+:MOD_W];
      if (LAYERS_W'(l) < head_layers && (mod == '0 || mod > MOD_W'(MOD_MAX))) head_bad = 1'b1;
    end
  end

  // diagonal entries, sign check and raise
  logic [DIAG_UNITS-1:0] diag_valid;
  logic [DIAG_UNITS-1:0] diag_active;
  logic [DIAG_UNITS-1:0] diag_negative;
  logic [DIAG_UNITS-1:0] diag_raise;
  logic [ROW_W-1:0] diag_row[DIAG_UNITS];
  rval_t diag_value[DIAG_UNITS];
  logic diag_bad;

  always_comb begin
    for (int u = 0; u < DIAG_UNITS; u++) begin
      diag_valid[u] = 1'b0;
      diag_row[u]   = '0;
      diag_value[u] = '0;
      for (int j = 0; j < LEVELS; j++) begin
        if (r_beat && DIAG_UNIT[j] == MAP_W'(u) && beat_index_q == DIAG_BEAT[j][BEAT_W-1:0]) begin
          diag_valid[u] = 1'b1;
          diag_row[u]   = ROW_W'(j);
          diag_value[u] = entry[int'(DIAG_LANE[j])];
        end
      end
      diag_active[u] = diag_valid[u] && {1'b0, diag_row[u]} < {hdr_layers_q, 1'b0};
      diag_negative[u] = diag_value[u] < 0;
      diag_raise[u] = diag_value[u] < rval_t'(DIAG_MIN);
    end
  end

  assign diag_bad = |(diag_active & diag_negative);

  logic [DIAG_UNITS-1:0] d1_valid_q;
  logic [ROW_W-1:0] d1_row_q[DIAG_UNITS];
  logic [SLOT_W-1:0] d1_slot_q[DIAG_UNITS];
  logic [DIAG_W-1:0] d1_diag_q[DIAG_UNITS];
  logic [DIAG_UNITS-1:0] d2_valid_q;
  logic [ROW_W-1:0] d2_row_q[DIAG_UNITS];
  logic [SLOT_W-1:0] d2_slot_q[DIAG_UNITS];
  logic [2*HIGH_W-1:0] d2_high_q[DIAG_UNITS];
  logic [HIGH_W+LOW_W-1:0] d2_cross_q[DIAG_UNITS];
  logic [2*LOW_W-1:0] d2_low_q[DIAG_UNITS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d1_valid_q <= '0;
      d2_valid_q <= '0;
    end else begin
      d1_valid_q <= diag_valid;
      d2_valid_q <= d1_valid_q;
    end
  end

  // r^2 from three part products, summed as the step is written
  always_ff @(posedge clk) begin
    for (int u = 0; u < DIAG_UNITS; u++) begin
      d1_row_q[u]   <= diag_row[u];
      d1_slot_q[u]  <= beat_slot_q;
      d1_diag_q[u]  <= diag_raise[u] ? DIAG_W'(DIAG_MIN) : diag_value[u][DIAG_W-1:0];

      d2_row_q[u]   <= d1_row_q[u];
      d2_slot_q[u]  <= d1_slot_q[u];
      d2_high_q[u]  <= d1_diag_q[u][DIAG_W-1:LOW_W] * d1_diag_q[u][DIAG_W-1:LOW_W];
      d2_cross_q[u] <= d1_diag_q[u][DIAG_W-1:LOW_W] * d1_diag_q[u][LOW_W-1:0];
      d2_low_q[u]   <= d1_diag_q[u][LOW_W-1:0] * d1_diag_q[u][LOW_W-1:0];
    end
  end

  mult_t [NUM_MULT-1:0] diag_mult[DIAG_UNITS];
  step_t diag_step[DIAG_UNITS];

  always_comb begin
    logic [SQUARE_W-1:0] square;
    for (int u = 0; u < DIAG_UNITS; u++) begin
      for (int k = 0; k < NUM_MULT; k++) diag_mult[u][k] = diag_multiple(d1_diag_q[u], k + 1);

      square = (SQUARE_W'(d2_high_q[u]) << (2 * LOW_W)) + (SQUARE_W'(d2_cross_q[u]) << (LOW_W + 1))
          + SQUARE_W'(d2_low_q[u]);
      diag_step[u] = STEP_W'(square) << 3;
    end
  end

  // sub-diagonal entries
  logic [SUB_UNITS-1:0] sub_valid;
  logic [ROW_W-1:0] sub_row[SUB_UNITS];
  rval_t sub_value[SUB_UNITS];

  always_comb begin
    for (int u = 0; u < SUB_UNITS; u++) begin
      sub_valid[u] = 1'b0;
      sub_row[u]   = '0;
      sub_value[u] = '0;
      for (int j = 1; j < LEVELS; j++) begin
        if (r_beat && SUB_UNIT[j] == MAP_W'(u) && beat_index_q == SUB_BEAT[j][BEAT_W-1:0]) begin
          sub_valid[u] = 1'b1;
          sub_row[u]   = ROW_W'(j);
          sub_value[u] = entry[int'(SUB_LANE[j])];
        end
      end
    end
  end

  logic [SUB_UNITS-1:0] s1_valid_q;
  logic [ROW_W-1:0] s1_row_q[SUB_UNITS];
  logic [SLOT_W-1:0] s1_slot_q[SUB_UNITS];
  rval_t s1_value_q[SUB_UNITS];
  sub_t [NUM_ODD-1:0] sub_mult[SUB_UNITS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) s1_valid_q <= '0;
    else s1_valid_q <= sub_valid;
  end

  always_ff @(posedge clk) begin
    for (int u = 0; u < SUB_UNITS; u++) begin
      s1_row_q[u]   <= sub_row[u];
      s1_slot_q[u]  <= beat_slot_q;
      s1_value_q[u] <= sub_value[u];
    end
  end

  always_comb begin
    for (int u = 0; u < SUB_UNITS; u++) begin
      for (int t = 0; t < NUM_ODD; t++) sub_mult[u][t] = odd_multiple(s1_value_q[u], 2 * t + 1);
    end
  end

  // threshold coefficients, row j at active depth 2n - j
  logic c1_valid_q;
  logic [SLOT_W-1:0] c1_slot_q;
  logic c1_on_q;
  logic [MAX_LEVELS-1:0] c1_active_q;
  logic [MAX_LEVELS-1:0][ALPHA_W-1:0] c1_alpha_q;
  logic [MAX_LEVELS-1:0][FRAC_W-1:0] c1_frac_q;
  logic c2_valid_q;
  logic [SLOT_W-1:0] c2_slot_q;
  logic c2_on_q;
  logic [MAX_LEVELS-1:0] c2_active_q;
  logic [MAX_LEVELS-1:0][PROD_W-1:0] c2_prod_q;
  logic [MAX_LEVELS-1:0][ALPHA_W-1:0] alpha_pick;
  logic [MAX_LEVELS-1:0] row_active;
  logic [MAX_LEVELS-1:0][ALPHA_W-1:0] row_alpha;
  logic [MAX_LEVELS-1:0][FRAC_W-1:0] row_frac;
  logic [MAX_LEVELS-1:0][COEF_W-1:0] row_coef;

  assign alpha_pick = hdr_prune_q == PRUNE_HEADER ? beat_data_q : alpha_snap_q;

  always_comb begin
    for (int j = 0; j < MAX_LEVELS; j++) begin
      row_active[j] = 1'b0;
      row_alpha[j]  = '0;
      row_frac[j]   = '0;
      for (int n = 1; n <= LAYERS; n++) begin
        if (hdr_layers_q == LAYERS_W'(n) && j < 2 * n) begin
          row_active[j] = 1'b1;
          row_alpha[j]  = alpha_pick[2*n-1-j];
          row_frac[j]   = depth_frac(2 * n - j, n);
        end
      end

      row_coef[j] = c2_on_q && c2_active_q[j]
          ? COEF_W'((c2_prod_q[j] + PROD_W'(1 << (COEF_W - 1))) >> COEF_W) : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c1_valid_q <= 1'b0;
      c2_valid_q <= 1'b0;
    end else begin
      c1_valid_q <= alpha_beat;
      c2_valid_q <= c1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    c1_slot_q <= beat_slot_q;
    c1_on_q <= hdr_prune_q == PRUNE_DEFAULT || hdr_prune_q == PRUNE_HEADER;
    c1_active_q <= row_active;
    c1_alpha_q <= row_alpha;
    c1_frac_q <= row_frac;

    c2_slot_q <= c1_slot_q;
    c2_on_q <= c1_on_q;
    c2_active_q <= c1_active_q;
    for (int j = 0; j < MAX_LEVELS; j++) c2_prod_q[j] <= c1_alpha_q[j] * c1_frac_q[j];
  end

  // slot fields and poison
  slot_t slot_q[SLOTS];
  logic poison;
  logic err_header_q;
  logic err_framing_q;

  assign poison = (hdr_beat && head_bad) || diag_bad || framing_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < SLOTS; s++) slot_q[s] <= '0;
      err_header_q  <= 1'b0;
      err_framing_q <= 1'b0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        // tag is written with the allocation because binding compares it from the next cycle
        if (alloc_o && alloc_ptr_i == SLOT_W'(s)) begin
          slot_q[s].poisoned <= 1'b0;
          slot_q[s].tag <= ctx_tdata[HDR_TAG_LSB+:TAG_W];
          slot_q[s].layers <= ctx_tdata[HDR_LAYERS_LSB+:LAYERS_W];
          slot_q[s].k <= ctx_tdata[HDR_K_LSB+:K_W];
          slot_q[s].prune <= ctx_tdata[HDR_PRUNE_LSB+:PRUNE_W] == PRUNE_DEFAULT
              || ctx_tdata[HDR_PRUNE_LSB+:PRUNE_W] == PRUNE_HEADER;
          for (int l = 0; l < MAX_LAYERS; l++) begin
            slot_q[s].mods[l] <= LAYERS_W'(l) < ctx_tdata[HDR_LAYERS_LSB+:LAYERS_W]
                ? ctx_tdata[HDR_MOD_LSB+MOD_W*l+:MOD_W] : '0;
          end
          slot_q[s].nvr <= ctx_tdata[HDR_NVR_LSB+:NVR_W];
          slot_q[s].clip <= ctx_tdata[HDR_CLIP_LSB+:CLIP_W];
          slot_q[s].llr_shift <= ctx_tdata[HDR_SHIFT_LSB+:SHIFT_W];
        end else if (poison && beat_slot_q == SLOT_W'(s)) begin
          slot_q[s].poisoned <= 1'b1;
        end
      end
      err_header_q  <= (hdr_beat && head_bad) || diag_bad;
      err_framing_q <= framing_q;
    end
  end

  assign err_header_o  = err_header_q;
  assign err_framing_o = err_framing_q;

  // table storage, written only while the slot loads
  mult_t [NUM_MULT-1:0] mult_q[SLOTS][LEVELS];
  step_t step_q[SLOTS][LEVELS];
  logic [COEF_W-1:0] coef_q[SLOTS][LEVELS];
  sub_t [NUM_ODD-1:0] sub_q[SLOTS][LEVELS];
  rval_t col_q[SLOTS][OFF_MAX];

  logic [LEVELS-1:0] mult_we[SLOTS];
  logic [LEVELS-1:0] step_we[SLOTS];
  logic [LEVELS-1:0] coef_we[SLOTS];
  logic [LEVELS-1:0] sub_we[SLOTS];
  logic [OFF_MAX-1:0] col_we[SLOTS];

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      for (int j = 0; j < LEVELS; j++) begin
        mult_we[s][j] = d1_valid_q[int'(DIAG_UNIT[j])] && d1_row_q[int'(DIAG_UNIT[j])] == ROW_W'(j)
            && d1_slot_q[int'(DIAG_UNIT[j])] == SLOT_W'(s);
        step_we[s][j] = d2_valid_q[int'(DIAG_UNIT[j])] && d2_row_q[int'(DIAG_UNIT[j])] == ROW_W'(j)
            && d2_slot_q[int'(DIAG_UNIT[j])] == SLOT_W'(s);
        coef_we[s][j] = c2_valid_q && c2_slot_q == SLOT_W'(s);
        sub_we[s][j] = j > 0 && s1_valid_q[int'(SUB_UNIT[j])]
            && s1_row_q[int'(SUB_UNIT[j])] == ROW_W'(j) && s1_slot_q[int'(SUB_UNIT[j])] == SLOT_W'(s);
      end
      for (int o = 0; o < OFF_MAX; o++) begin
        col_we[s][o] = o < OFF_ENTRIES && r_beat && beat_slot_q == SLOT_W'(s)
            && beat_index_q == OFF_BEAT[o][BEAT_W-1:0];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      for (int j = 0; j < LEVELS; j++) begin
        if (mult_we[s][j]) mult_q[s][j] <= diag_mult[int'(DIAG_UNIT[j])];
        if (step_we[s][j]) step_q[s][j] <= diag_step[int'(DIAG_UNIT[j])];
        if (coef_we[s][j]) coef_q[s][j] <= row_coef[j];
        if (sub_we[s][j]) sub_q[s][j] <= sub_mult[int'(SUB_UNIT[j])];
      end
      for (int o = 0; o < OFF_MAX; o++) begin
        if (col_we[s][o]) col_q[s][o] <= entry[int'(OFF_LANE[o])];
      end
    end
  end

  // slot and table views
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      slot_o[s] = slot_q[s];
      for (int j = 0; j < MAX_LEVELS; j++) begin
        tab_o[s][j] = '0;
        if (j < LEVELS) begin
          tab_o[s][j].active = slot_q[s].layers > LAYERS_W'(j / 2);
          tab_o[s][j].mod = tab_o[s][j].active ? slot_q[s].mods[j/2] : '0;
          tab_o[s][j].mult = mult_q[s][j];
          tab_o[s][j].step = step_q[s][j];
          tab_o[s][j].coef = coef_q[s][j];
          if (j > 0) tab_o[s][j].sub = sub_q[s][j];
          for (int i = 0; i < j; i++) tab_o[s][j].col[i] = col_q[s][int'(COL_ENTRY[j][i])];
        end
      end
    end
  end

`ifndef SYNTHESIS

  // checks start at the first edge after reset, since the clock may stand still through it
  // look-back properties sample the flag in the body too, as disable iff sees it set at that edge
  logic checks_on_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) checks_on_q <= 1'b0;
    else checks_on_q <= 1'b1;
  end

  logic [SLOTS-1:0] loading_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loading_q <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (alloc_o && alloc_ptr_i == SLOT_W'(s)) loading_q[s] <= 1'b1;
        else if (open_o && open_slot_o == SLOT_W'(s)) loading_q[s] <= 1'b0;
      end
    end
  end

  // a slot may change only in the cycle after its allocation or while it loads
  slot_t slot_last_q[SLOTS];
  logic [SLOTS-1:0] writable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writable_q <= '1;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        writable_q[s] <= loading_q[s] || (alloc_o && alloc_ptr_i == SLOT_W'(s));
      end
    end
  end

  always_ff @(posedge clk) slot_last_q <= slot_q;

  quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !ctx_tready);

  logic [CTX_DATA_W:0] ctx_beat;
  assign ctx_beat = {ctx_tdata, ctx_tlast};

  logic ctx_stall;
  assign ctx_stall = ctx_tvalid && !ctx_tready;

  context_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) ctx_stall |=> ctx_tvalid);

  context_data_held :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    ctx_stall |=> $stable(ctx_beat));

  alloc_only_free :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q) alloc_o |-> alloc_free_i);

  open_only_loading :
  assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
    open_o |-> loading_q[open_slot_o]);

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot_check
    tables_written_while_loading :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
      mult_we[s] != '0 || step_we[s] != '0 || coef_we[s] != '0 || sub_we[s] != '0
          || col_we[s] != '0 |-> loading_q[s]);

    slot_stable_after_loading :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
      checks_on_q && !writable_q[s] |-> slot_q[s] == slot_last_q[s]);
  end

  // raised diagonal and exact multiples
  logic [DIAG_W-1:0] d2_diag_q[DIAG_UNITS];

  always_ff @(posedge clk) d2_diag_q <= d1_diag_q;

  for (genvar u = 0; u < DIAG_UNITS; u++) begin : g_diag_check
    logic multiples_exact;
    logic step_exact;

    always_comb begin
      multiples_exact = 1'b1;
      for (int k = 0; k < NUM_MULT; k++) begin
        if (int'(diag_mult[u][k]) != int'(d1_diag_q[u]) * (k + 1)) multiples_exact = 1'b0;
      end
      step_exact = 64'(diag_step[u]) == 64'(8) * 64'(d2_diag_q[u]) * 64'(d2_diag_q[u]);
    end

    diagonal_raised :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
      d1_valid_q[u] |-> d1_diag_q[u] >= DIAG_W'(DIAG_MIN));

    multiples_match_diagonal :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
      d1_valid_q[u] |-> multiples_exact);

    step_matches_diagonal :
    assert property (@(posedge clk) disable iff (!rst_n || !checks_on_q)
      checks_on_q && d2_valid_q[u] |-> step_exact);
  end

`endif

endmodule
