// Sizes and types shared by the LLR ingest, read-out and rate recovery units.
package kal_llr_pkg;

  import kal_pkg::*;

  // INGEST BANKS
  localparam int unsigned BANK_ADDR_W = 11;
  localparam int unsigned NCCE_W = 5;  // CCEs of a candidate, 1 to 16
  localparam int unsigned NORM_TARGET_W = 5;

  // CHANNEL BUFFER
  localparam int unsigned CHAN_WORDS = N_MAX_DL / LLRS_PER_BEAT;
  localparam int unsigned CHAN_WORD_W = 6;
  localparam int unsigned GOLD_SEL_W = 3;  // PBCH v, 0 for PDCCH
  localparam int unsigned NZ_W = 10;

endpackage
