package nks_dmrs_pkg;

  // build configuration
  typedef struct packed {
    int unsigned layers;
    int unsigned antennas;
  } nks_dmrs_cfg_t;

  localparam nks_dmrs_cfg_t DMRS_CFG_LARGE = '{layers: 4, antennas: 8};
  localparam nks_dmrs_cfg_t DMRS_CFG_SMALL = '{layers: 2, antennas: 4};

`ifdef NKS_BUILD_SMALL
  localparam nks_dmrs_cfg_t DMRS_CFG = DMRS_CFG_SMALL;
`else
  localparam nks_dmrs_cfg_t DMRS_CFG = DMRS_CFG_LARGE;
`endif

  localparam int LAYERS = DMRS_CFG.layers;
  localparam int ANTENNAS = DMRS_CFG.antennas;

  // limits shared by both builds
  localparam int MAX_LAYERS = 4;
  localparam int MAX_ANTENNAS = 8;
  localparam int GROUPS = 3;
  localparam int SYMBOLS = 2;
  localparam int SUBCARRIERS = 12;
  localparam int WINDOW = 24;
  localparam int JOB_DEPTH = 4;
  localparam int CHAN_CREDITS = 6;
  localparam int REPORT_DEPTH = 8;
  localparam int SEQ_BITS = 12;
  localparam int GOLD_W = 31;
  localparam int CRB_LAST = 2473;
  localparam int CRB_END = 2474;
  localparam int BLOCKS_MAX = 275;
  localparam int SLOT_MAX = 159;
  localparam int SYMBOL_MAX = 13;
  localparam int TYPE1_PORTS = 8;
  localparam int TYPE2_PORTS = 12;

  // field widths
  localparam int TAG_W = 8;
  localparam int LAYERS_W = 3;
  localparam int ANT_W = 4;
  localparam int PORT_W = 4;
  localparam int GROUP_W = 2;
  localparam int CRB_W = 12;
  localparam int BLOCKS_W = 9;
  localparam int SLOT_W = 8;
  localparam int SYMBOL_W = 4;
  localparam int NID_W = 16;
  localparam int N0_MODE_W = 2;
  localparam int CDM_W = 2;
  localparam int ELEMENTS_W = 4;
  localparam int DOF_W = 5;
  localparam int MOD_W = 12;
  localparam int K_W = 5;
  localparam int PRUNE_W = 2;
  localparam int CLIP_W = 8;
  localparam int ALPHAS_W = 64;
  localparam int N0_W = 32;
  localparam int JOB_SLOT_W = $clog2(JOB_DEPTH);
  localparam int CREDIT_W = $clog2(CHAN_CREDITS + 1);
  localparam int REPORT_W = $clog2(REPORT_DEPTH + 1);
  localparam int QUEUE_W = $clog2(JOB_DEPTH + 1);
  localparam int SAT_ADD_W = $clog2(LAYERS * ANTENNAS + 1);

  // N0 modes
  localparam logic [N0_MODE_W-1:0] N0_BLOCK = 2'd0;
  localparam logic [N0_MODE_W-1:0] N0_WINDOW = 2'd1;
  localparam logic [N0_MODE_W-1:0] N0_JOB = 2'd2;

  // arithmetic widths
  // The element values stay within +-2^16, so a sum of twelve fits 21 bits and the
  // four-weight smoothing sum 23. Residuals are exact and never negative.
  localparam int IN_W = 16;
  localparam int DESC_W = 18;
  localparam int SUM_W = 21;
  localparam int SMOOTH_W = 23;
  localparam int ENERGY_W = 35;
  localparam int SQUARE_W = 41;
  localparam int RES_W = 44;
  localparam int RES_SUM_W = 46;
  localparam int H_SCALE_W = 20;
  localparam int H_SCALE_SHIFT = 24;
  localparam int N0_SCALE_W = 22;
  localparam int N0_SCALE_SHIFT = 20;
  localparam int DOF_RECIP_W = 23;
  localparam int DOF_RECIP_SHIFT = 22;
  localparam int DOF_SUM_W = 7;
  localparam int OUT_W = 16;
  localparam int POWER_W = 64;
  localparam int N0_SUM_W = 64;
  localparam int SAT_W = 16;
  localparam logic [N0_W-1:0] N0_MAX = '1;

  // stream widths
  localparam int JOB_DATA_W = 64;
  localparam int SMP_DATA_W = 256;
  localparam int SMP_USER_W = TAG_W;
  localparam int CHAN_DATA_W = 64;
  localparam int REP_DATA_W = 64;

  // job packet
  localparam int JOB_BEATS = 5;
  localparam int JOB_BEAT_W = $clog2(JOB_BEATS);

  // job beat 0, laid out as the engine's channel header beat 0
  localparam int JH_TAG_LSB = 0;
  localparam int JH_LAYERS_LSB = 8;
  localparam int JH_K_LSB = 12;
  localparam int JH_PRUNE_LSB = 17;
  localparam int JH_MOD_LSB = 20;
  localparam int JH_ANT_LSB = 32;
  localparam int JH_MMSE_BIT = 36;
  localparam int JH_SORT_BIT = 37;
  localparam int JH_TYPE_BIT = 40;
  localparam int JH_DOUBLE_BIT = 41;
  localparam int JH_CDM_LSB = 42;
  localparam int JH_SMOOTH_BIT = 44;
  localparam int JH_N0_MODE_LSB = 45;
  localparam int JH_CLIP_LSB = 48;

  // job beat 1
  localparam int JH_PORT_LSB = 0;
  localparam int JH_START_LSB = 16;
  localparam int JH_COUNT_LSB = 32;
  localparam int JH_SLOT_LSB = 48;
  localparam int JH_SYMBOL_LSB = 56;

  // job beat 2
  localparam int JH_NID_LSB = 0;
  localparam int JH_SCID_LSB = 48;
  localparam int JH_LAMBDA_LSB = 52;

  // job beat 3 holds the job's N0 in bits 31:0, and beat 4 the carried alphas

  // channel packet, the engine's channel format
  localparam int CHAN_HDR_BEATS = 3;
  localparam int CHAN_PER_BEAT = 2;
  localparam int CHAN_H_BEATS = LAYERS * ANTENNAS / CHAN_PER_BEAT;
  localparam int CHAN_BEATS = CHAN_HDR_BEATS + CHAN_H_BEATS;
  localparam int CHAN_BEAT_W = $clog2(CHAN_BEATS);
  localparam int CHAN_DEPTH = CHAN_CREDITS * CHAN_BEATS;
  localparam int CH_TAG_LSB = 0;
  localparam int CH_LAYERS_LSB = 8;
  localparam int CH_ANT_LSB = 32;

  // report packet
  localparam int REP_BEATS = 2 + LAYERS;
  localparam int REP_BEAT_W = $clog2(REP_BEATS);
  localparam int REP_DEPTH = REPORT_DEPTH * REP_BEATS;
  localparam int RP_TAG_LSB = 0;
  localparam int RP_LAYERS_LSB = 8;
  localparam int RP_BLOCKS_LSB = 16;
  localparam int RP_SAT_LSB = 32;
  localparam int RP_FAULT_LSB = 48;

  // report fault bits
  localparam int FAULT_HEADER = 0;
  localparam int FAULT_FRAMING = 1;
  localparam int FAULT_TAG = 2;
  localparam int FAULT_W = 3;

  // register offsets
  localparam int APB_ADDR_W = 12;
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_BUILD = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_ERR = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_MASK = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_JOB_COUNT = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_BLOCK_COUNT = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_SAT_COUNT = 12'h028;
  localparam logic [15:0] ID_BLOCK = 16'h4E44;
  localparam logic [7:0] VERSION_MAJOR = 8'd1;
  localparam logic [7:0] VERSION_MINOR = 8'd2;
  localparam logic [31:0] ID_VALUE = {ID_BLOCK, VERSION_MAJOR, VERSION_MINOR};
  localparam int CTRL_ENABLE_BIT = 0;
  localparam int CTRL_CLEAR_BIT = 1;
  localparam int COUNT_W = 32;

  // error status bits
  localparam int ERR_HEADER = 0;
  localparam int ERR_FRAMING = 1;
  localparam int ERR_ORPHAN = 2;
  localparam int ERR_TAG = 3;
  localparam int ERR_COUNT = 4;

  // fields the engine's header needs, carried unchecked
  typedef struct packed {
    logic [MOD_W-1:0] mods;
    logic [K_W-1:0] k;
    logic [PRUNE_W-1:0] prune;
    logic mmse;
    logic sort;
    logic [CLIP_W-1:0] clip;
    logic [ALPHAS_W-1:0] alphas;
  } nks_dmrs_carry_t;

  // checked job, with what the header fixes for every block
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic header_fault;
    logic [LAYERS_W-1:0] layers;
    logic [ANT_W-1:0] antennas;
    logic type2;
    logic double_symbol;
    logic [CDM_W-1:0] cdm_groups;
    logic smoothing;
    logic [N0_MODE_W-1:0] n0_mode;
    logic [CRB_W-1:0] start;
    logic [BLOCKS_W-1:0] count;
    logic [N0_W-1:0] job_n0;
    logic [LAYERS-1:0][GROUP_W-1:0] layer_group;
    logic [LAYERS-1:0] layer_wf;
    logic [LAYERS-1:0] layer_wt;
    logic [GROUPS-1:0] group_used;
    logic [ELEMENTS_W-1:0] elements;
    logic [DOF_W-1:0] dof;
    logic [H_SCALE_W-1:0] h_scale;
    logic [N0_SCALE_W-1:0] n0_scale;
    nks_dmrs_carry_t carry;
  } nks_dmrs_job_t;

  // scrambling initial values per CDM group and DMRS symbol, job to seq
  typedef logic [GROUPS-1:0][SYMBOLS-1:0][GOLD_W-1:0] nks_dmrs_cinit_t;

  // sequence bits of the current block per CDM group and symbol, bit 2j + i for
  // element j and part i
  typedef logic [GROUPS-1:0][SYMBOLS-1:0][SEQ_BITS-1:0] nks_dmrs_chunk_t;

  typedef enum logic [1:0] {
    TOKEN_BLOCK,
    TOKEN_POISON,
    TOKEN_REPORT
  } nks_dmrs_kind_e;

  // admitted unit of work, one 24-cycle window each
  typedef struct packed {
    nks_dmrs_kind_e kind;
    logic job_first;
    logic job_last;
    logic block_last;
    logic [BLOCKS_W-1:0] block;
    logic [FAULT_W-1:0] faults;
    nks_dmrs_job_t job;
  } nks_dmrs_token_t;

  typedef logic signed [SUM_W-1:0] nks_dmrs_sum_t;

  typedef struct packed {
    nks_dmrs_sum_t im;
    nks_dmrs_sum_t re;
  } nks_dmrs_cplx_t;

  typedef nks_dmrs_cplx_t [LAYERS-1:0][ANTENNAS-1:0] nks_dmrs_despread_t;
  typedef logic [GROUPS-1:0][ANTENNAS-1:0][ENERGY_W-1:0] nks_dmrs_energy_t;

  // block sums at admission, despread to noise
  typedef struct packed {
    nks_dmrs_token_t token;
    nks_dmrs_despread_t sums;
    nks_dmrs_energy_t energy;
  } nks_dmrs_admit_t;

  // block after its noise window, noise to smooth
  typedef struct packed {
    nks_dmrs_token_t token;
    nks_dmrs_despread_t sums;
    logic [RES_W-1:0] residual;
  } nks_dmrs_block_t;

  // channel packet beat, smooth to out, each beat once per packet in any order
  typedef struct packed {
    logic [CHAN_BEAT_W-1:0] beat;
    logic last;
    logic [CHAN_DATA_W-1:0] data;
  } nks_dmrs_beat_t;

  // end of a token's window, smooth to out
  typedef struct packed {
    nks_dmrs_kind_e kind;
    logic job_last;
    logic [FAULT_W-1:0] faults;
    logic [TAG_W-1:0] tag;
    logic [LAYERS_W-1:0] layers;
    logic [N0_W-1:0] n0;
    logic [SAT_ADD_W-1:0] saturated;
  } nks_dmrs_done_t;

  // rounding shared by every unit: add half an LSB of the result, then shift right
  function automatic logic signed [127:0] round_shift(input logic signed [127:0] value, input int shift);
    if (shift <= 0) return value <<< (-shift);
    return (value + (128'sd1 <<< (shift - 1))) >>> shift;
  endfunction

endpackage
