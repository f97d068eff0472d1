package nks_pkg;

  // build configuration
  typedef struct packed {
    int unsigned layers;
    int unsigned levels;
    int unsigned k_max;
    int unsigned engines;
  } nks_cfg_t;

  localparam nks_cfg_t NKS_CFG_LARGE = '{layers: 4, levels: 8, k_max: 16, engines: 4};
  localparam nks_cfg_t NKS_CFG_SMALL = '{layers: 2, levels: 4, k_max: 8, engines: 2};

`ifdef NKS_BUILD_SMALL
  localparam nks_cfg_t NKS_CFG = NKS_CFG_SMALL;
`else
  localparam nks_cfg_t NKS_CFG = NKS_CFG_LARGE;
`endif

  // limits shared by both builds
  localparam int MAX_LAYERS = 4;
  localparam int MAX_LEVELS = 8;
  localparam int MAX_K = 16;
  localparam int SLOTS = 8;
  localparam int OUT_DEPTH = 64;
  localparam int PERIOD = 4;
  localparam int TRI_ENTRIES = MAX_LEVELS * (MAX_LEVELS + 1) / 2;

  // field widths
  localparam int TAG_W = 8;
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int VID_W = $clog2(OUT_DEPTH);
  localparam int RANK_W = $clog2(MAX_K);
  localparam int K_W = $clog2(MAX_K) + 1;
  localparam int LAYERS_W = 3;
  localparam int MOD_W = 3;
  localparam int PRUNE_W = 2;
  localparam int Z_W = 16;
  localparam int R_W = 16;
  localparam int S_W = 23;
  localparam int SYM_W = 5;
  localparam int MAX_SYM = 15;
  localparam int NUM_MULT = MAX_SYM + 1;
  localparam int NUM_ODD = (MAX_SYM + 1) / 2;
  localparam int SUB_W = R_W + 4;
  localparam int ALPHA_W = 8;
  localparam int ALPHA_FRAC = 6;
  localparam int COEF_W = 8;
  localparam int FRAC_W = 9;
  localparam int NVR_W = 16;
  localparam int CLIP_W = 8;
  localparam int SHIFT_W = 6;
  localparam int LLR_W = 8;
  localparam int BITS_PER_LAYER = 8;
  localparam int LLR_COUNT = MAX_LAYERS * BITS_PER_LAYER;

  // metric arithmetic
  // A child's metric is floor(e^2 / 2^METRIC_SHIFT) above its parent's, with e
  // the exact residual. Wide sums carry the low bits and saturate at WIDE_SAT.
  localparam int METRIC_SHIFT = 6;
  localparam int DIAG_W = R_W - 1;
  localparam int DIAG_MIN = 1 << (METRIC_SHIFT - 2);
  localparam int MULT_W = DIAG_W + 4;
  localparam int E_W = S_W + 1;
  localparam int STEP_W = 2 * DIAG_W + 3;
  localparam int METRIC_W = 24;
  localparam logic [METRIC_W-1:0] METRIC_MAX = {METRIC_W{1'b1}};
  localparam int WIDE_W = METRIC_W + METRIC_SHIFT + 1;
  localparam logic [WIDE_W-1:0] WIDE_SAT = {1'b1, {(WIDE_W - 1) {1'b0}}};

  // stream widths
  localparam int CTX_DATA_W = 64;
  localparam int VEC_DATA_W = 128;
  localparam int VEC_USER_W = TAG_W;
  localparam int LLR_DATA_W = LLR_COUNT * LLR_W;
  localparam int LLR_USER_W = 48;
  localparam int HDR_BEATS = 2;
  localparam int R_PER_BEAT = CTX_DATA_W / R_W;

  // llr tuser fields
  localparam int USER_HARD_LSB = 0;
  localparam int USER_TAG_LSB = 32;
  localparam int USER_FALLBACK_BIT = 40;
  localparam int USER_SAT_BIT = 41;
  localparam int USER_ERR_BIT = 42;

  // header beat 0 fields
  localparam int HDR_TAG_LSB = 0;
  localparam int HDR_LAYERS_LSB = 8;
  localparam int HDR_K_LSB = 12;
  localparam int HDR_PRUNE_LSB = 17;
  localparam int HDR_MOD_LSB = 20;
  localparam int HDR_NVR_LSB = 32;
  localparam int HDR_CLIP_LSB = 48;
  localparam int HDR_SHIFT_LSB = 56;

  // pruning modes
  typedef enum logic [PRUNE_W-1:0] {
    PRUNE_OFF = 2'd0,
    PRUNE_DEFAULT = 2'd1,
    PRUNE_HEADER = 2'd2,
    PRUNE_RESERVED = 2'd3
  } nks_prune_e;

  // default alpha set, u2.6 by active depth 1..8
  localparam logic [MAX_LEVELS-1:0][ALPHA_W-1:0] ALPHA_DEFAULT = {
    8'd64, 8'd64, 8'd70, 8'd77, 8'd83, 8'd90, 8'd96, 8'd102
  };

  // register offsets
  localparam int APB_ADDR_W = 12;
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_BUILD = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_ERR = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_MASK = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_ALPHA_LO = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_ALPHA_HI = 12'h024;
  localparam logic [15:0] ID_BLOCK = 16'h4E4B;
  localparam logic [7:0] VERSION_MAJOR = 8'd1;
  localparam logic [7:0] VERSION_MINOR = 8'd2;
  localparam logic [31:0] ID_VALUE = {ID_BLOCK, VERSION_MAJOR, VERSION_MINOR};

  // error status bits
  localparam int ERR_HEADER = 0;
  localparam int ERR_FRAMING = 1;
  localparam int ERR_STALE = 2;
  localparam int ERR_UNMATCHED = 3;
  localparam int ERR_COUNT = 4;

  // unit latencies in cycles
  localparam int LAT_CANCEL = 1;
  localparam int LAT_EXPAND = 3;
  localparam int LAT_MERGE = 2;
  localparam int LAT_BABAI = 12;

  // deferred cancellation terms by the row of the level
  localparam int CANCEL_TERMS = 4;
  localparam int SCHED_ROW_W = $clog2(MAX_LEVELS);

  typedef struct packed {
    logic used;
    logic [SCHED_ROW_W-1:0] target;
    logic [SCHED_ROW_W-1:0] source;
  } nks_term_t;

  typedef nks_term_t [CANCEL_TERMS-1:0] nks_terms_t;
  typedef nks_term_t nks_schedule_t[MAX_LEVELS][CANCEL_TERMS];

  localparam nks_term_t NO_TERM = '{used: 1'b0, target: '0, source: '0};

  localparam nks_schedule_t CANCEL_LARGE = '{
      '{NO_TERM, NO_TERM, NO_TERM, NO_TERM},
      '{NO_TERM, NO_TERM, NO_TERM, NO_TERM},
      '{'{1'b1, 3'd0, 3'd2}, '{1'b1, 3'd0, 3'd4}, NO_TERM, NO_TERM},
      '{'{1'b1, 3'd1, 3'd3}, '{1'b1, 3'd0, 3'd3}, '{1'b1, 3'd0, 3'd5}, NO_TERM},
      '{'{1'b1, 3'd2, 3'd4}, '{1'b1, 3'd1, 3'd4}, '{1'b1, 3'd1, 3'd5}, '{1'b1, 3'd0, 3'd6}},
      '{'{1'b1, 3'd3, 3'd5}, '{1'b1, 3'd2, 3'd5}, '{1'b1, 3'd1, 3'd6}, '{1'b1, 3'd0, 3'd7}},
      '{'{1'b1, 3'd4, 3'd6}, '{1'b1, 3'd3, 3'd6}, '{1'b1, 3'd2, 3'd6}, '{1'b1, 3'd1, 3'd7}},
      '{'{1'b1, 3'd5, 3'd7}, '{1'b1, 3'd4, 3'd7}, '{1'b1, 3'd3, 3'd7}, '{1'b1, 3'd2, 3'd7}}
  };

  localparam nks_schedule_t CANCEL_SMALL = '{
      '{NO_TERM, NO_TERM, NO_TERM, NO_TERM},
      '{NO_TERM, NO_TERM, NO_TERM, NO_TERM},
      '{'{1'b1, 3'd0, 3'd2}, NO_TERM, NO_TERM, NO_TERM},
      '{'{1'b1, 3'd1, 3'd3}, '{1'b1, 3'd0, 3'd3}, NO_TERM, NO_TERM},
      '{NO_TERM, NO_TERM, NO_TERM, NO_TERM},
      '{NO_TERM, NO_TERM, NO_TERM, NO_TERM},
      '{NO_TERM, NO_TERM, NO_TERM, NO_TERM},
      '{NO_TERM, NO_TERM, NO_TERM, NO_TERM}
  };

  typedef logic signed [SYM_W-1:0] sym_t;
  typedef logic signed [S_W-1:0] sval_t;
  typedef logic [METRIC_W-1:0] metric_t;
  typedef logic [WIDE_W-1:0] wide_t;
  typedef logic [MULT_W-1:0] mult_t;
  typedef logic [STEP_W-1:0] step_t;
  typedef logic signed [R_W-1:0] rval_t;
  typedef logic signed [SUB_W-1:0] sub_t;

  // per-slot context fields
  typedef struct packed {
    logic poisoned;
    logic [TAG_W-1:0] tag;
    logic [LAYERS_W-1:0] layers;
    logic [K_W-1:0] k;
    logic prune;
    logic [MAX_LAYERS-1:0][MOD_W-1:0] mods;
    logic [NVR_W-1:0] nvr;
    logic [CLIP_W-1:0] clip;
    logic [SHIFT_W-1:0] llr_shift;
  } nks_slot_t;

  // per-slot tables of one row j
  typedef struct packed {
    logic active;
    logic [MOD_W-1:0] mod;
    mult_t [NUM_MULT-1:0] mult;
    step_t step;
    rval_t [MAX_LEVELS-1:0] col;
    sub_t [NUM_ODD-1:0] sub;
    logic [COEF_W-1:0] coef;
  } nks_row_tab_t;

  // admitted vector
  typedef struct packed {
    logic valid;
    logic err;
    logic bound;
    logic [VID_W-1:0] vid;
    logic [SLOT_W-1:0] slot;
    logic [TAG_W-1:0] tag;
    logic last;
    logic signed [MAX_LEVELS-1:0][Z_W-1:0] z;
  } nks_adm_t;

  // Slot announcement of a burst, high in the cycle before the token and
  // with the token's vid and slot, so each stage can latch its table slice.
  typedef struct packed {
    logic valid;
    logic [VID_W-1:0] vid;
    logic [SLOT_W-1:0] slot;
  } nks_ann_t;

  // per-vector token
  typedef struct packed {
    logic valid;
    logic err;
    logic bound;
    logic [VID_W-1:0] vid;
    logic [SLOT_W-1:0] slot;
    logic [TAG_W-1:0] tag;
    logic last;
    logic [K_W-1:0] k;
    metric_t c;
    metric_t [MAX_LEVELS-1:0] thr;
    sym_t [MAX_LEVELS-1:0] babai;
  } nks_tok_t;

  // one slot of a level's parent or survivor stream
  typedef struct packed {
    logic valid;
    logic live;
    logic first;
    logic [RANK_W-1:0] rank;
    metric_t metric;
    sym_t [MAX_LEVELS-1:0] sym;
    sval_t [MAX_LEVELS-1:0] s;
  } nks_node_t;

  // one zig-zag side of a parent, w = parent * 2^METRIC_SHIFT + e^2 of its head
  typedef struct packed {
    logic live;
    sym_t sym;
    wide_t w;
    wide_t diff;
  } nks_side_t;

  // A parent with its first two children, expand to merge. Each side gives
  // its head's symbol and liveness, and the wide sum and difference of its
  // first child after the parent's first two.
  typedef struct packed {
    metric_t key;
    logic key_lo;
    metric_t second;
    logic second_lo;
    nks_side_t lo;
    nks_side_t hi;
    wide_t step;
    sym_t max_sym;
    nks_node_t node;
  } nks_kids_t;

  // output buffer write
  typedef struct packed {
    logic valid;
    logic [VID_W-1:0] vid;
    logic bound;
    logic [SLOT_W-1:0] slot;
    logic [LLR_DATA_W-1:0] data;
    logic [LLR_USER_W-1:0] user;
    logic last;
  } nks_beat_t;

  // saturating sum of non-negative wide terms
  function automatic wide_t wide_add(wide_t a, wide_t b);
    logic [WIDE_W:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return (sum >= {1'b0, WIDE_SAT}) ? WIDE_SAT : sum[WIDE_W-1:0];
  endfunction

  // metric of a wide sum
  function automatic metric_t wide_metric(wide_t w);
    return (w >= WIDE_SAT) ? METRIC_MAX : w[METRIC_SHIFT+:METRIC_W];
  endfunction

  // wide form of a metric, exact because the low bits are zero
  function automatic wide_t metric_wide(metric_t metric);
    return (metric == METRIC_MAX) ? WIDE_SAT : {1'b0, metric, {METRIC_SHIFT{1'b0}}};
  endfunction

  // cancellation terms of one build at one row
  function automatic nks_terms_t cancel_terms(int unsigned levels, int unsigned row);
    cancel_terms = '0;
    if (row >= MAX_LEVELS) return cancel_terms;
    for (int t = 0; t < CANCEL_TERMS; t++) begin
      cancel_terms[t] = (levels == NKS_CFG_SMALL.levels) ? CANCEL_SMALL[row][t] : CANCEL_LARGE[row][t];
    end
  endfunction

  // threshold fraction i/2n in u1.8, rounded, exact at i = 2n
  function automatic logic [FRAC_W-1:0] depth_frac(int unsigned depth, int unsigned layers);
    case (layers)
      1: depth_frac = (depth == 1) ? 9'd128 : 9'd256;
      2: depth_frac = 9'(64 * depth);
      3: begin
        case (depth)
          1: depth_frac = 9'd43;
          2: depth_frac = 9'd85;
          3: depth_frac = 9'd128;
          4: depth_frac = 9'd171;
          5: depth_frac = 9'd213;
          default: depth_frac = 9'd256;
        endcase
      end
      default: depth_frac = 9'(32 * depth);
    endcase
  endfunction

endpackage
