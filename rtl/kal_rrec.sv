// Descrambling and rate recovery into a double-buffered channel LLR memory.
module kal_rrec
  import kal_pkg::*;
  import kal_llr_pkg::*;
#(
    parameter int unsigned LOG_N_MAX = LOG_N_MAX_DL  // 7 to 9, log2 of the largest code held
) (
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
  localparam int unsigned BLOCK_W = LANES * LLR_W;
  localparam int unsigned POSITION_W = LOG_N_MAX;
  localparam int unsigned BUFFER_WORDS = (1 << LOG_N_MAX) / LLRS_PER_BEAT;
  localparam int unsigned BUFFER_BLOCKS = (1 << LOG_N_MAX) / LANES;
  localparam int unsigned GROUP_W = LOG_N_MAX - SLOT_IDX_W;
  localparam int unsigned SUBBLOCK_SHIFT_W = 3;
  localparam int unsigned BEATS_W = 8;  // 216 beats at most
  localparam int unsigned COUNT_W = $clog2(LANES + 1);
  localparam int unsigned PART_LANES = 8;
  localparam int unsigned COUNT_PARTS = LANES / PART_LANES;
  localparam int unsigned PART_W = $clog2(PART_LANES + 1);
  localparam int unsigned WRITE_PORTS = 2;  // eight y positions touch at most two channel words
  localparam int unsigned GOLD_INDEX_W = $clog2(kal_tables_pkg::GOLD_OFFSETS);
  localparam int unsigned BUFFERS = 2;

  typedef enum logic [1:0] {
    IDLE,
    RECOVER,
    COUNT
  } rrec_state_e;

  typedef llr_t [LLRS_PER_BEAT-1:0] word_t;
  typedef logic [BUFFER_WORDS-1:0][WORD_W-1:0] buffer_t;
  typedef logic [BUFFERS-1:0][BUFFER_WORDS-1:0] word_select_t;  // one-hot over both buffers

  rrec_state_e                                                         state_r;
  rrec_state_e                                                         state_nxt;

  // ATTEMPT PARAMETERS
  logic         [             E_W-1:0]                                 e_r;
  logic         [             K_W-1:0]                                 k_r;
  logic         [         LOG_N_W-1:0]                                 log2_n_r;
  rm_mode_e                                                            rm_mode_r;
  logic         [      SLOT_IDX_W-1:0]                                 shift_r;  // puncturing offset (N - E) mod 8
  logic         [         GROUP_W-1:0]                                 last_group_r;  // N/8 - 1

  // INPUT STAGE
  logic         [           BEATS_W:0]                                 beats_left_r;
  logic         [             E_W-1:0]                                 llrs_left_r;
  logic         [         GROUP_W-1:0]                                 group_r;
  word_t                                                               hold_r;
  logic         [   LLRS_PER_BEAT-1:0]                                 hold_valid_r;
  logic         [   LLRS_PER_BEAT-1:0]                                 gold_bits;
  word_t                                                               descrambled;
  logic         [   LLRS_PER_BEAT-1:0]                                 lane_valid;
  word_t                                                               group_data;
  logic         [   LLRS_PER_BEAT-1:0]                                 group_mask;
  logic                                                                accept;

  // MAPPING STAGE
  logic                                                                map_valid_r;
  logic                                                                map_last_r;
  logic         [         GROUP_W-1:0]                                 map_group_r;
  word_t                                                               map_data_r;
  logic         [   LLRS_PER_BEAT-1:0]                                 map_mask_r;
  logic         [   LLRS_PER_BEAT-1:0][   POSITION_W-1:0]              position;
  logic         [SUBBLOCK_SHIFT_W-1:0]                                 subblock_shift;
  logic         [     WRITE_PORTS-1:0][      GROUP_W-1:0]              port_word;
  logic         [   LLRS_PER_BEAT-1:0]                                 in_first;
  word_t        [     WRITE_PORTS-1:0]                                 port_data;
  logic         [     WRITE_PORTS-1:0][LLRS_PER_BEAT-1:0]              port_mask;

  // WRITE STAGE
  logic                                                                write_valid_r;
  logic                                                                write_last_r;
  word_select_t [     WRITE_PORTS-1:0]                                 write_select_r;
  word_t        [     WRITE_PORTS-1:0]                                 write_data_r;
  logic         [     WRITE_PORTS-1:0][LLRS_PER_BEAT-1:0]              write_mask_r;
  word_select_t [     WRITE_PORTS-1:0]                                 write_select;
  word_t        [     WRITE_PORTS-1:0]                                 old_word;
  word_t        [     WRITE_PORTS-1:0]                                 new_word;
  word_t                                                               first_data;
  logic                                                                init;
  logic                                                                clear_r;  // spare fill, the cycle after init
  logic         [         BUFFERS-1:0]                                 clear_buffer_r;
  word_t                                                               init_word;

  // BUFFERS
  logic                                                                active_r;
  logic                                                                active_nxt;
  logic         [         BUFFERS-1:0][ BUFFER_WORDS-1:0]              buffer_wr_en;
  buffer_t      [         BUFFERS-1:0]                                 buffer_wr_data;
  buffer_t      [         BUFFERS-1:0]                                 buffer_words_r;
  logic         [         BUFFERS-1:0][BUFFER_BLOCKS-1:0][BLOCK_W-1:0] buffer_blocks;
  logic         [         BUFFERS-1:0][BUFFER_BLOCKS-1:0][  LANES-1:0] lane_nonzero;

  // CHANNEL READ PORT
  logic         [         BUFFERS-1:0][BUFFER_BLOCKS-1:0]              chan_select_lo;
  logic         [         BUFFERS-1:0][BUFFER_BLOCKS-1:0]              chan_select_hi;
  logic         [           LANES-1:0][        LLR_W-1:0]              chan_lo;
  logic         [           LANES-1:0][        LLR_W-1:0]              chan_hi;
  llr_t         [           LANES-1:0]                                 chan_lo_r;
  llr_t         [           LANES-1:0]                                 chan_hi_r;

  // NONZERO COUNT
  logic                                                                count_enter;
  logic         [         BUFFERS-1:0][BUFFER_BLOCKS-1:0]              count_select_r;  // one-hot
  logic         [   BUFFER_BLOCKS-1:0]                                 block_used_r;
  logic         [           LANES-1:0]                                 lane_used_r;
  logic         [           LANES-1:0]                                 count_lanes;
  logic         [           LANES-1:0]                                 count_lanes_r;
  logic                                                                count_lanes_valid_r;
  logic         [     COUNT_PARTS-1:0][       PART_W-1:0]              count_parts;
  logic         [     COUNT_PARTS-1:0][       PART_W-1:0]              count_parts_r;
  logic                                                                count_parts_valid_r;
  logic         [         COUNT_W-1:0]                                 block_count;
  logic         [            NZ_W-1:0]                                 nonzero_r;
  logic         [            NZ_W-1:0]                                 shortened;
  logic         [            NZ_W-1:0]                                 nz;
  logic                                                                count_end;
  logic                                                                done_r;
  logic         [            NZ_W-1:0]                                 nz_r;
  logic                                                                erased_r;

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
      IDLE:    if (init) state_nxt = RECOVER;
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
    if (!rst_n) begin
      log2_n_r     <= LOG_N_W'(LOG_N_MIN);
      rm_mode_r    <= RM_REPEAT;
      e_r          <= '0;
      k_r          <= '0;
      shift_r      <= '0;
      last_group_r <= '0;
    end else if (init) begin
      log2_n_r     <= i_log2_n;
      rm_mode_r    <= i_rm_mode;
      e_r          <= i_e;
      k_r          <= i_k;
      shift_r      <= i_rm_mode == RM_PUNCTURE ? SLOT_IDX_W'((E_W'(1) << i_log2_n) - i_e) : '0;
      last_group_r <= GROUP_W'((1 << (i_log2_n - 3)) - 1);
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
    if (!rst_n) begin
      beats_left_r <= '0;
      llrs_left_r  <= '0;
      hold_valid_r <= '0;
      group_r      <= '0;
    end else if (init) begin
      beats_left_r <= (BEATS_W + 1)'((32'(i_e) + 7) >> 3);
      llrs_left_r  <= i_e;
      hold_valid_r <= '0;
      if (i_rm_mode == RM_PUNCTURE) group_r <= GROUP_W'(((E_W'(1) << i_log2_n) - i_e) >> 3);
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

  // Each port's word is decoded to a one-hot select of the spare buffer here, so the write stage
  // neither decodes an address nor looks at active_r.
  always_comb begin
    for (int p = 0; p < WRITE_PORTS; p++) begin
      for (int b = 0; b < BUFFERS; b++) begin
        for (int w = 0; w < BUFFER_WORDS; w++) begin
          write_select[p][b][w] = map_valid_r && port_mask[p] != '0 && b != 32'(active_r)
              && port_word[p] == GROUP_W'(w);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || i_abort) begin
      write_valid_r  <= 1'b0;
      write_last_r   <= 1'b0;
      write_select_r <= '0;
    end else begin
      write_valid_r  <= map_valid_r;
      write_last_r   <= map_valid_r && map_last_r;
      write_select_r <= write_select;
    end
  end

  always_ff @(posedge clk) begin
    if (map_valid_r) begin
      write_data_r <= port_data;
      write_mask_r <= port_mask;
    end
  end

  // READ-MODIFY-WRITE
  // Repeated copies add into the spare buffer in the cycle they are read, so a word written in
  // one cycle is read back correctly in the next without a bypass.
  always_comb begin
    for (int p = 0; p < WRITE_PORTS; p++) begin
      old_word[p] = '0;
      for (int b = 0; b < BUFFERS; b++) begin
        for (int w = 0; w < BUFFER_WORDS; w++) begin
          old_word[p] = old_word[p] | (buffer_words_r[b][w] & {WORD_W{write_select_r[p][b][w]}});
        end
      end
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
    first_data = clear_r ? init_word : new_word[0];

    // The fill goes through port 0's data, so the fill flag drives 64 bits and not every word's select.
    for (int b = 0; b < BUFFERS; b++) begin
      for (int w = 0; w < BUFFER_WORDS; w++) begin
        buffer_wr_en[b][w]   = clear_buffer_r[b] || write_select_r[0][b][w] || write_select_r[1][b][w];
        buffer_wr_data[b][w] = write_select_r[1][b][w] ? new_word[1] : first_data;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < BUFFERS; b++) begin
      for (int w = 0; w < BUFFER_WORDS; w++) begin
        if (buffer_wr_en[b][w]) buffer_words_r[b][w] <= buffer_wr_data[b][w];
      end
    end
  end

  assign buffer_blocks = buffer_words_r;

  // CHANNEL READ PORT
  // The block selects are decoded and gated by active_r before the wide multiplexer, so each
  // select drives one block and active_r drives only the 32 gates.
  always_comb begin
    for (int b = 0; b < BUFFERS; b++) begin
      for (int k = 0; k < BUFFER_BLOCKS; k++) begin
        chan_select_lo[b][k] = b == 32'(active_r) && i_chan_blk_lo == CHAN_BLOCK_W'(k);
        chan_select_hi[b][k] = b == 32'(active_r) && i_chan_blk_hi == CHAN_BLOCK_W'(k);
      end
    end

    chan_lo = '0;
    chan_hi = '0;
    for (int b = 0; b < BUFFERS; b++) begin
      for (int k = 0; k < BUFFER_BLOCKS; k++) begin
        chan_lo = chan_lo | (buffer_blocks[b][k] & {BLOCK_W{chan_select_lo[b][k]}});
        chan_hi = chan_hi | (buffer_blocks[b][k] & {BLOCK_W{chan_select_hi[b][k]}});
      end
    end
  end

  always_ff @(posedge clk) begin
    if (i_chan_rd) begin
      chan_lo_r <= chan_lo;
      chan_hi_r <= chan_hi;
    end
  end

  assign o_chan_lo  = chan_lo_r;
  assign o_chan_hi  = chan_hi_r;

  assign active_nxt = active_r ^ i_swap;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_r       <= 1'b0;
      clear_buffer_r <= '0;
    end else begin
      active_r <= active_nxt;
      for (int b = 0; b < BUFFERS; b++) clear_buffer_r[b] <= init && b != 32'(active_nxt);
    end
  end

  // NONZERO COUNT
  // One block of the spare buffer per cycle is reduced to its nonzero lanes, counted in groups of
  // eight and then summed. Shortened positions hold +127, so their number N - E is taken off at the end.
  assign count_enter = state_r == RECOVER && write_valid_r && write_last_r;

  always_comb begin
    for (int b = 0; b < BUFFERS; b++) begin
      for (int k = 0; k < BUFFER_BLOCKS; k++) begin
        for (int i = 0; i < LANES; i++) begin
          lane_nonzero[b][k][i] = buffer_blocks[b][k][i*LLR_W+:MAG_W] != '0;
        end
      end
    end

    count_lanes = '0;
    for (int b = 0; b < BUFFERS; b++) begin
      for (int k = 0; k < BUFFER_BLOCKS; k++) begin
        count_lanes = count_lanes | (lane_nonzero[b][k] & {LANES{count_select_r[b][k]}});
      end
    end
    count_lanes = count_lanes & lane_used_r;

    for (int g = 0; g < COUNT_PARTS; g++) begin
      logic [3:0][1:0] pairs;
      logic [1:0][2:0] quads;
      for (int j = 0; j < 4; j++) begin
        pairs[j] = 2'(count_lanes_r[g*PART_LANES+2*j]) + 2'(count_lanes_r[g*PART_LANES+2*j+1]);
      end
      for (int j = 0; j < 2; j++) quads[j] = 3'(pairs[2*j]) + 3'(pairs[2*j+1]);
      count_parts[g] = PART_W'(quads[0]) + PART_W'(quads[1]);
    end

    begin
      logic [3:0][  PART_W:0] pairs;
      logic [1:0][PART_W+1:0] quads;
      for (int j = 0; j < 4; j++) pairs[j] = (PART_W + 1)'(count_parts_r[2*j]) + (PART_W + 1)'(count_parts_r[2*j+1]);
      for (int j = 0; j < 2; j++) quads[j] = (PART_W + 2)'(pairs[2*j]) + (PART_W + 2)'(pairs[2*j+1]);
      block_count = COUNT_W'(quads[0]) + COUNT_W'(quads[1]);
    end

    shortened = rm_mode_r == RM_SHORTEN ? NZ_W'((1 << log2_n_r) - 32'(e_r)) : '0;
    nz        = nonzero_r - shortened;
    count_end = state_r == COUNT && count_select_r == '0 && !count_lanes_valid_r && !count_parts_valid_r;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      block_used_r <= '0;
      lane_used_r  <= '0;
    end else if (init) begin
      for (int k = 0; k < BUFFER_BLOCKS; k++) block_used_r[k] <= (k + 1) * LANES <= (1 << i_log2_n) || k == 0;
      for (int i = 0; i < LANES; i++) lane_used_r[i] <= i < (1 << i_log2_n);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || i_abort) begin
      count_select_r      <= '0;
      count_lanes_valid_r <= 1'b0;
      count_parts_valid_r <= 1'b0;
    end else begin
      if (count_enter) begin
        for (int b = 0; b < BUFFERS; b++) count_select_r[b] <= BUFFER_BLOCKS'(b != 32'(active_r));
      end else begin
        for (int b = 0; b < BUFFERS; b++) begin
          count_select_r[b] <= {count_select_r[b][BUFFER_BLOCKS-2:0], 1'b0} & block_used_r;
        end
      end
      count_lanes_valid_r <= count_select_r != '0;
      count_parts_valid_r <= count_lanes_valid_r;
    end
  end

  always_ff @(posedge clk) begin
    count_lanes_r <= count_lanes;
    count_parts_r <= count_parts;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || count_enter) nonzero_r <= '0;
    else if (count_parts_valid_r) nonzero_r <= nonzero_r + NZ_W'(block_count);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || i_abort) begin
      done_r   <= 1'b0;
      nz_r     <= '0;
      erased_r <= 1'b0;
    end else begin
      done_r <= 1'b0;
      if (count_end && !done_r) begin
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
  initial begin
    assert (LOG_N_MAX >= 7 && LOG_N_MAX <= LOG_N_MAX_DL)
    else $fatal(1, "kal_rrec: LOG_N_MAX out of range");
  end

  assert property (@(posedge clk) disable iff (!rst_n) i_start |-> o_idle);
  assert property (@(posedge clk) disable iff (!rst_n)
      i_start |-> i_log2_n >= LOG_N_W'(LOG_N_MIN) && i_log2_n <= LOG_N_W'(LOG_N_MAX) && i_e != '0);
  assert property (@(posedge clk) disable iff (!rst_n) i_llr_valid |-> state_r == RECOVER && beats_left_r != '0);
  assert property (@(posedge clk) disable iff (!rst_n) i_swap |-> o_idle && !i_chan_rd);
  assert property (@(posedge clk) disable iff (!rst_n) i_swap |-> !write_valid_r && !map_valid_r);
  assert property (@(posedge clk) disable iff (!rst_n) (write_select_r[0] & write_select_r[1]) == '0);
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(write_select_r[0]) && $onehot0(write_select_r[1]));
  assert property (@(posedge clk) disable iff (!rst_n)
      write_select_r[0][active_r] == '0 && write_select_r[1][active_r] == '0 && count_select_r[active_r] == '0);
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(count_select_r));
  assert property (@(posedge clk) disable iff (!rst_n) write_valid_r |-> !clear_r);
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(buffer_wr_en));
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
