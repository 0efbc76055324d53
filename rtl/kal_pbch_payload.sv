// PBCH payload descrambling and de-interleaving of TS 38.212 clauses 7.1.2 and 7.1.1.
module kal_pbch_payload
  import kal_pkg::*;
  import kal_tables_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                        i_start,
    input logic [PBCH_PAYLOAD_LEN-1:0] i_bits,       // decoded a_0 to a_31, scrambled and interleaved
    input logic [       CELL_ID_W-1:0] i_n_id_cell,
    input logic                        i_l_max_64,

    output logic                        o_done,
    output logic [PBCH_PAYLOAD_LEN-1:0] o_payload  // a-bar_0 to a-bar_31
);

  localparam int unsigned BYTES = PBCH_PAYLOAD_LEN / LLRS_PER_BEAT;
  localparam int unsigned STEP_W = $clog2(BYTES + 1);
  localparam int unsigned OFFSET_SEL_W = $clog2(GOLD_OFFSETS);
  localparam int unsigned SLOT_SFN_3RD = 7;  // interleaver slots of the SFN bits that select v
  localparam int unsigned SLOT_SFN_2ND = 8;
  localparam int unsigned SLOT_HRF = 10;
  localparam int unsigned SLOT_SSB = 11;
  localparam int unsigned SLOT_OTHER = 14;
  localparam int unsigned A_BAR = 24;
  localparam int unsigned SFN_MSB_FIRST = 1;
  localparam int unsigned SFN_MSB_BITS = 6;
  localparam int unsigned SFN_LSB_BITS = 4;
  localparam int unsigned SSB_BITS = 3;
  localparam int unsigned NOT_SCRAMBLED = PBCH_PAYLOAD_LEN;

  typedef logic [PBCH_PAYLOAD_LEN-1:0][PBCH_PAYLOAD_W:0] index_table_t;

  // Clause 7.1.1: interleaver slot j of payload bit a-bar_i, so a-bar_i = a_G(j)
  function automatic index_table_t slot_table();
    index_table_t table_out;
    int unsigned  j_sfn;
    int unsigned  j_ssb;
    int unsigned  j_other;
    j_sfn   = 0;
    j_ssb   = SLOT_SSB;
    j_other = SLOT_OTHER;
    for (int unsigned i = 0; i < PBCH_PAYLOAD_LEN; i++) begin
      if ((i >= SFN_MSB_FIRST && i < SFN_MSB_FIRST + SFN_MSB_BITS) || (i >= A_BAR && i < A_BAR + SFN_LSB_BITS)) begin
        table_out[i] = (PBCH_PAYLOAD_W + 1)'(j_sfn);
        j_sfn++;
      end else if (i == A_BAR + SFN_LSB_BITS) begin
        table_out[i] = (PBCH_PAYLOAD_W + 1)'(SLOT_HRF);
      end else if (i > A_BAR + SFN_LSB_BITS) begin
        table_out[i] = (PBCH_PAYLOAD_W + 1)'(j_ssb);
        j_ssb++;
      end else begin
        table_out[i] = (PBCH_PAYLOAD_W + 1)'(j_other);
        j_other++;
      end
    end
    return table_out;
  endfunction

  // Clause 7.1.2: index j of c(j + vM) for each a_i, NOT_SCRAMBLED for the bits left in clear
  function automatic index_table_t scramble_table(input logic l_max_64);
    index_table_t table_out;
    int unsigned j;
    logic clear;
    j = 0;
    for (int unsigned i = 0; i < PBCH_PAYLOAD_LEN; i++) begin
      clear = (i == 32'(PBCH_PAYLOAD_G[SLOT_SFN_3RD])) || (i == 32'(PBCH_PAYLOAD_G[SLOT_SFN_2ND])) ||
          (i == 32'(PBCH_PAYLOAD_G[SLOT_HRF]));
      for (int unsigned s = 0; s < SSB_BITS; s++) begin
        if (l_max_64 && i == 32'(PBCH_PAYLOAD_G[SLOT_SSB+s])) clear = 1'b1;
      end
      if (clear) begin
        table_out[i] = (PBCH_PAYLOAD_W + 1)'(NOT_SCRAMBLED);
      end else begin
        table_out[i] = (PBCH_PAYLOAD_W + 1)'(j);
        j++;
      end
    end
    return table_out;
  endfunction

  localparam index_table_t SLOT = slot_table();
  localparam index_table_t SCRAMBLE_M29 = scramble_table(1'b0);
  localparam index_table_t SCRAMBLE_M26 = scramble_table(1'b1);

  logic [PBCH_PAYLOAD_LEN-1:0] bits_r;
  logic                        l_max_64_r;
  logic [          STEP_W-1:0] step_r;
  logic [PBCH_PAYLOAD_LEN-1:0] sequence_r;
  logic                        finish_r;
  logic                        done_r;
  logic [PBCH_PAYLOAD_LEN-1:0] payload_r;
  logic [    OFFSET_SEL_W-1:0] offset_sel;
  logic [   LLRS_PER_BEAT-1:0] gold_bits;
  logic                        gold_step;

  // GOLD SEQUENCE FROM c(vM)
  always_comb begin
    logic [1:0] v;
    v = {i_bits[PBCH_PAYLOAD_G[SLOT_SFN_3RD]], i_bits[PBCH_PAYLOAD_G[SLOT_SFN_2ND]]};
    offset_sel = OFFSET_SEL_W'(i_l_max_64 ? GOLD_PBCH_PAYLOAD_M26 : GOLD_PBCH_PAYLOAD_M29) + OFFSET_SEL_W'(v);
  end

  assign gold_step = (step_r != '0);

  kal_gold u_gold (
      .clk     (clk),
      .rst_n   (rst_n),
      .i_load  (i_start),
      .i_c_init(GOLD_W'(i_n_id_cell)),
      .i_offset(offset_sel),
      .i_step  (gold_step),
      .o_bits  (gold_bits)
  );

  // Eight sequence bits per cycle, four cycles after the load
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bits_r <= '0;
      l_max_64_r <= 1'b0;
      step_r <= '0;
      sequence_r <= '0;
      finish_r <= 1'b0;
    end else begin
      finish_r <= (step_r == STEP_W'(1));
      if (i_start) begin
        bits_r <= i_bits;
        l_max_64_r <= i_l_max_64;
        step_r <= STEP_W'(BYTES);
      end else if (gold_step) begin
        sequence_r <= {gold_bits, sequence_r[PBCH_PAYLOAD_LEN-1:LLRS_PER_BEAT]};
        step_r <= step_r - STEP_W'(1);
      end
    end
  end

  // DESCRAMBLE AND DE-INTERLEAVE
  logic [PBCH_PAYLOAD_LEN-1:0] clear_bits;
  logic [PBCH_PAYLOAD_LEN-1:0] payload;

  always_comb begin
    for (int i = 0; i < PBCH_PAYLOAD_LEN; i++) begin
      logic [PBCH_PAYLOAD_W:0] index;
      index = l_max_64_r ? SCRAMBLE_M26[i] : SCRAMBLE_M29[i];
      clear_bits[i] = bits_r[i] ^ (index != (PBCH_PAYLOAD_W + 1)'(NOT_SCRAMBLED) &&
          sequence_r[index[PBCH_PAYLOAD_W-1:0]]);
    end
    for (int i = 0; i < PBCH_PAYLOAD_LEN; i++) begin
      payload[i] = clear_bits[PBCH_PAYLOAD_G[SLOT[i][PBCH_PAYLOAD_W-1:0]]];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_r <= 1'b0;
      payload_r <= '0;
    end else begin
      done_r <= finish_r;
      if (finish_r) payload_r <= payload;
    end
  end

  assign o_done = done_r;
  assign o_payload = payload_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) i_start |-> step_r == '0 && !finish_r);
`endif

endmodule
