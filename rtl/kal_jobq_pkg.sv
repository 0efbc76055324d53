// Sizes, constants and types of the job queue and its AXI4 manager.
package kal_jobq_pkg;

  import kal_pkg::*;
  import kal_regs_pkg::RING_IDX_W;
  import kal_regs_pkg::JOB_CYCLES_W;

  // AXI4 MANAGER
  localparam int unsigned AXI_ADDR_W = 40;
  localparam int unsigned AXI_DATA_W = 64;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned BEAT_LSB = 3;  // 8-byte beats
  localparam int unsigned PAGE_LSB = 12;  // bursts stay inside 4 KB
  localparam int unsigned BURST_MAX = 16;
  localparam int unsigned BURST_W = 5;
  localparam int unsigned BEAT_ADDR_W = AXI_ADDR_W - BEAT_LSB;
  localparam logic [2:0] AXI_SIZE_8 = 3'd3;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [3:0] AXI_CACHE_VALUE = 4'b0011;  // normal, non-cacheable, bufferable
  localparam logic [2:0] AXI_PROT_VALUE = 3'b010;  // unprivileged, non-secure, data

  // RINGS
  localparam int unsigned RING_SIZE_W = 4;
  localparam int unsigned DESC_LSB = 6;  // 64-byte descriptors
  localparam int unsigned DESC_BEATS = 8;
  localparam int unsigned DESC_BEAT_W = 3;

  // READ STREAMS
  localparam int unsigned READ_BEATS_W = 6;  // at most 48 candidate entries
  localparam int unsigned PAY_WORDS = 27;  // ceil(1706 / 64)
  localparam int unsigned PAY_IDX_W = 5;

  // RESULT RECORD
  localparam int unsigned HEADER_BEATS = 4;
  localparam int unsigned RECORD_BEATS = ATT_RECORD_W / AXI_DATA_W;
  localparam int unsigned HIT_BEATS = HIT_ENTRY_W / AXI_DATA_W;
  localparam int unsigned RESULT_BEATS_W = 9;  // at most 292 beats
  localparam int unsigned ATT_COUNT_W = ATT_IDX_W + 1;

  // ENGINE AND SLOTS
  typedef enum logic [3:0] {
    ENG_IDLE   = 4'd0,
    ENG_DESC   = 4'd1,
    ENG_CHECK  = 4'd2,
    ENG_CAND   = 4'd3,
    ENG_MATCH  = 4'd4,
    ENG_DECIDE = 4'd5,
    ENG_SRCH   = 4'd6,
    ENG_PAY    = 4'd7,
    ENG_ENC    = 4'd8
  } engine_state_e;

  typedef enum logic [2:0] {
    SLOT_EMPTY  = 3'd0,
    SLOT_ENGINE = 3'd1,  // on the engine, from descriptor fetch to final status
    SLOT_WAIT   = 3'd2,  // decode job waiting for its bank
    SLOT_LOCKED = 3'd3,  // bank locked, waiting for the engine
    SLOT_FINAL  = 3'd4   // final status, waiting for the result writer
  } slot_state_e;

  // RESULT ENTRIES
  typedef enum logic [1:0] {
    ENTRY_RESULT = 2'd0,  // header, attempt records and hits
    ENTRY_FETCH_ERROR = 2'd1  // nothing written, logged only
  } entry_kind_e;

  typedef struct packed {
    entry_kind_e                                  kind;
    logic                                         ring;
    logic [RING_IDX_W-1:0]                        index;
    logic [AXI_ADDR_W-1:0]                        desc_addr;
    logic [BEAT_ADDR_W-1:0]                       result_addr;
    logic [31:0]                                  tag;
    logic [2:0]                                   status;       // job_status_e
    logic [3:0]                                   mode;
    logic [ATT_COUNT_W-1:0]                       attempts;
    logic [ATT_COUNT_W-1:0]                       hits;
    logic [ATT_STATUS_COUNT-1:0][ATT_COUNT_W-1:0] counts;
    logic [JOB_CYCLES_W-1:0]                      cycles;
    logic [E_W-1:0]                               e;
    logic [N_W-1:0]                               n;
    logic [1:0]                                   blocks;
    logic [A_UCI_W-1:0]                           k;
    logic                                         from_srch;    // records and hits come from kal_srch
    logic                                         deadline;
  } result_entry_t;

  // Beats of the next burst at a beat address with left beats to go: at most 16, never across 4 KB
  function automatic logic [BURST_W-1:0] burst_beats(input logic [PAGE_LSB-BEAT_LSB-1:0] page_offset,
                                                     input logic [RESULT_BEATS_W-1:0] left);
    logic [PAGE_LSB-BEAT_LSB:0] to_page_end;
    logic [PAGE_LSB-BEAT_LSB:0] beats;
    to_page_end = (PAGE_LSB - BEAT_LSB + 1)'(1 << (PAGE_LSB - BEAT_LSB)) - {1'b0, page_offset};
    beats = (PAGE_LSB - BEAT_LSB + 1)'(left);
    if (beats > (PAGE_LSB - BEAT_LSB + 1)'(BURST_MAX)) beats = (PAGE_LSB - BEAT_LSB + 1)'(BURST_MAX);
    if (to_page_end < beats) beats = to_page_end;
    return BURST_W'(beats);
  endfunction

endpackage
