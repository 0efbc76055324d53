// Entry, record and hit layouts of the decode job engine.
package kal_srch_pkg;

  import kal_pkg::*;

  // SIZES
  localparam int unsigned COUNT_W = ATT_IDX_W + 1;
  localparam int unsigned BANK_CCES_W = CCE_W + 1;  // 0 to 128 complete CCEs
  localparam int unsigned AL_CODE_MAX = 4;
  localparam int unsigned AL_W = 5;  // aggregation level 1 to 16
  localparam int unsigned PBCH_CCES = 8;
  localparam int unsigned GATE_PRODUCT_W = METRIC_THR_W + E_W;
  localparam int unsigned WEIGHT_W = ABS_W + E_W;  // metric times E
  localparam int unsigned FIELD_W = 16;
  localparam int unsigned HIT_PAYLOAD_W = 192;

  // CANDIDATE ENTRY, BYTE 0 IN BITS 7:0
  typedef struct packed {
    logic [FIELD_W-1:0] n;
    logic [FIELD_W-1:0] e;
    logic [7:0]         scramble;
    logic [7:0]         a;
    logic [7:0]         al_code;
    logic [7:0]         first_cce;
  } cand_entry_t;

  // STORED ATTEMPT RECORD
  typedef struct packed {
    att_status_e           status;
    logic                  multi;
    logic                  shadowed;
    logic [PATH_W-1:0]     path;
    logic [RNTI_IDX_W-1:0] rnti_idx;
    logic [LEAF_IDX_W:0]   leaves;
    logic [ABS_W-1:0]      metric;
    logic [E_W-1:0]        e;
    logic [LOG_N_W-1:0]    log2_n;    // 0 when the record carries no N
    logic [CYCLE_W-1:0]    cycles;
  } att_rec_t;

  // STORED HIT
  typedef struct packed {
    logic [A_MAX_DCI-1:0]  payload;   // bits past A are 0
    logic [K_W-1:0]        a;
    logic [RNTI_W-1:0]     rnti;      // RNTI value, 0 for PBCH
    logic [RNTI_IDX_W-1:0] rnti_idx;
    logic [ABS_W-1:0]      metric;
    logic [E_W-1:0]        e;
  } hit_t;

  // Attempt record as written to memory, byte 0 in bits 7:0
  function automatic logic [ATT_RECORD_W-1:0] record_bytes(input att_rec_t rec, input logic [ATT_IDX_W-1:0] dup_of);
    logic [ATT_RECORD_W-1:0] word;
    word = '0;
    word[3:0] = rec.status;
    word[4] = rec.multi;
    word[5] = rec.shadowed;
    word[10:8] = rec.path;
    word[13:11] = rec.rnti_idx;
    word[16+:ATT_IDX_W] = dup_of;
    word[24+:LEAF_IDX_W+1] = rec.leaves;
    word[32+:ABS_W] = rec.metric;
    word[64+:E_W] = rec.e;
    if (rec.log2_n != '0) word[80+:FIELD_W] = FIELD_W'(1) << rec.log2_n;
    word[96+:CYCLE_W] = rec.cycles;
    return word;
  endfunction

  // Hit entry as written to memory, byte 0 in bits 7:0
  function automatic logic [HIT_ENTRY_W-1:0] hit_bytes(
      input logic [ATT_IDX_W-1:0] attempt, input logic [RNTI_IDX_W-1:0] rnti_idx, input logic [K_W-1:0] a,
      input logic [ABS_W-1:0] metric, input logic [A_MAX_DCI-1:0] payload);
    logic [HIT_ENTRY_W-1:0] word;
    word = '0;
    word[0+:ATT_IDX_W] = attempt;
    word[8+:RNTI_IDX_W] = rnti_idx;
    word[16+:K_W] = a;
    word[32+:ABS_W] = metric;
    word[64+:A_MAX_DCI] = payload;
    return word;
  endfunction

endpackage
