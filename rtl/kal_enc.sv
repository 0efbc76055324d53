// Polar encoder of one UCI payload, in one or two code blocks, into its rate-matched coded-bit stream.
module kal_enc
  import kal_pkg::*;
  import kal_enc_pkg::*;
#(
    parameter int unsigned LOG_N_MAX = LOG_N_MAX_UL
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  i_uci_start,
    input  logic [   A_UCI_W-1:0] i_uci_a,
    input  logic [       E_W-1:0] i_uci_e,
    input  logic [   LOG_N_W-1:0] i_uci_log2_n,      // of each code block
    input  logic                  i_uci_two_blocks,
    input  logic                  i_uci_abort,
    output logic [ PAY_IDX_W-1:0] o_uci_pay_idx,
    input  logic [PAY_WORD_W-1:0] i_uci_pay_word,
    output logic                  o_uci_done,
    output logic                  o_uci_idle,
    output logic                  o_uci_active,

    output logic                       o_cons_build,
    output logic         [    N_W-1:0] o_cons_k,
    output logic         [    E_W-1:0] o_cons_e,
    output logic         [LOG_N_W-1:0] o_cons_log2_n,
    output logic         [        1:0] o_cons_n_pc,
    output logic                       o_cons_n_pc_wm,
    output logic                       o_cons_crc_il,
    input  logic                       i_cons_busy,
    input  logic                       i_cons_built,
    output logic                       o_cons_swap,
    input  cons_tables_t               i_cons_tables,

    output logic [OUT_WORD_W-1:0] m_axis_uci_tdata,
    output logic [OUT_KEEP_W-1:0] m_axis_uci_tkeep,
    output logic                  m_axis_uci_tlast,
    output logic                  m_axis_uci_tvalid,
    input  logic                  m_axis_uci_tready
);

  localparam int unsigned N_LIVE = 1 << LOG_N_MAX;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_PREPARE,
    ST_ENCODE,
    ST_MATCH
  } state_e;

  state_e                 state_r;
  logic     [A_UCI_W-1:0] a_r;
  logic     [    E_W-1:0] e_r;
  logic     [LOG_N_W-1:0] log2_n_r;
  logic                   two_blocks_r;
  logic                   second_r;  // block 1 is under way
  logic     [    N_W-1:0] k_r;
  logic                   pc_r;
  logic                   pc_wm_r;
  rm_mode_e               rm_mode_r;
  logic                   build_pending_r;
  logic                   build_wait_r;
  logic                   tables_ready_r;

  // JOB PARAMETERS
  // Two code blocks have K_r = A' / 2 + 11 with A' = 2 ceil(A / 2), and E_r = floor(E / 2) each.
  logic     [    N_W-1:0] k_in;
  logic     [    E_W-1:0] e_block_in;
  logic     [    E_W-1:0] e_block;
  logic                   short_crc;
  rm_mode_e               rm_mode_in;

  assign short_crc  = !i_uci_two_blocks && i_uci_a <= A_UCI_W'(A_CRC6_MAX);
  assign e_block_in = i_uci_two_blocks ? i_uci_e >> 1 : i_uci_e;
  assign e_block    = two_blocks_r ? e_r >> 1 : e_r;
  assign rm_mode_in = select_rm_mode(e_block_in, A_UCI_W'(k_in), i_uci_log2_n);

  always_comb begin
    if (i_uci_two_blocks) k_in = N_W'((i_uci_a + 1'b1) >> 1) + N_W'(CRC_LONG_W);
    else k_in = N_W'(i_uci_a) + N_W'(short_crc ? CRC_SHORT_W : CRC_LONG_W);
  end

  // SUB-UNIT HANDSHAKES
  logic                      start;
  logic                      abort;
  logic                      next_block;
  logic                      crc_done;
  logic                      place_start;
  logic                      encoded;
  logic                      codeword_write;
  logic                      codeword_busy;
  logic                      buffered;
  logic                      out_active;
  logic [    PLACE_BITS-1:0] stream_bits;
  logic [WINDOW_COUNT_W-1:0] stream_count;
  logic                      take;
  logic [ PLACE_COUNT_W-1:0] take_bits;
  logic [        N_LIVE-1:0] codeword;
  logic                      wr_en;
  logic [    OUT_ADDR_W-1:0] wr_addr;
  logic [    OUT_WORD_W-1:0] wr_data;

  // A packet buffered in the cycle of an abort is final and is sent. Block 1 is placed only once the rate matcher
  // has read the last codeword bit of block 0, because both blocks share the u register of kal_enc_polar.
  assign start       = state_r == ST_IDLE && i_uci_start;
  assign abort       = state_r != ST_IDLE && i_uci_abort && !buffered;
  assign next_block  = state_r == ST_ENCODE && encoded && two_blocks_r && !second_r && !abort;
  assign place_start = state_r == ST_PREPARE && tables_ready_r && crc_done && !codeword_busy && !abort;

  // CONTROL
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_r         <= ST_IDLE;
      a_r             <= '0;
      e_r             <= '0;
      log2_n_r        <= LOG_N_W'(LOG_N_MIN);
      two_blocks_r    <= 1'b0;
      second_r        <= 1'b0;
      k_r             <= '0;
      pc_r            <= 1'b0;
      pc_wm_r         <= 1'b0;
      rm_mode_r       <= RM_REPEAT;
      build_pending_r <= 1'b0;
      build_wait_r    <= 1'b0;
      tables_ready_r  <= 1'b0;
    end else if (abort) begin
      state_r         <= ST_IDLE;
      build_pending_r <= 1'b0;
      build_wait_r    <= 1'b0;
      tables_ready_r  <= 1'b0;
    end else begin
      case (state_r)
        ST_IDLE: begin
          if (start) begin
            state_r         <= ST_PREPARE;
            a_r             <= i_uci_a;
            e_r             <= i_uci_e;
            log2_n_r        <= i_uci_log2_n;
            two_blocks_r    <= i_uci_two_blocks;
            second_r        <= 1'b0;
            k_r             <= k_in;
            pc_r            <= short_crc;
            pc_wm_r         <= short_crc && 32'(i_uci_e) > 32'(k_in) + PC_WM_MARGIN;
            rm_mode_r       <= rm_mode_in;
            build_pending_r <= 1'b1;
            build_wait_r    <= 1'b0;
            tables_ready_r  <= 1'b0;
          end
        end

        // The build waits for a construction still running for the decoder. Block 1 comes back here for its CRC
        // pass and keeps the tables of block 0.
        ST_PREPARE: begin
          if (o_cons_build) begin
            build_pending_r <= 1'b0;
            build_wait_r    <= 1'b1;
          end
          if (o_cons_swap) begin
            build_wait_r   <= 1'b0;
            tables_ready_r <= 1'b1;
          end
          if (place_start) state_r <= ST_ENCODE;
        end

        ST_ENCODE: begin
          if (next_block) begin
            state_r  <= ST_PREPARE;
            second_r <= 1'b1;
          end else if (encoded) begin
            state_r <= ST_MATCH;
          end
        end

        ST_MATCH: begin
          if (buffered) state_r <= ST_IDLE;
        end

        default: state_r <= ST_IDLE;
      endcase
    end
  end

  assign o_cons_build   = state_r == ST_PREPARE && build_pending_r && !i_cons_busy && !abort;
  assign o_cons_swap    = state_r == ST_PREPARE && build_wait_r && i_cons_built && !i_cons_busy && !abort;
  assign o_cons_k       = k_r;
  assign o_cons_e       = e_block;
  assign o_cons_log2_n  = log2_n_r;
  assign o_cons_n_pc    = pc_r ? 2'(N_PC_UCI) : 2'd0;
  assign o_cons_n_pc_wm = pc_wm_r;
  assign o_cons_crc_il  = 1'b0;

  // CRC AND BIT STREAM
  kal_enc_crc u_crc (
      .clk           (clk),
      .rst_n         (rst_n),
      .i_start       (start),
      .i_next        (next_block),
      .i_abort       (abort),
      .i_a           (start ? i_uci_a : a_r),
      .i_two_blocks  (start ? i_uci_two_blocks : two_blocks_r),
      .o_crc_done    (crc_done),
      .i_stream_start(place_start),
      .o_pay_idx     (o_uci_pay_idx),
      .i_pay_word    (i_uci_pay_word),
      .o_stream_bits (stream_bits),
      .o_stream_count(stream_count),
      .i_take        (take),
      .i_take_bits   (take_bits)
  );

  // POLAR CODE
  kal_enc_polar #(
      .LOG_N_MAX(LOG_N_MAX)
  ) u_polar (
      .clk           (clk),
      .rst_n         (rst_n),
      .i_start       (place_start),
      .i_abort       (abort),
      .i_log2_n      (log2_n_r),
      .i_frozen      (i_cons_tables.frozen[N_LIVE-1:0]),
      .i_pc          (i_cons_tables.pc[N_LIVE-1:0]),
      .i_stream_bits (stream_bits),
      .i_stream_count(stream_count),
      .o_take        (take),
      .o_take_bits   (take_bits),
      .o_done        (encoded),
      .o_x_write     (codeword_write),
      .o_x           (codeword)
  );

  // RATE MATCHING
  kal_enc_rm #(
      .LOG_N_MAX(LOG_N_MAX)
  ) u_rm (
      .clk         (clk),
      .rst_n       (rst_n),
      .i_start     (start),
      .i_abort     (abort),
      .i_e         (start ? i_uci_e : e_r),
      .i_two_blocks(start ? i_uci_two_blocks : two_blocks_r),
      .i_log2_n    (start ? i_uci_log2_n : log2_n_r),
      .i_rm_mode   (start ? rm_mode_in : rm_mode_r),
      .i_go        (encoded),
      .i_x         (codeword),
      .o_x_busy    (codeword_busy),
      .o_wr_en     (wr_en),
      .o_wr_addr   (wr_addr),
      .o_wr_data   (wr_data),
      .o_done      (buffered)
  );

  // OUTPUT BUFFER AND STREAM
  kal_enc_out u_out (
      .clk              (clk),
      .rst_n            (rst_n),
      .i_wr_en          (wr_en),
      .i_wr_addr        (wr_addr),
      .i_wr_data        (wr_data),
      .i_send           (buffered),
      .i_e              (e_r),
      .o_active         (out_active),
      .m_axis_uci_tdata (m_axis_uci_tdata),
      .m_axis_uci_tkeep (m_axis_uci_tkeep),
      .m_axis_uci_tlast (m_axis_uci_tlast),
      .m_axis_uci_tvalid(m_axis_uci_tvalid),
      .m_axis_uci_tready(m_axis_uci_tready)
  );

  assign o_uci_done   = buffered;
  assign o_uci_idle   = state_r == ST_IDLE && !out_active;
  assign o_uci_active = out_active;

  // Only the frozen and PC masks are used for UCI, and only up to N_LIVE.
  logic unused_tables;
  assign unused_tables = ^{i_cons_tables.leaf_class, i_cons_tables.crc_idx};

  if (N_LIVE < N_MAX_UL) begin : g_unused_masks
    logic unused_masks;
    assign unused_masks = ^{i_cons_tables.frozen[N_MAX_UL-1:N_LIVE], i_cons_tables.pc[N_MAX_UL-1:N_LIVE]};
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) i_uci_start |-> o_uci_idle);
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_uci_start |-> i_uci_a >= 12 && i_uci_a <= 1706 && 32'(i_uci_e) <= E_MAX_UL && 32'(i_uci_log2_n) <= LOG_N_MAX);
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_uci_start |-> i_uci_two_blocks == (i_uci_a >= 1013 || i_uci_a >= 360 && i_uci_e >= 1088));
  assert property (@(posedge clk) disable iff (!rst_n)
                   i_uci_start && !i_uci_two_blocks |-> 32'(i_uci_e) >= 32'(k_in) + (short_crc ? N_PC_UCI : 0));
  assert property (@(posedge clk) disable iff (!rst_n) i_uci_start && i_uci_two_blocks |-> 32'(i_uci_e) >= 2 * 32'(k_in));
  assert property (@(posedge clk) disable iff (!rst_n) o_uci_done |-> state_r == ST_MATCH);
  assert property (@(posedge clk) disable iff (!rst_n) state_r == ST_IDLE |-> !wr_en);
  assert property (@(posedge clk) disable iff (!rst_n) !(codeword_write && codeword_busy));
`endif

endmodule
