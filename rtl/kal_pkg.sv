// Shared sizes, types and functions of the Kalmia-SCL polar codec.
package kal_pkg;

  // LIST AND CODE SIZES
  localparam int unsigned L_MAX = 8;
  localparam int unsigned PATH_W = 3;
  localparam int unsigned LIST_LOG2_W = 2;  // list size 2, 4 or 8 as 1, 2 or 3
  localparam int unsigned LOG_N_MIN = 5;
  localparam int unsigned LOG_N_MAX_DL = 9;
  localparam int unsigned LOG_N_MAX_UL = 10;
  localparam int unsigned LOG_N_W = 4;
  localparam int unsigned N_MAX_DL = 512;
  localparam int unsigned N_MAX_UL = 1024;
  localparam int unsigned N_W = 11;
  localparam int unsigned LANES = 64;  // f/g elements per path
  localparam int unsigned LEAF_BITS = 4;
  localparam int unsigned LEAF_PATTERNS = 16;
  localparam int unsigned PATTERN_W = 4;
  localparam int unsigned LEAVES_MAX = N_MAX_DL / LEAF_BITS;
  localparam int unsigned LEAF_IDX_W = 7;
  localparam int unsigned STAGE_W = 4;
  localparam int unsigned STAGE_LEAF = 2;
  localparam int unsigned ROW_STAGES = LOG_N_MAX_DL - STAGE_LEAF;  // per-path stages 2..8
  localparam int unsigned EXT_MAX = L_MAX * LEAF_PATTERNS;
  localparam int unsigned CHAN_BLOCKS = N_MAX_DL / LANES;
  localparam int unsigned CHAN_BLOCK_W = 3;

  // LLR FORMATS
  localparam int unsigned LLR_W = 8;
  localparam int unsigned MAG_W = 7;
  localparam int unsigned MAG_MAX = 127;
  localparam int unsigned NMAG_W = 5;
  localparam int unsigned NMAG_MAX = 31;
  localparam int unsigned PORT_LLR_W = 8;
  localparam int unsigned LLRS_PER_BEAT = 8;

  typedef struct packed {
    logic             sign;
    logic [MAG_W-1:0] mag;
  } llr_t;

  typedef struct packed {
    logic              sign;
    logic [NMAG_W-1:0] mag;
  } nllr_t;

  // METRICS
  localparam int unsigned LEAF_METRIC_W = 9;
  localparam int unsigned PM_W = 12;
  localparam int unsigned PM_MAX = (1 << PM_W) - 1;
  localparam int unsigned OFFSET_W = 20;
  localparam int unsigned ABS_W = 20;
  localparam int unsigned ABS_MAX = (1 << ABS_W) - 1;
  localparam int unsigned METRIC_THR_W = 16;

  // CODE PARAMETERS
  localparam int unsigned CRC24_W = 24;
  localparam int unsigned CRC_UNMASKED = 8;  // CRC bits 0..7 are never RNTI masked
  localparam int unsigned A_MAX_DCI = 140;
  localparam int unsigned A_PBCH = 32;
  localparam int unsigned K_PBCH = 56;
  localparam int unsigned K_MAX_DL = 164;
  localparam int unsigned K_W = 8;
  localparam int unsigned A_MAX_UCI = 1706;
  localparam int unsigned A_UCI_W = 11;
  localparam int unsigned E_MAX_DL = 1728;
  localparam int unsigned E_MAX_UL = 8192;
  localparam int unsigned E_W = 14;
  localparam int unsigned E_PBCH = 864;

  // PDCCH RESOURCES
  localparam int unsigned CCE_LLRS = 108;
  localparam int unsigned CCES_PER_BANK = 128;
  localparam int unsigned CCE_W = 7;
  localparam int unsigned AL_MAX = 16;
  localparam int unsigned CCE_SUM_W = 14;
  localparam int unsigned CAND_SUM_W = 18;
  localparam int unsigned RNTI_MAX = 8;
  localparam int unsigned RNTI_W = 16;
  localparam int unsigned RNTI_IDX_W = 3;
  localparam int unsigned SCRAMBLE_IDS = 4;
  localparam int unsigned CAND_MAX = 48;
  localparam int unsigned ATT_IDX_W = 6;
  localparam int unsigned SLOT_W = 16;
  localparam int unsigned BANKS = 2;
  localparam int unsigned BANK_BEATS = CCES_PER_BANK * CCE_LLRS / LLRS_PER_BEAT;
  localparam int unsigned CYCLE_W = 16;

  // ENUMERATIONS
  typedef enum logic [3:0] {
    MODE_PDCCH = 4'd1,
    MODE_PBCH  = 4'd2,
    MODE_UCI   = 4'd3
  } job_mode_e;

  typedef enum logic [1:0] {
    CORE_PDCCH = 2'd0,
    CORE_PBCH  = 2'd1,
    CORE_NOCRC = 2'd2
  } core_mode_e;

  typedef enum logic [1:0] {
    LEAF_FROZEN = 2'd0,
    LEAF_MIXED  = 2'd1,
    LEAF_INFO   = 2'd2
  } leaf_class_e;

  typedef enum logic [3:0] {
    ATT_HIT        = 4'd0,
    ATT_DUPLICATE  = 4'd1,
    ATT_NO_HIT     = 4'd2,
    ATT_EARLY_STOP = 4'd3,
    ATT_GATED      = 4'd4,
    ATT_ALL_ZERO   = 4'd5,
    ATT_ERASED     = 4'd6,
    ATT_MALFORMED  = 4'd7,
    ATT_SKIPPED    = 4'd8,
    ATT_ABORTED    = 4'd9,
    ATT_WATCHDOG   = 4'd10
  } att_status_e;

  typedef enum logic [2:0] {
    JOB_OK         = 3'd0,
    JOB_MALFORMED  = 3'd1,
    JOB_STALE_SLOT = 3'd2,
    JOB_AXI_ERROR  = 3'd3,
    JOB_ABORTED    = 3'd4
  } job_status_e;

  // DECODE JOB
  localparam int unsigned CAND_ENTRY_W = 64;
  localparam int unsigned ATT_RECORD_W = 128;
  localparam int unsigned HIT_ENTRY_W = 256;
  localparam int unsigned CELL_ID_W = 10;
  localparam int unsigned L_MAX_PBCH_W = 7;
  localparam int unsigned SSB_INDEX_W = 3;
  localparam int unsigned ATT_STATUS_COUNT = 11;

  typedef struct packed {
    logic [RNTI_W-1:0] n_id;
    logic [RNTI_W-1:0] n_rnti;
  } scramble_id_t;

  typedef struct packed {
    job_mode_e                       mode;
    logic [LIST_LOG2_W-1:0]          list_log2;
    logic [3:0]                      rnti_count;
    logic [RNTI_MAX-1:0][RNTI_W-1:0] rnti;
    scramble_id_t [SCRAMBLE_IDS-1:0] scramble;
    logic [ATT_IDX_W:0]              cand_count;      // 1 for PBCH
    logic [CCE_W-1:0]                pbch_first_cce;
    logic [L_MAX_PBCH_W-1:0]         pbch_l_max;
    logic [CELL_ID_W-1:0]            pbch_n_id_cell;
    logic [SSB_INDEX_W-1:0]          pbch_ssb_index;
    logic [METRIC_THR_W-1:0]         metric_thr;
    logic [CCE_SUM_W-1:0]            erase_thr;
    logic [NMAG_W-1:0]               norm_target;
    logic [PM_W-1:0]                 shadow_margin;
  } decode_job_t;

  // DECODER CORE ATTEMPT
  typedef struct packed {
    core_mode_e                      mode;
    logic [LOG_N_W-1:0]              log2_n;
    logic [K_W-1:0]                  a;              // payload bits, equal to k in CORE_NOCRC
    logic [K_W-1:0]                  k;
    logic [LIST_LOG2_W-1:0]          list_log2;
    logic [RNTI_MAX-1:0]             rnti_valid;
    logic [RNTI_MAX-1:0][RNTI_W-1:0] rnti;
    logic [ABS_W-1:0]                gate;           // (METRIC_THR * E) >> 8
    logic [PM_W-1:0]                 shadow_margin;  // 0 drops the shadow metric condition
  } core_att_t;

  typedef struct packed {
    att_status_e           status;
    logic [PATH_W-1:0]     path;
    logic [RNTI_IDX_W-1:0] rnti_idx;
    logic                  multi;       // several paths or RNTIs passed
    logic                  shadowed;    // rejected by a better path of another RNTI
    logic [ABS_W-1:0]      abs_metric;
    logic [LEAF_IDX_W:0]   leaves;      // leaves decoded
    logic [CYCLE_W-1:0]    cycles;
    logic [A_MAX_DCI-1:0]  payload;     // bit i is a_i, natural order
  } core_result_t;

  // Outcome of an attempt that stops before its last leaf
  typedef struct packed {
    logic [PATH_W-1:0]     path;        // best unfailed path, or path 0 when every path failed
    logic [RNTI_IDX_W-1:0] rnti_idx;
    logic                  multi;
    logic [ABS_W-1:0]      abs_metric;
  } core_stop_t;

  // DECODER CORE INTERNALS
  localparam int unsigned CHUNK_W = 2;
  localparam int unsigned LEAF_LATENCY = 1;  // kal_leaf: leaf LLRs to extension metrics
  localparam int unsigned SORT_LATENCY = 3;  // kal_sort: extensions to survivors, 3 or more

  typedef struct packed {
    logic               is_g;
    logic               beta_zero;  // g with all-zero partial sums (right sibling of a frozen leaf)
    logic               from_chan;  // source is the shared channel stage
    logic [STAGE_W-1:0] stage;      // source stage s, the op writes stage s-1
    logic [CHUNK_W-1:0] chunk;      // 64-element output chunk j
  } tree_op_t;

  typedef struct packed {
    logic [LEAF_IDX_W-1:0]           leaf;
    logic                            frozen;
    logic [L_MAX-1:0]                active;
    logic [L_MAX-1:0][PATH_W-1:0]    parent;
    logic [L_MAX-1:0][PATTERN_W-1:0] pattern;
    logic [L_MAX-1:0][PM_W-1:0]      pm;       // after normalization
    logic [OFFSET_W-1:0]             offset;
    logic [L_MAX-1:0]                failed;
    logic [L_MAX-1:0][RNTI_MAX-1:0]  alive;
  } core_trace_t;

  // CONSTRUCTION TABLES
  typedef struct packed {
    logic [N_MAX_UL-1:0]          frozen;      // bit i set: u_i frozen (PC bits count as frozen here)
    logic [N_MAX_UL-1:0]          pc;          // bit i set: u_i is a parity-check bit
    logic [LEAVES_MAX-1:0][1:0]   leaf_class;  // leaf_class_e per leaf, decode only
    logic [K_MAX_DL-1:0][K_W-1:0] crc_idx;     // natural CRC-chain index of the j-th info bit in decoding order
  } cons_tables_t;

  // INGEST BANK STATES
  typedef enum logic [1:0] {
    BANK_EMPTY   = 2'd0,
    BANK_FILLING = 2'd1,
    BANK_READY   = 2'd2,
    BANK_EXPIRED = 2'd3
  } bank_state_e;

  // RATE MATCHING CLASS
  typedef enum logic [1:0] {
    RM_REPEAT   = 2'd0,
    RM_PUNCTURE = 2'd1,
    RM_SHORTEN  = 2'd2
  } rm_mode_e;

  // FUNCTIONS

  // Ceiling of log2 of a nonzero value
  function automatic logic [4:0] ceil_log2(input logic [E_W:0] value);
    logic [4:0] result;
    result = '0;
    for (int bit_index = 0; bit_index <= E_W; bit_index++) begin
      if ((value - 1) >> bit_index != 0) result = 5'(bit_index + 1);
    end
    return result;
  endfunction

  // Code length exponent of 38.212 clause 5.3.1.2 with R_min = 1/8, without division.
  function automatic logic [LOG_N_W-1:0] select_log2_n(input logic [E_W-1:0] e, input logic [A_UCI_W-1:0] k,
                                                       input logic [LOG_N_W-1:0] n_max);
    logic [4:0] log_e;
    logic [4:0] n1;
    logic [4:0] n2;
    logic [4:0] n;
    log_e = ceil_log2({1'b0, e});
    if ((({4'd0, e} << 3) <= (18'd9 << (log_e - 5'd1))) && (({7'd0, k} << 4) < ({4'd0, e} * 18'd9))) begin
      n1 = log_e - 5'd1;
    end else begin
      n1 = log_e;
    end
    n2 = ceil_log2({1'b0, 3'b000, k} << 3);
    n  = n1;
    if (n2 < n) n = n2;
    if ({1'b0, n_max} < n) n = {1'b0, n_max};
    if (n < 5'(LOG_N_MIN)) n = 5'(LOG_N_MIN);
    return n[LOG_N_W-1:0];
  endfunction

  // Rate matching class of 38.212 clause 5.4.1.1 for a code of length 2^log2_n.
  function automatic rm_mode_e select_rm_mode(input logic [E_W-1:0] e, input logic [A_UCI_W-1:0] k,
                                              input logic [LOG_N_W-1:0] log2_n);
    logic [E_W:0] n;
    n = (E_W + 1)'(1) << log2_n;
    if ({1'b0, e} >= n) return RM_REPEAT;
    if (({7'd0, k} << 4) <= ({4'd0, e} * 18'd7)) return RM_PUNCTURE;
    return RM_SHORTEN;
  endfunction

endpackage
