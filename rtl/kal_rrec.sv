// Descrambling and rate recovery into a double-buffered channel LLR memory.
module kal_rrec
  import kal_pkg::*;
  import kal_llr_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  i_start,
    input  logic     [kal_tables_pkg::GOLD_W-1:0] i_c_init,
    input  logic     [            GOLD_SEL_W-1:0] i_gold_offset,
    input  logic     [                   E_W-1:0] i_e,
    input  logic     [                   K_W-1:0] i_k,
    input  logic     [               LOG_N_W-1:0] i_log2_n,
    input  rm_mode_e                              i_rm_mode,
    input  logic                                  i_abort,
    output logic                                  o_idle,
    input  logic                                  i_llr_valid,
    input  nllr_t    [         LLRS_PER_BEAT-1:0] i_llr,
    output logic                                  o_done,
    output logic     [                  NZ_W-1:0] o_nz,
    output logic                                  o_erased,
    input  logic                                  i_swap,
    input  logic                                  i_chan_rd,
    input  logic     [          CHAN_BLOCK_W-1:0] i_chan_blk_lo,
    input  logic     [          CHAN_BLOCK_W-1:0] i_chan_blk_hi,
    output llr_t     [                 LANES-1:0] o_chan_lo,
    output llr_t     [                 LANES-1:0] o_chan_hi
);

  localparam int unsigned WORD_W = LLRS_PER_BEAT * LLR_W;
  localparam int unsigned SLOT_IDX_W = $clog2(LLRS_PER_BEAT);
  localparam int unsigned WORDS_PER_BLOCK = LANES / LLRS_PER_BEAT;
  localparam int unsigned POSITION_W = LOG_N_MAX_DL;
  localparam int unsigned SUBBLOCK_SHIFT_W = 3;
  localparam int unsigned BEATS_W = 8;  // 216 beats at most
  localparam int unsigned COUNT_W = $clog2(LANES + 1);
  localparam int unsigned WRITE_PORTS = 2;  // eight y positions touch at most two channel words
  localparam int unsigned GOLD_INDEX_W = $clog2(kal_tables_pkg::GOLD_OFFSETS);
  localparam int unsigned BUFFERS = 2;

  typedef enum logic [1:0] {
    IDLE,
    RECOVER,
    COUNT
  } rrec_state_e;

  typedef llr_t [LLRS_PER_BEAT-1:0] word_t;
  typedef logic [CHAN_WORDS-1:0][WORD_W-1:0] buffer_t;

  rrec_state_e                                                      state_r;
  rrec_state_e                                                      state_nxt;

  // ATTEMPT PARAMETERS
  logic        [             E_W-1:0]                               e_r;
  logic        [             K_W-1:0]                               k_r;
  logic        [         LOG_N_W-1:0]                               log2_n_r;
  rm_mode_e                                                         rm_mode_r;
  logic        [      SLOT_IDX_W-1:0]                               shift_r;  // puncturing offset (N - E) mod 8
  logic        [     CHAN_WORD_W-1:0]                               last_group_r;  // N/8 - 1

  // INPUT STAGE
  logic        [           BEATS_W:0]                               beats_left_r;
  logic        [             E_W-1:0]                               llrs_left_r;
  logic        [     CHAN_WORD_W-1:0]                               group_r;
  word_t                                                            hold_r;
  logic        [   LLRS_PER_BEAT-1:0]                               hold_valid_r;
  logic        [   LLRS_PER_BEAT-1:0]                               gold_bits;
  word_t                                                            descrambled;
  logic        [   LLRS_PER_BEAT-1:0]                               lane_valid;
  word_t                                                            group_data;
  logic        [   LLRS_PER_BEAT-1:0]                               group_mask;
  logic                                                             accept;

  // MAPPING STAGE
  logic                                                             map_valid_r;
  logic                                                             map_last_r;
  logic        [     CHAN_WORD_W-1:0]                               map_group_r;
  word_t                                                            map_data_r;
  logic        [   LLRS_PER_BEAT-1:0]                               map_mask_r;
  logic        [   LLRS_PER_BEAT-1:0][   POSITION_W-1:0]            position;
  logic        [SUBBLOCK_SHIFT_W-1:0]                               subblock_shift;
  logic        [     WRITE_PORTS-1:0][  CHAN_WORD_W-1:0]            port_word;
  logic        [   LLRS_PER_BEAT-1:0]                               in_first;
  word_t       [     WRITE_PORTS-1:0]                               port_data;
  logic        [     WRITE_PORTS-1:0][LLRS_PER_BEAT-1:0]            port_mask;

  // WRITE STAGE
  logic                                                             write_valid_r;
  logic                                                             write_last_r;
  logic        [     WRITE_PORTS-1:0][  CHAN_WORD_W-1:0]            write_word_r;
  word_t       [     WRITE_PORTS-1:0]                               write_data_r;
  logic        [     WRITE_PORTS-1:0][LLRS_PER_BEAT-1:0]            write_mask_r;
  word_t       [     WRITE_PORTS-1:0]                               old_word;
  word_t       [     WRITE_PORTS-1:0]                               new_word;
  logic                                                             init;
  logic                                                             clear_r;  // spare buffer fill, the cycle after init
  word_t                                                            init_word;

  // BUFFERS
  logic                                                             active_r;
  logic        [         BUFFERS-1:0][   CHAN_WORDS-1:0]            buffer_wr_en;
  buffer_t     [         BUFFERS-1:0]                               buffer_wr_data;
  logic        [         BUFFERS-1:0][       WORD_W-1:0]            unused_word_zero;
  logic        [         BUFFERS-1:0][ CHAN_BLOCK_W-1:0]            block_lo_sel;
  logic        [         BUFFERS-1:0][ CHAN_BLOCK_W-1:0]            block_hi_sel;
  buffer_t     [         BUFFERS-1:0]                               buffer_words;
  logic        [         BUFFERS-1:0][        LANES-1:0][LLR_W-1:0] block_lo;
  logic        [         BUFFERS-1:0][        LANES-1:0][LLR_W-1:0] block_hi;
  llr_t        [           LANES-1:0]                               chan_lo_r;
  llr_t        [           LANES-1:0]                               chan_hi_r;

  // NONZERO COUNT
  logic        [    CHAN_BLOCK_W-1:0]                               count_block_r;
  logic        [    CHAN_BLOCK_W-1:0]                               last_block;
  logic                                                             count_valid_r;
  logic                                                             count_issued_r;
  logic        [         COUNT_W-1:0]                               block_count;
  logic        [         COUNT_W-1:0]                               block_count_r;
  logic        [            NZ_W-1:0]                               nonzero_r;
  logic        [            NZ_W-1:0]                               shortened;
  logic        [            NZ_W-1:0]                               nz;
  logic                                                             done_r;
  logic        [            NZ_W-1:0]                               nz_r;
  logic                                                             erased_r;

  // Saturating sign-magnitude sum, zero as +0
  function automatic llr_t add_llr(input llr_t a, input llr_t b);
    llr_t           sum;
    logic [MAG_W:0] total;
    if (a.sign == b.sign) begin
      total    = {1'b0, a.mag} + {1'b0, b.mag};
      sum.sign = a.sign;
      sum.mag  = total > (MAG_W + 1)'(MAG_MAX) ? MAG_W'(MAG_MAX) : total[MAG_W-1:0];
    end else if (a.mag >= b.mag) begin
      sum.sign = a.sign;
      sum.mag  = a.mag - b.mag;
    end else begin
      sum.sign = b.sign;
      sum.mag  = b.mag - a.mag;
    end
    if (sum.mag == '0) sum.sign = 1'b0;
    return sum;
  endfunction

  // CONTROL
  assign accept = state_r == RECOVER && i_llr_valid && beats_left_r != '0;

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      IDLE:    if (i_start) state_nxt = RECOVER;
      RECOVER: if (write_valid_r && write_last_r) state_nxt = COUNT;
      COUNT:   if (done_r) state_nxt = IDLE;
      default: state_nxt = IDLE;
    endcase
    if (i_abort) state_nxt = IDLE;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_r <= IDLE;
      clear_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      clear_r <= init;
    end
  end

  assign o_idle = state_r == IDLE && !clear_r;
  assign init   = o_idle && i_start;

  always_ff @(posedge clk) begin
    if (init) begin
      e_r          <= i_e;
      k_r          <= i_k;
      log2_n_r     <= i_log2_n;
      rm_mode_r    <= i_rm_mode;
      shift_r      <= i_rm_mode == RM_PUNCTURE ? SLOT_IDX_W'((E_W'(1) << i_log2_n) - i_e) : '0;
      last_group_r <= CHAN_WORD_W'((1 << (i_log2_n - 3)) - 1);
    end
  end

  // DESCRAMBLE
  kal_gold u_gold (
      .clk     (clk),
      .rst_n   (rst_n),
      .i_load  (init),
      .i_c_init(i_c_init),
      .i_offset(GOLD_INDEX_W'(kal_tables_pkg::GOLD_PBCH_DESCRAMBLE) + GOLD_INDEX_W'(i_gold_offset)),
      .i_step  (accept),
      .o_bits  (gold_bits)
  );

  always_comb begin
    for (int l = 0; l < LLRS_PER_BEAT; l++) begin
      lane_valid[l]       = 32'(llrs_left_r) > l;
      descrambled[l].mag  = MAG_W'(i_llr[l].mag);
      descrambled[l].sign = (i_llr[l].sign ^ gold_bits[l]) && i_llr[l].mag != '0;
      if (!lane_valid[l]) descrambled[l] = '0;
    end
  end

  // Y GROUPS
  // Under puncturing the E LLRs start at y position N - E, so each group takes the last
  // shift_r lanes of the previous beat and the first lanes of this one.
  always_comb begin
    for (int j = 0; j < LLRS_PER_BEAT; j++) begin
      if (j < 32'(shift_r)) begin
        group_data[j] = hold_r[LLRS_PER_BEAT+j-32'(shift_r)];
        group_mask[j] = hold_valid_r[LLRS_PER_BEAT+j-32'(shift_r)];
      end else begin
        group_data[j] = descrambled[j-32'(shift_r)];
        group_mask[j] = lane_valid[j-32'(shift_r)];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (init) begin
      beats_left_r <= (BEATS_W + 1)'((32'(i_e) + 7) >> 3);
      llrs_left_r  <= i_e;
      hold_valid_r <= '0;
      if (i_rm_mode == RM_PUNCTURE) group_r <= CHAN_WORD_W'(((E_W'(1) << i_log2_n) - i_e) >> 3);
      else group_r <= '0;
    end else if (accept) begin
      beats_left_r <= beats_left_r - 1'b1;
      llrs_left_r  <= llrs_left_r > E_W'(LLRS_PER_BEAT) ? llrs_left_r - E_W'(LLRS_PER_BEAT) : '0;
      hold_valid_r <= lane_valid;
      if (rm_mode_r == RM_REPEAT && group_r == last_group_r) group_r <= '0;
      else group_r <= group_r + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) hold_r <= descrambled;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || i_abort) begin
      map_valid_r <= 1'b0;
      map_last_r  <= 1'b0;
    end else begin
      map_valid_r <= accept;
      map_last_r  <= accept && beats_left_r == (BEATS_W + 1)'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      map_group_r <= group_r;
      map_data_r  <= group_data;
      map_mask_r  <= group_mask;
    end
  end

  // SUB-BLOCK DE-INTERLEAVE
  // Position n goes to d[J(n)], J(n) = P(n >> (log2 N - 5)) * N/32 + n mod N/32. Eight consecutive
  // positions touch at most two channel words (one for N >= 256), so two word ports suffice.
  always_comb begin
    subblock_shift = SUBBLOCK_SHIFT_W'(log2_n_r - LOG_N_W'(LOG_N_MIN));
    for (int l = 0; l < LLRS_PER_BEAT; l++) begin
      logic [POSITION_W-1:0] n;
      logic [POSITION_W-1:0] low_mask;
      n = {map_group_r, SLOT_IDX_W'(l)};
      low_mask = (POSITION_W'(1) << subblock_shift) - 1'b1;
      position[l] = (POSITION_W'(kal_tables_pkg::SUBBLOCK_P[5'(n>>subblock_shift)]) << subblock_shift) | (n & low_mask);
    end

    port_word[0] = position[0][POSITION_W-1:SLOT_IDX_W];
    port_word[1] = port_word[0];
    for (int l = 0; l < LLRS_PER_BEAT; l++) begin
      in_first[l] = position[l][POSITION_W-1:SLOT_IDX_W] == port_word[0];
      if (!in_first[l]) port_word[1] = position[l][POSITION_W-1:SLOT_IDX_W];
    end

    port_data = '0;
    port_mask = '0;
    for (int s = 0; s < LLRS_PER_BEAT; s++) begin
      for (int l = 0; l < LLRS_PER_BEAT; l++) begin
        if (map_mask_r[l] && position[l][SLOT_IDX_W-1:0] == SLOT_IDX_W'(s)) begin
          if (in_first[l]) begin
            port_data[0][s] = map_data_r[l];
            port_mask[0][s] = 1'b1;
          end else begin
            port_data[1][s] = map_data_r[l];
            port_mask[1][s] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || i_abort) begin
      write_valid_r <= 1'b0;
      write_last_r  <= 1'b0;
    end else begin
      write_valid_r <= map_valid_r;
      write_last_r  <= map_valid_r && map_last_r;
    end
  end

  always_ff @(posedge clk) begin
    if (map_valid_r) begin
      write_word_r <= port_word;
      write_data_r <= port_data;
      write_mask_r <= port_mask;
    end
  end

  // READ-MODIFY-WRITE
  // Repeated copies add into the spare buffer in the cycle they are read, so a word written in
  // one cycle is read back correctly in the next without a bypass.
  always_comb begin
    for (int p = 0; p < WRITE_PORTS; p++) begin
      old_word[p] = p == 0 ? word_t'(block_lo[!active_r][write_word_r[0][SLOT_IDX_W-1:0]*LLRS_PER_BEAT+:LLRS_PER_BEAT])
          : word_t'(block_hi[!active_r][write_word_r[1][SLOT_IDX_W-1:0]*LLRS_PER_BEAT+:LLRS_PER_BEAT]);
      for (int s = 0; s < LLRS_PER_BEAT; s++) begin
        new_word[p][s] = old_word[p][s];
        if (write_mask_r[p][s]) begin
          new_word[p][s] = rm_mode_r == RM_REPEAT ? add_llr(old_word[p][s], write_data_r[p][s]) : write_data_r[p][s];
        end
      end
    end

    for (int s = 0; s < LLRS_PER_BEAT; s++) begin
      init_word[s] = rm_mode_r == RM_SHORTEN ? llr_t'{sign: 1'b0, mag: MAG_W'(MAG_MAX)} : '0;
    end

    for (int b = 0; b < BUFFERS; b++) begin
      for (int w = 0; w < CHAN_WORDS; w++) begin
        buffer_wr_en[b][w]   = 1'b0;
        buffer_wr_data[b][w] = init_word;
        if (b != 32'(active_r)) begin
          if (clear_r) begin
            buffer_wr_en[b][w] = 1'b1;
          end else if (write_valid_r && write_mask_r[0] != '0 && write_word_r[0] == CHAN_WORD_W'(w)) begin
            buffer_wr_en[b][w]   = 1'b1;
            buffer_wr_data[b][w] = new_word[0];
          end else if (write_valid_r && write_mask_r[1] != '0 && write_word_r[1] == CHAN_WORD_W'(w)) begin
            buffer_wr_en[b][w]   = 1'b1;
            buffer_wr_data[b][w] = new_word[1];
          end
        end
      end
    end
  end

  for (genvar b = 0; b < BUFFERS; b++) begin : g_buffer
    kal_regarray #(
        .WIDTH     (WORD_W),
        .DEPTH     (CHAN_WORDS),
        .READ_PORTS(1)
    ) u_words (
        .clk      (clk),
        .rst_n    (rst_n),
        .i_wr_en  (buffer_wr_en[b]),
        .i_wr_data(buffer_wr_data[b]),
        .i_rd_addr('0),
        .o_rd_data(unused_word_zero[b]),
        .o_words  (buffer_words[b])
    );

    // The active buffer's block ports serve the core. The spare buffer's serve the two
    // read-modify-write words, and its low port also the nonzero count.
    always_comb begin
      if (1'(b) == active_r) begin
        block_lo_sel[b] = i_chan_blk_lo;
        block_hi_sel[b] = i_chan_blk_hi;
      end else begin
        block_lo_sel[b] = state_r == COUNT ? count_block_r : write_word_r[0][CHAN_WORD_W-1:SLOT_IDX_W];
        block_hi_sel[b] = write_word_r[1][CHAN_WORD_W-1:SLOT_IDX_W];
      end
    end

    assign block_lo[b] = buffer_words[b][block_lo_sel[b]*WORDS_PER_BLOCK+:WORDS_PER_BLOCK];
    assign block_hi[b] = buffer_words[b][block_hi_sel[b]*WORDS_PER_BLOCK+:WORDS_PER_BLOCK];
  end

  // CHANNEL READ PORT
  always_ff @(posedge clk) begin
    if (i_chan_rd) begin
      chan_lo_r <= block_lo[active_r];
      chan_hi_r <= block_hi[active_r];
    end
  end

  assign o_chan_lo = chan_lo_r;
  assign o_chan_hi = chan_hi_r;

  always_ff @(posedge clk) begin
    if (!rst_n) active_r <= 1'b0;
    else if (i_swap) active_r <= !active_r;
  end

  // NONZERO COUNT
  // Shortened positions hold +127, so their number N - E is taken off the count of the buffer.
  always_comb begin
    llr_t [LANES-1:0] lanes;
    lanes       = block_lo[!active_r];
    block_count = '0;
    for (int i = 0; i < LANES; i++) begin
      if (lanes[i].mag != '0 && i < (1 << log2_n_r)) block_count = block_count + 1'b1;
    end
    last_block = log2_n_r > LOG_N_W'(6) ? CHAN_BLOCK_W'((1 << (log2_n_r - 6)) - 1) : '0;
    shortened  = rm_mode_r == RM_SHORTEN ? NZ_W'((1 << log2_n_r) - 32'(e_r)) : '0;
    nz         = nonzero_r - shortened;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || state_r != COUNT) begin
      count_block_r  <= '0;
      count_issued_r <= 1'b0;
      count_valid_r  <= 1'b0;
      nonzero_r      <= '0;
    end else begin
      count_valid_r <= !count_issued_r;
      if (!count_issued_r) begin
        if (count_block_r == last_block) count_issued_r <= 1'b1;
        else count_block_r <= count_block_r + 1'b1;
      end
      if (count_valid_r) nonzero_r <= nonzero_r + NZ_W'(block_count_r);
    end
  end

  always_ff @(posedge clk) begin
    block_count_r <= block_count;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || i_abort) begin
      done_r   <= 1'b0;
      nz_r     <= '0;
      erased_r <= 1'b0;
    end else begin
      done_r <= 1'b0;
      if (state_r == COUNT && count_issued_r && !count_valid_r && !done_r) begin
        done_r   <= 1'b1;
        nz_r     <= nz;
        erased_r <= nz < NZ_W'(k_r);
      end
    end
  end

  assign o_done   = done_r;
  assign o_nz     = nz_r;
  assign o_erased = erased_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) i_start |-> o_idle);
  assert property (@(posedge clk) disable iff (!rst_n)
      i_start |-> i_log2_n >= LOG_N_W'(LOG_N_MIN) && i_log2_n <= LOG_N_W'(LOG_N_MAX_DL) && i_e != '0);
  assert property (@(posedge clk) disable iff (!rst_n) i_llr_valid |-> state_r == RECOVER && beats_left_r != '0);
  assert property (@(posedge clk) disable iff (!rst_n) i_swap |-> o_idle && !i_chan_rd);
  assert property (@(posedge clk) disable iff (!rst_n) i_swap |-> !write_valid_r && !map_valid_r);
  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid_r && write_mask_r[1] != '0 |-> write_word_r[1] != write_word_r[0]);
  assert property (@(posedge clk) disable iff (!rst_n) map_valid_r && log2_n_r >= LOG_N_W'(8) |-> port_mask[1] == '0);

  logic [LLRS_PER_BEAT-1:0] lane_ported;

  always_comb begin
    for (int l = 0; l < LLRS_PER_BEAT; l++) begin
      lane_ported[l] = position[l][POSITION_W-1:SLOT_IDX_W] == port_word[0]
          || position[l][POSITION_W-1:SLOT_IDX_W] == port_word[1];
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) map_valid_r |-> &lane_ported);
`endif

endmodule
