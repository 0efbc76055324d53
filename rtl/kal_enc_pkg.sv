// Sizes of the UCI encoder.
package kal_enc_pkg;

  import kal_pkg::*;

  // PAYLOAD BUFFER OF KAL_JOBQ
  localparam int unsigned PAY_WORD_W = 64;
  localparam int unsigned PAY_IDX_W = 5;
  localparam int unsigned PAY_BIT_W = $clog2(PAY_WORD_W + 1);

  // CRC AND PC BITS
  localparam int unsigned A_CRC6_MAX = 19;  // CRC-6 and PC bits up to this A
  localparam int unsigned CRC_LONG_W = 11;
  localparam int unsigned CRC_SHORT_W = 6;
  localparam int unsigned N_PC_UCI = 3;
  localparam int unsigned PC_WM_MARGIN = 189;  // n_PC_wm = 1 when E - K + 3 > 192
  localparam int unsigned PC_PERIOD = 5;  // cyclic shift register y0..y4

  // PLACEMENT
  localparam int unsigned PLACE_BITS = 32;  // u positions per cycle
  localparam int unsigned PLACE_COUNT_W = $clog2(PLACE_BITS + 1);
  localparam int unsigned WINDOW_BITS = PLACE_BITS + PAY_WORD_W;
  localparam int unsigned WINDOW_COUNT_W = $clog2(WINDOW_BITS + 1);
  localparam int unsigned SUBBLOCK_LOG2 = 5;

  // RATE MATCHING
  localparam int unsigned RM_LANES = 16;  // coded bits per cycle within one interleaver column
  localparam int unsigned RM_LANE_W = $clog2(RM_LANES + 1);
  localparam int unsigned TRI_W = 8;  // triangle side T, up to 128
  localparam int unsigned TRI_SEARCH_STEPS = 7;

  // OUTPUT BUFFER AND STREAM
  localparam int unsigned OUT_WORD_W = 32;
  localparam int unsigned OUT_KEEP_W = OUT_WORD_W / 8;
  localparam int unsigned OUT_WORDS = E_MAX_UL / OUT_WORD_W;
  localparam int unsigned OUT_ADDR_W = $clog2(OUT_WORDS);
  localparam int unsigned OUT_BIT_W = $clog2(OUT_WORD_W);
  localparam int unsigned PACK_W = OUT_WORD_W + RM_LANES;

endpackage
