// Register map, field positions and reset values of the Kalmia-SCL register file.
package kal_regs_pkg;

  // WIDTHS
  localparam int unsigned REG_ADDR_W = 12;
  localparam int unsigned REG_DATA_W = 32;
  localparam int unsigned REG_STRB_W = REG_DATA_W / 8;
  localparam int unsigned ADDR_W = 40;
  localparam int unsigned ADDR_HI_W = ADDR_W - 32;
  localparam int unsigned BASE_LSB = 6;  // descriptors are 64 bytes
  localparam int unsigned RINGS = 2;
  localparam int unsigned RING_HIGH = 0;
  localparam int unsigned RING_LOW = 1;
  localparam int unsigned SIZE_W = 4;
  localparam int unsigned RING_IDX_W = 12;
  localparam int unsigned TICKS_W = 4;
  localparam int unsigned METRIC_FIELD_W = 16;
  localparam int unsigned ERASE_THR_W = 14;
  localparam int unsigned NORM_TARGET_W = 5;
  localparam int unsigned SHADOW_MARGIN_W = 12;
  localparam int unsigned ERR_COUNT_W = 16;
  localparam int unsigned ATT_CYCLES_W = 16;
  localparam int unsigned JOB_CYCLES_W = 32;
  localparam int unsigned DROP_COUNT_W = 32;
  localparam int unsigned TICK_COUNT_W = 32;
  localparam int unsigned BANK_CCES_W = 8;

  // OFFSETS
  localparam logic [REG_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [REG_ADDR_W-1:0] REG_VERSION = 12'h004;
  localparam logic [REG_ADDR_W-1:0] REG_CTRL = 12'h008;
  localparam logic [REG_ADDR_W-1:0] REG_STATUS = 12'h00C;
  localparam logic [REG_ADDR_W-1:0] REG_IRQ_STATUS = 12'h010;
  localparam logic [REG_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h014;
  localparam logic [REG_ADDR_W-1:0] REG_SLOT_TICK_COUNT = 12'h018;
  localparam logic [REG_ADDR_W-1:0] REG_DEADLINE_TICKS = 12'h020;
  localparam logic [REG_ADDR_W-1:0] REG_WAIT_TICKS = 12'h024;
  localparam logic [REG_ADDR_W-1:0] REG_METRIC_THR = 12'h028;
  localparam logic [REG_ADDR_W-1:0] REG_ERASE_THR = 12'h02C;
  localparam logic [REG_ADDR_W-1:0] REG_NORM_TARGET = 12'h030;
  localparam logic [REG_ADDR_W-1:0] REG_SHADOW_MARGIN = 12'h034;
  localparam logic [REG_ADDR_W-1:0] REG_HIGH_BASE_LO = 12'h040;
  localparam logic [REG_ADDR_W-1:0] REG_HIGH_BASE_HI = 12'h044;
  localparam logic [REG_ADDR_W-1:0] REG_HIGH_SIZE = 12'h048;
  localparam logic [REG_ADDR_W-1:0] REG_HIGH_PRODUCER = 12'h04C;
  localparam logic [REG_ADDR_W-1:0] REG_HIGH_CONSUMER = 12'h050;
  localparam logic [REG_ADDR_W-1:0] REG_LOW_BASE_LO = 12'h060;
  localparam logic [REG_ADDR_W-1:0] REG_LOW_BASE_HI = 12'h064;
  localparam logic [REG_ADDR_W-1:0] REG_LOW_SIZE = 12'h068;
  localparam logic [REG_ADDR_W-1:0] REG_LOW_PRODUCER = 12'h06C;
  localparam logic [REG_ADDR_W-1:0] REG_LOW_CONSUMER = 12'h070;
  localparam logic [REG_ADDR_W-1:0] REG_BANK0_STATUS = 12'h080;
  localparam logic [REG_ADDR_W-1:0] REG_BANK1_STATUS = 12'h084;
  localparam logic [REG_ADDR_W-1:0] REG_FETCH_ERR_INFO = 12'h090;
  localparam logic [REG_ADDR_W-1:0] REG_FETCH_ERR_ADDR_LO = 12'h094;
  localparam logic [REG_ADDR_W-1:0] REG_FETCH_ERR_ADDR_HI = 12'h098;
  localparam logic [REG_ADDR_W-1:0] REG_RESULT_ERR_ADDR_LO = 12'h09C;
  localparam logic [REG_ADDR_W-1:0] REG_RESULT_ERR_ADDR_HI = 12'h0A0;
  localparam logic [REG_ADDR_W-1:0] REG_ATTEMPT_CYCLES_LAST = 12'h0B0;
  localparam logic [REG_ADDR_W-1:0] REG_ATTEMPT_CYCLES_MAX = 12'h0B4;
  localparam logic [REG_ADDR_W-1:0] REG_JOB_CYCLES_LAST = 12'h0B8;
  localparam logic [REG_ADDR_W-1:0] REG_DROPPED_BEATS = 12'h0BC;
  localparam logic [REG_ADDR_W-1:0] REG_ERR_COUNT_FETCH = 12'h0C0;
  localparam logic [REG_ADDR_W-1:0] REG_ERR_COUNT_AXI = 12'h0C4;
  localparam logic [REG_ADDR_W-1:0] REG_ERR_COUNT_RESULT = 12'h0C8;
  localparam logic [REG_ADDR_W-1:0] REG_ERR_COUNT_OVERFLOW = 12'h0CC;
  localparam logic [REG_ADDR_W-1:0] REG_ERR_COUNT_WATCHDOG = 12'h0D0;
  localparam logic [REG_ADDR_W-1:0] REG_ERR_COUNT_MALFORMED = 12'h0D4;
  localparam logic [REG_ADDR_W-1:0] REG_ERR_COUNT_STALE_SLOT = 12'h0D8;
  localparam logic [REG_ADDR_W-1:0] REG_ERR_COUNT_DEADLINE = 12'h0DC;
  localparam logic [REG_ADDR_W-1:0] RING_STRIDE = 12'h020;

  // FIELDS
  localparam int unsigned VERSION_MINOR_LSB = 0;
  localparam int unsigned VERSION_MINOR_W = 16;
  localparam int unsigned VERSION_MAJOR_LSB = 16;
  localparam int unsigned VERSION_MAJOR_W = 16;

  localparam int unsigned CTRL_ENABLE_BIT = 0;
  localparam int unsigned CTRL_ABORT_BIT = 1;

  localparam int unsigned STATUS_BUSY_BIT = 0;
  localparam int unsigned STATUS_ABORTING_BIT = 1;
  localparam int unsigned STATUS_RUNNING_BIT = 2;
  localparam int unsigned STATUS_WAITING_BIT = 3;
  localparam int unsigned STATUS_UCI_ACTIVE_BIT = 4;
  localparam int unsigned STATUS_LLR_ACTIVE_BIT = 5;

  localparam int unsigned BANK_SLOT_LSB = 0;
  localparam int unsigned BANK_SLOT_W = 16;
  localparam int unsigned BANK_STATE_LSB = 16;
  localparam int unsigned BANK_STATE_W = 2;
  localparam int unsigned BANK_IN_USE_BIT = 18;
  localparam int unsigned BANK_TICKS_LSB = 20;
  localparam int unsigned BANK_TICKS_W = TICKS_W;
  localparam int unsigned BANK_CCES_LSB = 24;

  localparam int unsigned FETCH_ERR_INDEX_LSB = 0;
  localparam int unsigned FETCH_ERR_INDEX_W = RING_IDX_W;
  localparam int unsigned FETCH_ERR_RING_BIT = 16;

  // INTERRUPT CAUSES
  localparam int unsigned IRQ_DONE_HIGH_BIT = 0;
  localparam int unsigned IRQ_DONE_LOW_BIT = 1;
  localparam int unsigned IRQ_FETCH_ERROR_BIT = 2;
  localparam int unsigned IRQ_AXI_ERROR_BIT = 3;
  localparam int unsigned IRQ_RESULT_ERROR_BIT = 4;
  localparam int unsigned IRQ_OVERFLOW_BIT = 5;
  localparam int unsigned IRQ_WATCHDOG_BIT = 6;
  localparam int unsigned IRQ_MALFORMED_BIT = 7;
  localparam int unsigned IRQ_STALE_SLOT_BIT = 8;
  localparam int unsigned IRQ_DEADLINE_BIT = 9;
  localparam int unsigned IRQ_ABORT_DONE_BIT = 11;
  localparam int unsigned IRQ_CAUSES = 12;
  localparam logic [IRQ_CAUSES-1:0] IRQ_ALL = 12'hBFF;  // bit 10 is reserved

  // Causes FETCH_ERROR to DEADLINE have counters, in bit order
  localparam int unsigned ERR_FIRST_CAUSE = IRQ_FETCH_ERROR_BIT;
  localparam int unsigned ERR_COUNTERS = IRQ_DEADLINE_BIT - IRQ_FETCH_ERROR_BIT + 1;

  // RESET AND RANGES
  localparam logic [REG_DATA_W-1:0] ID_VALUE = 32'h4B41_4C4D;
  localparam logic [REG_DATA_W-1:0] VERSION_VALUE = 32'h0001_0001;
  localparam logic [TICKS_W-1:0] DEADLINE_TICKS_RESET = 4'd1;
  localparam logic [TICKS_W-1:0] WAIT_TICKS_RESET = 4'd2;
  localparam logic [METRIC_FIELD_W-1:0] METRIC_THR_RESET = 16'd512;
  localparam logic [ERASE_THR_W-1:0] ERASE_THR_RESET = 14'd1;
  localparam logic [NORM_TARGET_W-1:0] NORM_TARGET_RESET = 5'd8;
  localparam logic [SHADOW_MARGIN_W-1:0] SHADOW_MARGIN_RESET = 12'd16;
  localparam logic [SIZE_W-1:0] RING_SIZE_RESET = 4'd4;
  localparam int unsigned RING_SIZE_MIN = 1;
  localparam int unsigned RING_SIZE_MAX = 12;
  localparam int unsigned TICKS_MIN = 1;
  localparam int unsigned TICKS_MAX = 15;
  localparam int unsigned NORM_TARGET_MIN = 1;
  localparam int unsigned NORM_TARGET_MAX = 31;

  // AXI RESPONSES
  localparam logic [1:0] RESP_OKAY = 2'b00;

endpackage
