// Candidate read-out from an ingest bank, normalized by mean magnitude to 6-bit sign-magnitude.
module kal_llr_norm
  import kal_pkg::*;
  import kal_llr_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      i_start,
    input  logic                      i_bank,
    input  logic  [        CCE_W-1:0] i_cce,
    input  logic  [       NCCE_W-1:0] i_ncce,
    input  logic  [          E_W-1:0] i_e,
    input  logic                      i_abort,
    input  logic  [    CCE_SUM_W-1:0] i_erase_thr,
    input  logic  [NORM_TARGET_W-1:0] i_norm_target,
    output logic                      o_idle,
    output logic                      o_sum_bank,
    output logic  [        CCE_W-1:0] o_sum_cce,
    input  logic  [    CCE_SUM_W-1:0] i_sum,
    output logic                      o_ram_read,
    output logic                      o_ram_bank,
    output logic  [  BANK_ADDR_W-1:0] o_ram_addr,
    input  llr_t  [LLRS_PER_BEAT-1:0] i_ram_data,
    input  logic                      i_ram_valid,
    output logic                      o_verdict_valid,
    output logic                      o_all_zero,
    output logic                      o_erased,
    output logic                      o_llr_valid,
    output nllr_t [LLRS_PER_BEAT-1:0] o_llr,
    output logic                      o_llr_last
);

  localparam int unsigned LEAD_W = 5;  // leading-one index of an 18-bit sum
  localparam int unsigned TARGET_W = 16;  // NORM_TARGET * 108 * 16 fits
  localparam int unsigned FRACTION_W = 6;
  localparam int unsigned RECIP_SPLIT = 8;
  localparam int unsigned RECIP_SHIFT = 12;
  localparam int unsigned SCALE_W = CAND_SUM_W;
  localparam int unsigned PRODUCT_W = MAG_W + SCALE_W;
  localparam int unsigned LOW_PRODUCT_W = TARGET_W + RECIP_SPLIT;
  localparam int unsigned HIGH_PRODUCT_W = TARGET_W + kal_tables_pkg::RECIP_W - RECIP_SPLIT;
  localparam int unsigned BEATS_W = 8;  // 216 beats at most
  localparam int unsigned POS_W = 7;
  localparam int unsigned HALF_LANES = LLRS_PER_BEAT / 2;
  localparam int unsigned NORM_STAGES = 4;
  localparam int unsigned CLAMP_RAW = 2 * NMAG_MAX;

  typedef enum logic [1:0] {
    IDLE,
    SCAN,
    NORM,
    STREAM
  } read_state_e;

  read_state_e                                              state_r;
  read_state_e                                              state_nxt;

  // REQUEST
  logic                                                     bank_r;
  logic        [                  CCE_W-1:0]                cce_r;
  logic        [                 NCCE_W-1:0]                ncce_r;
  logic        [                    E_W-1:0]                e_r;
  logic        [              CCE_SUM_W-1:0]                erase_thr_r;
  logic        [          NORM_TARGET_W-1:0]                norm_target_r;

  // SCAN
  logic        [                 NCCE_W-1:0]                scan_index_r;
  logic                                                     lookup_valid_r;  // sum read in the bank
  logic                                                     lookup_last_r;
  logic        [         $clog2(AL_MAX)-1:0]                lookup_index_r;
  logic                                                     sum_valid_r;
  logic                                                     sum_last_r;
  logic        [         $clog2(AL_MAX)-1:0]                sum_index_r;
  logic        [              CCE_SUM_W-1:0]                sum_r;
  logic        [             CAND_SUM_W-1:0]                total_r;
  logic        [             CAND_SUM_W-1:0]                total_nxt;
  logic        [                 NCCE_W-1:0]                kept_r;  // non-erased CCEs
  logic        [                 NCCE_W-1:0]                kept_nxt;
  logic                                                     all_zero_r;
  logic                                                     all_zero_nxt;
  logic        [                 AL_MAX-1:0]                erased_cce_r;
  logic        [                 AL_MAX-1:0]                erased_cce_nxt;
  logic                                                     sum_erased;
  logic                                                     verdict_valid_r;
  logic                                                     verdict_all_zero_r;
  logic                                                     verdict_erased_r;

  // SCALE PIPELINE
  logic        [            NORM_STAGES-1:0]                norm_stage_r;
  logic        [                 LEAD_W-1:0]                lead;
  logic        [                 LEAD_W-1:0]                lead_r;
  logic        [               TARGET_W-1:0]                target;
  logic        [               TARGET_W-1:0]                target_r;
  logic        [             CAND_SUM_W-1:0]                norm_total_r;
  logic        [             FRACTION_W-1:0]                fraction;
  logic        [kal_tables_pkg::RECIP_W-1:0]                recip_r;
  logic        [          LOW_PRODUCT_W-1:0]                low_product_r;
  logic        [         HIGH_PRODUCT_W-1:0]                high_product_r;
  logic        [LOW_PRODUCT_W+RECIP_SPLIT:0]                scaled_target;
  logic        [                SCALE_W-1:0]                scale_r;
  logic        [                 LEAD_W-1:0]                shift_r;  // sh - 1 = e + 1

  // STREAM
  logic        [            BANK_ADDR_W-1:0]                base_word;
  logic        [            BANK_ADDR_W-1:0]                read_addr_r;
  logic        [                  BEATS_W:0]                reads_left_r;
  logic                                                     half_r;  // odd first CCE starts at lane 4
  logic                                                     primed_r;
  llr_t        [             HALF_LANES-1:0]                upper_r;
  logic        [                  BEATS_W:0]                beats_left_r;
  logic        [                    E_W-1:0]                llrs_left_r;
  logic        [                  POS_W-1:0]                pos_r;
  logic        [                 NCCE_W-1:0]                cce_index_r;
  logic                                                     beat_valid;
  llr_t        [          LLRS_PER_BEAT-1:0]                beat;
  logic        [          LLRS_PER_BEAT-1:0]                beat_keep;
  logic                                                     beat_valid_r;
  logic                                                     beat_last_r;
  llr_t        [          LLRS_PER_BEAT-1:0]                beat_r;  // erased and excess lanes at +0
  logic                                                     product_valid_r;
  logic                                                     product_last_r;
  logic        [          LLRS_PER_BEAT-1:0][PRODUCT_W-1:0] product_r;
  logic        [          LLRS_PER_BEAT-1:0]                product_sign_r;
  logic        [          LLRS_PER_BEAT-1:0][PRODUCT_W-1:0] rounded;
  logic                                                     out_valid_r;
  logic                                                     out_last_r;
  nllr_t       [          LLRS_PER_BEAT-1:0]                out_r;

  // CONTROL
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      IDLE: if (i_start) state_nxt = SCAN;
      SCAN: begin
        if (verdict_valid_r) state_nxt = (verdict_all_zero_r || verdict_erased_r) ? IDLE : NORM;
      end
      NORM: if (norm_stage_r[NORM_STAGES-1]) state_nxt = STREAM;
      STREAM: if (out_valid_r && out_last_r) state_nxt = IDLE;
      default: state_nxt = IDLE;
    endcase
    if (i_abort) state_nxt = IDLE;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) state_r <= IDLE;
    else state_r <= state_nxt;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_r        <= 1'b0;
      cce_r         <= '0;
      ncce_r        <= '0;
      e_r           <= '0;
      erase_thr_r   <= '0;
      norm_target_r <= '0;
    end else if (state_r == IDLE && i_start) begin
      bank_r        <= i_bank;
      cce_r         <= i_cce;
      ncce_r        <= i_ncce;
      e_r           <= i_e;
      erase_thr_r   <= i_erase_thr;
      norm_target_r <= i_norm_target;
    end
  end

  assign o_idle = state_r == IDLE;

  // SUM SCAN
  // One CCE sum per cycle is read. The bank returns it a cycle after its address, and it is registered here and
  // accumulated a cycle later. The read address is a counter rather than cce_r plus the scan index, to keep the
  // adder out of the read path.
  logic [CCE_W-1:0] sum_cce_r;

  assign o_sum_bank = bank_r;
  assign o_sum_cce  = sum_cce_r;

  always_ff @(posedge clk) begin
    if (!rst_n) sum_cce_r <= '0;
    else if (state_r == IDLE && i_start) sum_cce_r <= i_cce;
    else if (state_r == SCAN && scan_index_r != ncce_r) sum_cce_r <= sum_cce_r + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || state_r != SCAN) begin
      scan_index_r   <= '0;
      lookup_valid_r <= 1'b0;
      lookup_last_r  <= 1'b0;
      lookup_index_r <= '0;
      sum_valid_r    <= 1'b0;
      sum_last_r     <= 1'b0;
      sum_index_r    <= '0;
    end else begin
      if (scan_index_r != ncce_r) scan_index_r <= scan_index_r + 1'b1;
      lookup_valid_r <= scan_index_r != ncce_r;
      lookup_last_r  <= scan_index_r == ncce_r - 1'b1;
      lookup_index_r <= scan_index_r[$clog2(AL_MAX)-1:0];
      sum_valid_r    <= lookup_valid_r;
      sum_last_r     <= lookup_last_r;
      sum_index_r    <= lookup_index_r;
    end
  end

  always_ff @(posedge clk) begin
    sum_r <= i_sum;
  end

  assign sum_erased = sum_r < erase_thr_r;

  always_comb begin
    total_nxt      = total_r;
    kept_nxt       = kept_r;
    all_zero_nxt   = all_zero_r;
    erased_cce_nxt = erased_cce_r;
    if (sum_valid_r) begin
      if (!sum_erased) begin
        total_nxt = total_r + CAND_SUM_W'(sum_r);
        kept_nxt  = kept_r + 1'b1;
      end
      if (sum_r != '0) all_zero_nxt = 1'b0;
      erased_cce_nxt[sum_index_r] = sum_erased;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || state_r == IDLE) begin
      total_r            <= '0;
      kept_r             <= '0;
      all_zero_r         <= 1'b1;
      erased_cce_r       <= '0;
      verdict_valid_r    <= 1'b0;
      verdict_all_zero_r <= 1'b0;
      verdict_erased_r   <= 1'b0;
    end else begin
      total_r            <= total_nxt;
      kept_r             <= kept_nxt;
      all_zero_r         <= all_zero_nxt;
      erased_cce_r       <= erased_cce_nxt;
      verdict_valid_r    <= sum_valid_r && sum_last_r && !i_abort;
      verdict_all_zero_r <= all_zero_nxt;
      verdict_erased_r   <= !all_zero_nxt && kept_nxt == '0;
    end
  end

  assign o_verdict_valid = verdict_valid_r;
  assign o_all_zero      = verdict_all_zero_r;
  assign o_erased        = verdict_erased_r;

  // SCALE
  // M = (NORM_TARGET * 108 * c * RECIP[f]) >> 12 with the multiply split in two halves of the
  // reciprocal, so no stage holds a full 16x15 multiplier.
  always_comb begin
    lead = '0;
    for (int b = 0; b < CAND_SUM_W; b++) begin
      if (total_r[b]) lead = LEAD_W'(b);
    end
    target = TARGET_W'(norm_target_r) * TARGET_W'(CCE_LLRS) * TARGET_W'(kept_r);
    fraction = FRACTION_W'({norm_total_r, FRACTION_W'(0)} >> lead_r);
    scaled_target = (LOW_PRODUCT_W + RECIP_SPLIT + 1)'(high_product_r) << RECIP_SPLIT;
    scaled_target = scaled_target + (LOW_PRODUCT_W + RECIP_SPLIT + 1)'(low_product_r);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || state_r != NORM) begin
      norm_stage_r <= '0;
    end else begin
      norm_stage_r <= {norm_stage_r[NORM_STAGES-2:0], 1'b0};
      if (norm_stage_r == '0) norm_stage_r <= NORM_STAGES'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (state_r == SCAN && verdict_valid_r) begin
      lead_r       <= lead;
      target_r     <= target;
      norm_total_r <= total_r;
    end
    recip_r        <= kal_tables_pkg::RECIP[fraction];
    low_product_r  <= LOW_PRODUCT_W'(target_r) * LOW_PRODUCT_W'(recip_r[RECIP_SPLIT-1:0]);
    high_product_r <= HIGH_PRODUCT_W'(target_r) * HIGH_PRODUCT_W'(recip_r[kal_tables_pkg::RECIP_W-1:RECIP_SPLIT]);
    if (state_r == NORM && norm_stage_r[NORM_STAGES-1]) begin
      scale_r <= SCALE_W'(scaled_target >> RECIP_SHIFT);
      shift_r <= lead_r + 1'b1;
    end
  end

  // BANK READS
  // CCE c starts at LLR 108c, which is word 27c/2, at lane 4 when c is odd.
  assign base_word = BANK_ADDR_W'((27 * 32'(cce_r)) >> 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_addr_r  <= '0;
      reads_left_r <= '0;
      half_r       <= 1'b0;
    end else if (state_r == NORM && norm_stage_r[NORM_STAGES-1]) begin
      read_addr_r  <= base_word;
      reads_left_r <= (BEATS_W + 1)'((32'(e_r) + 7) >> 3) + (BEATS_W + 1)'(cce_r[0]);
      half_r       <= cce_r[0];
    end else if (o_ram_read) begin
      read_addr_r  <= read_addr_r + 1'b1;
      reads_left_r <= reads_left_r - 1'b1;
    end
  end

  assign o_ram_read = state_r == STREAM && reads_left_r != '0;
  assign o_ram_bank = bank_r;
  assign o_ram_addr = read_addr_r;

  // ALIGN AND MASK
  // Read data is taken only while streaming. After an abort, reads still in flight return during
  // the next request's scan and are dropped there.
  always_comb begin
    beat_valid = state_r == STREAM && i_ram_valid && (primed_r || !half_r);
    for (int l = 0; l < LLRS_PER_BEAT; l++) begin
      if (!half_r) beat[l] = i_ram_data[l];
      else if (l < HALF_LANES) beat[l] = upper_r[l];
      else beat[l] = i_ram_data[l-HALF_LANES];
    end

    for (int l = 0; l < LLRS_PER_BEAT; l++) begin
      if (32'(pos_r) + l >= CCE_LLRS) begin
        beat_keep[l] = !erased_cce_r[4'(cce_index_r+1'b1)];
      end else begin
        beat_keep[l] = !erased_cce_r[4'(cce_index_r)];
      end
      if (32'(llrs_left_r) <= l) beat_keep[l] = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      primed_r     <= 1'b0;
      beats_left_r <= '0;
      llrs_left_r  <= '0;
      pos_r        <= '0;
      cce_index_r  <= '0;
    end else if (state_r == NORM) begin
      primed_r     <= 1'b0;
      beats_left_r <= (BEATS_W + 1)'((32'(e_r) + 7) >> 3);
      llrs_left_r  <= e_r;
      pos_r        <= '0;
      cce_index_r  <= '0;
    end else if (state_r == STREAM && i_ram_valid) begin
      primed_r <= 1'b1;
      if (beat_valid) begin
        beats_left_r <= beats_left_r - 1'b1;
        llrs_left_r  <= (llrs_left_r > E_W'(LLRS_PER_BEAT)) ? llrs_left_r - E_W'(LLRS_PER_BEAT) : '0;
        if (32'(pos_r) + LLRS_PER_BEAT >= CCE_LLRS) begin
          pos_r       <= POS_W'(32'(pos_r) + LLRS_PER_BEAT - CCE_LLRS);
          cce_index_r <= cce_index_r + 1'b1;
        end else begin
          pos_r <= pos_r + POS_W'(LLRS_PER_BEAT);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state_r == STREAM && i_ram_valid) begin
      for (int l = 0; l < HALF_LANES; l++) upper_r[l] <= i_ram_data[l+HALF_LANES];
    end
  end

  // NORMALIZE
  // The masked beat is registered before the multipliers, to keep the lane select and the erase mask out of the
  // multiply cycle.
  always_ff @(posedge clk) begin
    if (!rst_n || i_abort) begin
      beat_valid_r    <= 1'b0;
      beat_last_r     <= 1'b0;
      product_valid_r <= 1'b0;
      product_last_r  <= 1'b0;
    end else begin
      beat_valid_r    <= beat_valid;
      beat_last_r     <= beats_left_r == (BEATS_W + 1)'(1);
      product_valid_r <= beat_valid_r;
      product_last_r  <= beat_last_r;
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < LLRS_PER_BEAT; l++) begin
      beat_r[l].mag     <= beat_keep[l] ? beat[l].mag : '0;
      beat_r[l].sign    <= beat[l].sign;
      product_r[l]      <= PRODUCT_W'(beat_r[l].mag) * PRODUCT_W'(scale_r);
      product_sign_r[l] <= beat_r[l].sign;
    end
  end

  always_comb begin
    for (int l = 0; l < LLRS_PER_BEAT; l++) rounded[l] = product_r[l] >> shift_r;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || i_abort) begin
      out_valid_r <= 1'b0;
      out_last_r  <= 1'b0;
    end else begin
      out_valid_r <= product_valid_r;
      out_last_r  <= product_valid_r && product_last_r;
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < LLRS_PER_BEAT; l++) begin
      if (rounded[l] >= PRODUCT_W'(CLAMP_RAW)) out_r[l].mag <= NMAG_W'(NMAG_MAX);
      else out_r[l].mag <= NMAG_W'((rounded[l] + 1'b1) >> 1);
      out_r[l].sign <= product_sign_r[l] && rounded[l] != '0;
    end
  end

  assign o_llr_valid = out_valid_r;
  assign o_llr_last  = out_last_r;
  assign o_llr       = out_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [E_W:0] streamed_r;

  always_ff @(posedge clk) begin
    if (!rst_n || (state_r == IDLE && i_start)) streamed_r <= '0;
    else if (out_valid_r) streamed_r <= streamed_r + (E_W + 1)'(LLRS_PER_BEAT);
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      i_start && o_idle |-> i_ncce >= NCCE_W'(1) && i_ncce <= NCCE_W'(AL_MAX)
      && i_e != '0 && 32'(i_e) <= CCE_LLRS * 32'(i_ncce)
      && 32'(i_cce) + 32'(i_ncce) <= CCES_PER_BANK);
  assert property (@(posedge clk) disable iff (!rst_n) i_start |-> o_idle);
  assert property (@(posedge clk) disable iff (!rst_n) state_r == SCAN |-> o_sum_cce == cce_r + CCE_W'(scan_index_r));
  assert property (@(posedge clk) disable iff (!rst_n) state_r == SCAN && sum_valid_r |-> $past(
      o_sum_cce, 2
  ) == cce_r + CCE_W'(sum_index_r));
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid_r && out_last_r |-> 32'(streamed_r) + LLRS_PER_BEAT == ((32'(e_r) + 7) / 8) * 8);
  assert property (@(posedge clk) disable iff (!rst_n) out_valid_r && out_last_r && (e_r % 8) != 0 |-> out_r[7] == '0);
  assert property (@(posedge clk) disable iff (!rst_n) out_valid_r && out_last_r |-> beats_left_r == '0);
  assert property (@(posedge clk) disable iff (!rst_n) o_llr_valid |-> state_r == STREAM || i_abort);
  assert property (@(posedge clk) disable iff (!rst_n)
      state_r == NORM && norm_stage_r[NORM_STAGES-1] |-> (scaled_target >> RECIP_SHIFT) < (1 << SCALE_W));
`endif

endmodule
