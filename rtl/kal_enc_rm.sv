// UCI rate matching with the triangular channel interleaver, packed into output buffer words, for each code block.
module kal_enc_rm
  import kal_pkg::*;
  import kal_tables_pkg::*;
  import kal_enc_pkg::*;
#(
    parameter int unsigned LOG_N_MAX = LOG_N_MAX_UL
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          i_start,       // job start, sizes the triangle
    input  logic                          i_abort,
    input  logic     [           E_W-1:0] i_e,           // packet E, held for the whole job
    input  logic                          i_two_blocks,  // held for the whole job
    input  logic     [       LOG_N_W-1:0] i_log2_n,
    input  rm_mode_e                      i_rm_mode,
    input  logic                          i_go,          // i_x holds the codeword of the next block
    input  logic     [(1<<LOG_N_MAX)-1:0] i_x,
    output logic                          o_x_busy,      // i_x is still to be read
    output logic                          o_wr_en,
    output logic     [    OUT_ADDR_W-1:0] o_wr_addr,
    output logic     [    OUT_WORD_W-1:0] o_wr_data,
    output logic                          o_done         // with the last buffer write
);

  localparam int unsigned U_IDX_W = LOG_N_MAX;
  localparam int unsigned K_IDX_W = E_W;
  localparam int unsigned FILL_W = OUT_BIT_W;

  // Lane l sits l rows below row i, and the rows in between hold (T - i) + (T - i - 1) + ... + (T - i - l + 1) entries.
  function automatic logic [K_IDX_W-1:0] lane_offset(input logic [TRI_W-1:0] step, input int lane);
    return K_IDX_W'(lane) * K_IDX_W'(step) - K_IDX_W'(lane * (lane - 1) / 2);
  endfunction

  // BLOCK SIZE
  // Two code blocks take floor(E / 2) bits each, and an odd E ends the packet with one zero bit.
  logic [E_W-1:0] e_block;
  logic           tail_r;

  assign e_block = i_two_blocks ? i_e >> 1 : i_e;

  // TRIANGLE SIDE
  // T is the smallest side with T (T + 1) / 2 >= E_r, found by a binary search over its seven bits.
  logic [TRI_W-2:0] below_r;  // largest t with t (t + 1) / 2 < E_r
  logic [      2:0] search_bit_r;
  logic             searching_r;
  logic             sized_r;
  logic             go_pending_r;
  logic [TRI_W-2:0] candidate;
  logic [  E_W+1:0] candidate_area;
  logic [TRI_W-1:0] side;

  assign candidate      = below_r | (TRI_W - 1)'(1 << search_bit_r);
  assign candidate_area = (E_W + 2)'(candidate) * (E_W + 2)'({1'b0, candidate} + 1'b1);
  assign side           = TRI_W'(below_r) + 1'b1;

  // COLUMN WALK
  // Lanes cover consecutive rows of one column. Entries past E are the last rows of a column, so the valid
  // lanes form a prefix and the column ends at the first invalid one.
  logic                            walk_r;
  logic [  TRI_W-1:0]              column_r;
  logic [  TRI_W-1:0]              step_r;  // T - row
  logic [  TRI_W-1:0]              span_r;  // rows left in the column after the first lane
  logic [K_IDX_W-1:0]              k_base_r;
  logic [ RM_LANES:0][K_IDX_W-1:0] k_lane;
  logic [ RM_LANES:0]              lane_ok;
  logic                            walk_last;

  always_comb begin
    for (int l = 0; l <= RM_LANES; l++) begin
      k_lane[l]  = k_base_r + lane_offset(step_r, l);
      lane_ok[l] = TRI_W'(l) <= span_r && k_lane[l] < K_IDX_W'(e_block);
    end
    walk_last = !lane_ok[RM_LANES] && column_r + 1'b1 == side;
  end

  // STAGE 1 COLUMN ENTRIES
  // The lane flags are registered and counted in stage 2, to keep the count out of the walk's compare cycle.
  logic                              s1_valid_r;
  logic                              s1_last_r;
  logic [ RM_LANES-1:0]              s1_ok_r;
  logic [ RM_LANES-1:0][K_IDX_W-1:0] s1_k_r;
  logic [RM_LANE_W-1:0]              s1_count;

  always_comb begin
    s1_count = '0;
    for (int l = 0; l < RM_LANES; l++) s1_count = s1_count + RM_LANE_W'(s1_ok_r[l]);
  end

  // STAGE 2 CODEWORD INDICES
  localparam int unsigned BLOCK_W = SUBBLOCK_W;
  logic                              s2_valid_r;
  logic                              s2_last_r;
  logic [RM_LANE_W-1:0]              s2_count_r;
  logic [ RM_LANES-1:0][U_IDX_W-1:0] s2_index_r;
  logic [  K_IDX_W-1:0]              rm_offset_r;
  logic [  U_IDX_W-1:0]              n_mask;
  logic [  LOG_N_W-1:0]              block_shift;
  logic [ RM_LANES-1:0][U_IDX_W-1:0] x_index;

  // Bit selection picks e_k = y_((k + offset) mod N), with offset N - E_r under puncturing and 0 otherwise.
  // The sub-block interleaver then gives y_n = x_J(n).
  assign n_mask      = U_IDX_W'((N_W'(1) << i_log2_n) - 1'b1);
  assign block_shift = i_log2_n - LOG_N_W'(SUBBLOCK_LOG2);

  always_comb begin
    logic [U_IDX_W-1:0] n;
    logic [BLOCK_W-1:0] block;
    logic [U_IDX_W-1:0] inner;
    for (int l = 0; l < RM_LANES; l++) begin
      n          = U_IDX_W'(s1_k_r[l] + rm_offset_r) & n_mask;
      block      = BLOCK_W'(n >> block_shift);
      inner      = n & (n_mask >> SUBBLOCK_LOG2);
      x_index[l] = (U_IDX_W'(SUBBLOCK_P[block]) << block_shift) | inner;
    end
  end

  // STAGE 3 CODED BITS
  logic                 s3_valid_r;
  logic                 s3_last_r;
  logic [RM_LANE_W-1:0] s3_count_r;
  logic [ RM_LANES-1:0] s3_bits_r;
  logic [ RM_LANES-1:0] f_bits;

  always_comb begin
    for (int l = 0; l < RM_LANES; l++) f_bits[l] = i_x[s2_index_r[l]] & (RM_LANE_W'(l) < s2_count_r);
  end

  // STAGE 4 WORD PACKING
  // The packer runs on across the two blocks, so block 1 starts in the word that holds the end of block 0.
  logic                  final_r;  // the walk is of the packet's last block
  logic                  second_r;  // the next walk is of block 1
  logic [    PACK_W-1:0] pack_r;
  logic [    FILL_W-1:0] fill_r;
  logic                  flush_r;
  logic [OUT_ADDR_W-1:0] wr_addr_r;
  logic [       E_W-1:0] bits_done_r;
  logic                  packet_end;
  logic [ RM_LANE_W-1:0] added;
  logic [    PACK_W-1:0] merged;
  logic [      FILL_W:0] filled;
  logic                  word_full;
  logic                  wr_en;
  logic                  done;

  // The zero bit of an odd E is counted in after the last coded bit.
  assign packet_end = s3_valid_r && s3_last_r && final_r;
  assign added      = s3_count_r + RM_LANE_W'(packet_end && tail_r);
  assign merged     = pack_r | (PACK_W'(s3_bits_r) << fill_r);
  assign filled     = (FILL_W + 1)'(fill_r) + (FILL_W + 1)'(added);
  assign word_full  = s3_valid_r && filled[FILL_W];
  assign wr_en      = word_full || flush_r || (packet_end && filled != '0);
  assign done       = flush_r || (packet_end && !(word_full && filled[FILL_W-1:0] != '0));

  // CONTROL
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      below_r      <= '0;
      search_bit_r <= '0;
      searching_r  <= 1'b0;
      sized_r      <= 1'b0;
      go_pending_r <= 1'b0;
      walk_r       <= 1'b0;
      final_r      <= 1'b0;
      second_r     <= 1'b0;
      tail_r       <= 1'b0;
      column_r     <= '0;
      step_r       <= '0;
      span_r       <= '0;
      k_base_r     <= '0;
      rm_offset_r  <= '0;
      s1_valid_r   <= 1'b0;
      s2_valid_r   <= 1'b0;
      s3_valid_r   <= 1'b0;
      fill_r       <= '0;
      flush_r      <= 1'b0;
      wr_addr_r    <= '0;
      bits_done_r  <= '0;
    end else if (i_abort) begin
      searching_r  <= 1'b0;
      sized_r      <= 1'b0;
      go_pending_r <= 1'b0;
      walk_r       <= 1'b0;
      s1_valid_r   <= 1'b0;
      s2_valid_r   <= 1'b0;
      s3_valid_r   <= 1'b0;
      flush_r      <= 1'b0;
    end else if (i_start) begin
      below_r      <= '0;
      search_bit_r <= 3'(TRI_SEARCH_STEPS - 1);
      searching_r  <= 1'b1;
      sized_r      <= 1'b0;
      go_pending_r <= 1'b0;
      second_r     <= 1'b0;
      tail_r       <= i_two_blocks && i_e[0];
      fill_r       <= '0;
      wr_addr_r    <= '0;
      bits_done_r  <= '0;
      rm_offset_r  <= i_rm_mode == RM_PUNCTURE ? K_IDX_W'((K_IDX_W'(1) << i_log2_n) - e_block) : '0;
    end else begin
      if (searching_r) begin
        if (candidate_area < (E_W + 2)'({e_block, 1'b0})) below_r <= candidate;
        search_bit_r <= search_bit_r - 1'b1;
        if (search_bit_r == '0) begin
          searching_r <= 1'b0;
          sized_r     <= 1'b1;
        end
      end

      if (i_go) go_pending_r <= 1'b1;
      if ((i_go || go_pending_r) && sized_r && !walk_r) begin
        go_pending_r <= 1'b0;
        walk_r       <= 1'b1;
        final_r      <= !i_two_blocks || second_r;
        second_r     <= 1'b1;
        column_r     <= '0;
        step_r       <= side;
        span_r       <= side - 1'b1;
        k_base_r     <= '0;
      end

      s1_valid_r <= walk_r;
      if (walk_r) begin
        if (lane_ok[RM_LANES]) begin
          step_r   <= step_r - TRI_W'(RM_LANES);
          span_r   <= span_r - TRI_W'(RM_LANES);
          k_base_r <= k_lane[RM_LANES];
        end else begin
          column_r <= column_r + 1'b1;
          step_r   <= side;
          span_r   <= side - column_r - TRI_W'(2);
          k_base_r <= K_IDX_W'(column_r) + 1'b1;
          if (walk_last) walk_r <= 1'b0;
        end
      end

      s2_valid_r <= s1_valid_r;
      s3_valid_r <= s2_valid_r;

      flush_r <= packet_end && word_full && filled[FILL_W-1:0] != '0;
      if (s3_valid_r) begin
        fill_r      <= filled[FILL_W-1:0];
        bits_done_r <= bits_done_r + E_W'(added);
      end
      if (wr_en) wr_addr_r <= wr_addr_r + 1'b1;
    end
  end

  // DATAPATH
  always_ff @(posedge clk) begin
    if (walk_r) begin
      s1_k_r    <= k_lane[RM_LANES-1:0];
      s1_ok_r   <= lane_ok[RM_LANES-1:0];
      s1_last_r <= walk_last;
    end
    if (s1_valid_r) begin
      s2_index_r <= x_index;
      s2_count_r <= s1_count;
      s2_last_r  <= s1_last_r;
    end
    if (s2_valid_r) begin
      s3_bits_r  <= f_bits;
      s3_count_r <= s2_count_r;
      s3_last_r  <= s2_last_r;
    end
    if (i_start) begin
      pack_r <= '0;
    end else if (flush_r) begin
      pack_r <= '0;
    end else if (s3_valid_r) begin
      pack_r <= word_full ? merged >> OUT_WORD_W : merged;
    end
  end

  assign o_x_busy  = go_pending_r || walk_r || s1_valid_r || s2_valid_r;
  assign o_wr_en   = wr_en && !i_abort;
  assign o_wr_addr = wr_addr_r;
  assign o_wr_data = flush_r ? pack_r[OUT_WORD_W-1:0] : merged[OUT_WORD_W-1:0];
  assign o_done    = done;

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) walk_r |-> lane_ok[0]);
  assert property (@(posedge clk) disable iff (!rst_n) walk_r |-> column_r < side);
  assert property (@(posedge clk) disable iff (!rst_n) s3_valid_r |-> bits_done_r + E_W'(added) <= i_e);
  assert property (@(posedge clk) disable iff (!rst_n) o_done |-> bits_done_r + (s3_valid_r ? E_W'(added) : '0) == i_e);
  assert property (@(posedge clk) disable iff (!rst_n)
                   s3_valid_r && s3_last_r && !final_r |-> bits_done_r + E_W'(added) == e_block);
  assert property (@(posedge clk) disable iff (!rst_n) i_go |-> !o_x_busy);
  assert property (@(posedge clk) disable iff (!rst_n)
                   o_wr_en |-> 32'(wr_addr_r) < (32'(i_e) + OUT_WORD_W - 1) / OUT_WORD_W);
  assert property (@(posedge clk) disable iff (!rst_n) o_done |=> !s1_valid_r && !s2_valid_r && !s3_valid_r);
  assert property (@(posedge clk) disable iff (!rst_n) i_start |-> !walk_r && !s3_valid_r);
`endif

endmodule
