// Turku-SCL shared definitions

`ifndef TK_LIST_MAX
`define TK_LIST_MAX 8
`endif
`ifndef TK_CODE_MAX
`define TK_CODE_MAX 512
`endif

package tk_pkg;

  // Build size
  localparam int LIST_MAX = `TK_LIST_MAX;
  localparam int CODE_MAX = `TK_CODE_MAX;
  localparam int CODE_LOG_MAX = $clog2(CODE_MAX);
  localparam int LIST_W = $clog2(LIST_MAX);
  localparam int CODE_LOG_MIN = 5;

  // Code and payload limits
  localparam int K_MAX = 164;
  localparam int A_MAX = 140;
  localparam int A_MIN_DCI = 12;
  localparam int CRC_W = 24;
  localparam int CRC_UNMASKED = 8;
  localparam int RNTI_W = 16;
  localparam int E_MAX = 1728;
  localparam int K_W = 8;
  localparam int E_W = 11;
  localparam int N_W = CODE_LOG_MAX + 1;

  // Carriers and tables
  localparam int CARRIERS = 4;
  localparam int CARRIER_W = 2;
  localparam int CAND_MAX = 48;
  localparam int CAND_W = 6;
  localparam int ATTEMPT_MAX = 48;
  localparam int ATTEMPT_W = 6;
  localparam int SIZES = 4;
  localparam int SIZE_W = 2;
  localparam int RNTIS = 8;
  localparam int RNTI_IDX_W = 3;
  localparam int STORE_ENTRIES = CARRIERS * ATTEMPT_MAX;
  localparam int STORE_ADDR_W = $clog2(STORE_ENTRIES);

  // Soft-bit buffer
  localparam int LANES = 16;
  localparam int LLR_W = 8;
  localparam int CH_LLR_MAX = 31;
  localparam int BEAT_W = LANES * LLR_W;
  localparam int CCE_LLRS = 108;
  localparam int CCE_WORDS = 7;
  localparam int CCE_W = 7;
  localparam int BANKS = 2;
  localparam int QUARTERS = 4;
  localparam int QUARTER_CCES = 32;
  localparam int QUARTER_WORDS = QUARTER_CCES * CCE_WORDS;
  localparam int QUARTER_ADDR_W = 8;
  localparam int TUSER_W = CARRIER_W + CCE_W;

  // Fixed point
  localparam int LLR_MAX = 127;
  localparam int PM_W = 12;
  localparam int PM_MAX = (1 << PM_W) - 1;
  localparam int PM_HALF = 1 << (PM_W - 1);
  localparam int REL_W = 16;
  localparam int NORM_W = 8;
  localparam int PE_PER_PATH = 32;

  // Time
  localparam int CYCLE_W = 32;
  localparam int COST_W = 14;
  localparam int RECORD_BEATS = 5;
  localparam int RECORD_W = 64;

  // Core operation costs in cycles
  localparam int COST_LEAF_FROZEN = 1;
  localparam int COST_LEAF_INFO = 4;
  localparam int COST_COMBINE = 1;
  localparam int COST_REP = 5;
  localparam int COST_NODE_BASE = 3;
  localparam int COST_STEP = 4;
  localparam int COST_OVERHEAD = 4;
  localparam int CORE_TURNAROUND = 4;
  localparam int LIST_LOGS = 4;

  // Fast nodes
  localparam int FAST_STAGE_MAX = 5;
  localparam int FAST_SIZE_MAX = 1 << FAST_STAGE_MAX;
  localparam int FAST_REL_W = LLR_W - 1;
  localparam int FAST_POS_W = FAST_STAGE_MAX;
  localparam int STEP_W = 3;
  localparam int CHUNK_W = 6;

  // Shared-unit timing
  localparam int RREC_FILL_LATENCY = 4;
  localparam int SET_WORDS = 62;
  localparam int SET_ADDR_W = 6;
  localparam int SET_LOAD_CYCLES = 64;
  localparam int SET_GEN_CYCLES = 256;
  localparam int RESULT_LATENCY = 16;
  localparam int PLAN_CYCLES_PER_ATTEMPT = 4;
  localparam int OUT_PREP = 8;
  localparam int DISPATCH_LEAD = 4;
  localparam int TRIGGER_CHECK = 8;
  localparam int ADMIT_LEAD = 144;
  localparam int REJECT_LATENCY = 64;

  // Clock gating of the cores
  localparam int GATE_WAKE_LEAD = 19;
  localparam int GATE_GROUP_MIN = 32;

  // Set image word offsets
  localparam int SET_WORD_HEADER = 0;
  localparam int SET_WORD_FROZEN = 1;
  localparam int SET_WORD_MARKS = 9;
  localparam int SET_WORD_CRC = 30;
  localparam int SET_WORD_RATE0 = 38;
  localparam int SET_WORD_CLASS = 46;
  localparam int SET_MAP_WORDS = CODE_MAX / 64;
  localparam int SET_CLASS_PER_WORD = 32;

  // Job modes
  typedef enum logic [1:0] {
    MODE_BLIND = 2'd0,
    MODE_KNOWN = 2'd1,
    MODE_BCAST = 2'd2
  } tk_mode_e;

  // Rate-matching modes
  typedef enum logic [1:0] {
    RM_REPEAT = 2'd0,
    RM_PUNCTURE = 2'd1,
    RM_SHORTEN = 2'd2
  } tk_rm_e;

  // Bank ownership
  typedef enum logic [1:0] {
    OWN_FREE = 2'd0,
    OWN_WRITE = 2'd1,
    OWN_SEARCH = 2'd2
  } tk_own_e;

  // Record status
  typedef enum logic [3:0] {
    STATUS_DETECTED = 4'd0,
    STATUS_NOT_FOUND = 4'd1,
    STATUS_SCREENED = 4'd2,
    STATUS_DUPLICATE = 4'd3,
    STATUS_INVALID = 4'd4,
    STATUS_REJECTED = 4'd5
  } tk_status_e;

  // Record reason, meaning set by the status
  typedef enum logic [3:0] {
    REASON_NONE = 4'd0,
    REJECT_NO_SLOT = 4'd1,
    REJECT_LATE_TRIGGER = 4'd2,
    REJECT_DEADLINE = 4'd3,
    REJECT_IN_FLIGHT = 4'd4,
    REJECT_WINDOW = 4'd5,
    REJECT_EMPTY = 4'd6,
    REJECT_TOO_MANY = 4'd7,
    INVALID_K_OVER_E = 4'd8,
    INVALID_CCE_RANGE = 4'd9,
    INVALID_AL = 4'd10,
    INVALID_SIZE = 4'd11,
    INVALID_INCOMPLETE = 4'd12,
    REJECT_UNDECIDED = 4'd13
  } tk_reason_e;

  // Walker operations
  typedef enum logic [3:0] {
    OP_F = 4'd0,
    OP_G = 4'd1,
    OP_COMBINE = 4'd2,
    OP_LEAF_FROZEN = 4'd3,
    OP_LEAF_INFO = 4'd4,
    OP_RATE0 = 4'd5,
    OP_RATE1 = 4'd6,
    OP_REP = 4'd7,
    OP_SPC = 4'd8
  } tk_op_e;

  // Node classes of the set image, Rate-0 kept in a map of its own
  typedef enum logic [1:0] {
    FAST_NONE = 2'd0,
    FAST_RATE1 = 2'd1,
    FAST_REP = 2'd2,
    FAST_SPC = 2'd3
  } tk_fast_e;

  // Operation phases
  typedef enum logic [2:0] {
    PH_PLAIN = 3'd0,
    PH_READ = 3'd1,
    PH_WAIT = 3'd2,
    PH_CAND = 3'd3,
    PH_CMP = 3'd4,
    PH_SEL = 3'd5,
    PH_COMMIT = 3'd6,
    PH_RANK = 3'd7
  } tk_phase_e;

  // Candidate table entry, also its register layout
  typedef struct packed {
    logic valid;
    logic [6:0] reserved;
    logic [RNTIS-1:0] rnti_mask;
    logic [SIZES-1:0] size_mask;
    logic [1:0] reserved_al;
    logic [2:0] al_code;
    logic [CCE_W-1:0] first_cce;
  } tk_cand_t;

  // Carrier job settings
  typedef struct packed {
    logic enable;
    tk_mode_e mode;
    logic [1:0] list_log;
    logic early_term;
    logic [1:0] window_base;
    logic [2:0] window_count;
    logic [CYCLE_W-1:0] deadline_offset;
    logic [REL_W-1:0] threshold;
    logic [SIZES-1:0][7:0] sizes;
    logic [RNTIS-1:0] rnti_enable;
    logic [RNTIS-1:0][RNTI_W-1:0] rnti;
  } tk_carrier_cfg_t;

  // Per-list context written at expansion
  typedef struct packed {
    tk_mode_e mode;
    logic [1:0] list_log;
    logic early_term;
    logic [CYCLE_W-1:0] deadline;
    logic [REL_W-1:0] threshold;
    logic [RNTIS-1:0] rnti_enable;
    logic [RNTIS-1:0][RNTI_W-1:0] rnti;
    logic [CYCLE_W-1:0] timestamp;
    logic [ATTEMPT_W:0] attempt_count;
    logic [1:0] window_base;
    logic [2:0] window_count;
  } tk_list_ctx_t;

  // Attempt memory entry
  typedef struct packed {
    logic [CAND_W-1:0] cand_index;
    logic [SIZE_W-1:0] size_index;
    logic [CCE_W-1:0] first_cce;
    logic [2:0] al_code;
    logic [7:0] payload_size;
    logic [RNTIS-1:0] rnti_mask;
    tk_reason_e invalid_reason;
    logic [COST_W-1:0] predicted;
  } tk_attempt_t;

  // Frozen-set key
  typedef struct packed {
    logic bcast;
    logic [K_W-1:0] k;
    logic [E_W-1:0] e;
  } tk_set_key_t;

  // Set header, word 0 of a set image
  typedef struct packed {
    logic [15:0] reserved;
    logic [COST_W-1:0] predicted;
    logic bcast;
    tk_rm_e rm_mode;
    logic [3:0] code_log;
    logic [K_W-1:0] k;
    logic [K_W-1:0] a_prime;
    logic [E_W-1:0] e;
  } tk_set_header_t;

  // Rate-recovery request
  typedef struct packed {
    logic core;
    logic bank;
    logic [1:0] window_base;
    logic [CCE_W-1:0] first_cce;
    logic [2:0] al_code;
    logic [3:0] code_log;
    tk_rm_e rm_mode;
    logic [E_W-1:0] e;
  } tk_rrec_job_t;

  // Core start descriptor
  typedef struct packed {
    logic [CARRIER_W-1:0] carrier;
    logic [ATTEMPT_W-1:0] attempt;
    tk_mode_e mode;
    logic [1:0] list_log;
    logic early_term;
    logic [RNTIS-1:0] rnti_mask;
    logic [RNTIS-1:0][RNTI_W-1:0] rnti;
    logic [COST_W-1:0] predicted;
  } tk_core_job_t;

  // Core outcome
  typedef struct packed {
    logic [CARRIER_W-1:0] carrier;
    logic [ATTEMPT_W-1:0] attempt;
    logic found;
    logic [RNTI_IDX_W-1:0] rnti_index;
    logic [REL_W-1:0] metric;
    logic [COST_W-1:0] measured;
    logic [K_MAX-1:0] bits;
  } tk_core_result_t;

  // Walker operation
  typedef struct packed {
    logic valid;
    tk_op_e op;
    logic [3:0] stage;
    logic [CHUNK_W-1:0] chunk;
    tk_phase_e phase;
    logic [STEP_W-1:0] step;
    logic first;
    logic last;
    logic right;
    logic crc;
    logic [CODE_LOG_MAX-1:0] leaf;
    logic [K_W-1:0] info;
  } tk_op_t;

  // Path selection result of one leaf
  typedef struct packed {
    logic valid;
    logic [LIST_MAX-1:0] live;
    logic [LIST_MAX-1:0][LIST_W-1:0] parent;
    logic [LIST_MAX-1:0] bit_value;
    logic [LIST_MAX-1:0] erase;
  } tk_select_t;

  // Record beats
  typedef struct packed {
    logic [7:0] reject_count;
    logic [2:0] list_log;
    logic [ATTEMPT_W-1:0] duplicate_of;
    logic reserved;
    logic [RNTI_IDX_W-1:0] rnti_index;
    logic [7:0] payload_size;
    logic [2:0] al_code;
    logic last;
    logic [CCE_W-1:0] first_cce;
    logic [SIZE_W-1:0] size_index;
    logic [CAND_W-1:0] cand_index;
    logic [ATTEMPT_W-1:0] attempt;
    logic [CARRIER_W-1:0] carrier;
    tk_reason_e reason;
    tk_status_e status;
  } tk_record_head_t;

  typedef struct packed {
    logic [15:0] predicted;
    logic [REL_W-1:0] metric;
    logic [CYCLE_W-1:0] timestamp;
  } tk_record_info_t;

  // Aggregation level code to CCE count
  function automatic logic [4:0] al_cces(input logic [2:0] al_code);
    return 5'd1 << al_code;
  endfunction

  // F and G issue cycles at a stage
  function automatic int unsigned cost_fg(input int unsigned stage);
    return (stage <= 6) ? 1 : (1 << (stage - 6));
  endfunction

endpackage
