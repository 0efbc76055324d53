// UCI CRC attach and the aligned stream of CRC-attached bits for placement.
module kal_enc_crc
  import kal_pkg::*;
  import kal_tables_pkg::*;
  import kal_enc_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      i_start,         // CRC pass over the payload
    input  logic                      i_abort,
    input  logic [       A_UCI_W-1:0] i_a,             // held for the whole job
    output logic                      o_crc_done,
    input  logic                      i_stream_start,  // stream of c_0 to c_(K-1), after o_crc_done
    output logic [     PAY_IDX_W-1:0] o_pay_idx,
    input  logic [    PAY_WORD_W-1:0] i_pay_word,      // word of o_pay_idx, one cycle later
    output logic [    PLACE_BITS-1:0] o_stream_bits,   // bit 0 is the next bit of the stream
    output logic [WINDOW_COUNT_W-1:0] o_stream_count,
    input  logic                      i_take,
    input  logic [ PLACE_COUNT_W-1:0] i_take_bits
);

  localparam int unsigned FIFO_DEPTH = 2;
  localparam int unsigned WORD_SHIFT = $clog2(PAY_WORD_W);
  localparam int unsigned FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned CHUNKS_W = N_W - $clog2(PLACE_BITS) + 1;

  typedef enum logic [1:0] {
    PHASE_IDLE,
    PHASE_CRC,
    PHASE_STREAM
  } phase_e;

  localparam int unsigned CRC_IN_W = PLACE_BITS + CRC_LONG_W;

  typedef logic [CRC_LONG_W-1:0] crc_t;
  typedef logic [CRC_LONG_W-1:0][CRC_IN_W-1:0] crc_taps_t;

  // SERIAL CRC OF ONE CHUNK
  // Both CRCs share the 11-bit state type, so the bits above the width are masked to zero.
  function automatic crc_t crc_serial(input crc_t poly, input int unsigned width, input crc_t state,
                                      input logic [PLACE_BITS-1:0] bits);
    crc_t mask;
    crc_t next;
    logic feedback;
    mask = crc_t'((32'd1 << width) - 1);
    next = state & mask;
    for (int b = 0; b < PLACE_BITS; b++) begin
      feedback = next[width-1] ^ bits[b];
      next = ((next << 1) ^ (feedback ? poly : '0)) & mask;
    end
    return next;
  endfunction

  // CHUNK STEP AS XOR TAPS
  // The serial form synthesizes to a chain of about 30 XOR gates from crc_r back to itself, so each next-state bit is
  // taken instead as the parity of its taps over {bits, state}, found from the serial form one input bit at a time.
  function automatic crc_taps_t crc_taps(input crc_t poly, input int unsigned width);
    crc_taps_t                taps;
    logic      [CRC_IN_W-1:0] unit_in;
    crc_t                     response;
    for (int j = 0; j < CRC_IN_W; j++) begin
      unit_in  = CRC_IN_W'(1) << j;
      response = crc_serial(poly, width, unit_in[CRC_LONG_W-1:0], unit_in[CRC_IN_W-1:CRC_LONG_W]);
      for (int i = 0; i < CRC_LONG_W; i++) taps[i][j] = response[i];
    end
    return taps;
  endfunction

  localparam crc_taps_t CRC11_TAPS = crc_taps(CRC11_POLY, CRC_LONG_W);
  localparam crc_taps_t CRC6_TAPS = crc_taps(crc_t'(CRC6_POLY), CRC_SHORT_W);

  function automatic crc_t crc_step(input crc_taps_t taps, input crc_t state, input logic [PLACE_BITS-1:0] bits);
    crc_t next;
    for (int i = 0; i < CRC_LONG_W; i++) next[i] = ^(taps[i] &{bits, state});
    return next;
  endfunction

  phase_e                                      phase_r;
  logic                                        crc_long_r;
  logic   [           N_W-1:0]                 total_r;
  logic   [       PAY_IDX_W:0]                 words_r;
  logic   [       PAY_IDX_W:0]                 req_idx_r;
  logic                                        inflight_r;
  logic   [     PAY_IDX_W-1:0]                 inflight_idx_r;
  logic   [    FIFO_DEPTH-1:0][PAY_WORD_W-1:0] fifo_word_r;
  logic   [    FIFO_DEPTH-1:0][ PAY_BIT_W-1:0] fifo_bits_r;
  logic   [  FIFO_COUNT_W-1:0]                 fifo_count_r;
  logic   [   WINDOW_BITS-1:0]                 window_r;
  logic   [WINDOW_COUNT_W-1:0]                 count_r;
  logic   [      CHUNKS_W-1:0]                 chunks_left_r;
  logic   [    CRC_LONG_W-1:0]                 crc_r;
  logic                                        crc_done_r;

  // JOB SIZES
  logic   [           N_W-1:0]                 k_bits;
  logic   [           N_W-1:0]                 stream_total;

  assign k_bits = N_W'(i_a) + N_W'(i_a > A_UCI_W'(A_CRC6_MAX) ? CRC_LONG_W : CRC_SHORT_W);
  assign stream_total = i_start ? N_W'(i_a) : k_bits;

  // PAYLOAD READS
  // A read is issued while the FIFO has room for it, and its word arrives in the next cycle.
  logic issue;
  logic push;

  assign issue = phase_r != PHASE_IDLE && req_idx_r < words_r && (32'(fifo_count_r) + 32'(inflight_r) < FIFO_DEPTH);
  assign push = inflight_r;
  assign o_pay_idx = req_idx_r[PAY_IDX_W-1:0];

  // WORD CONDITIONING
  // Payload bits past A are cleared, and in the stream pass the CRC bits follow c_(A-1).
  logic [CRC_LONG_W-1:0] crc_sequence;
  logic [       N_W-1:0] word_base;
  logic [PAY_WORD_W-1:0] word_in;
  logic [       N_W-1:0] word_left;
  logic [ PAY_BIT_W-1:0] word_bits;

  always_comb begin
    for (int k = 0; k < CRC_LONG_W; k++) begin
      if (crc_long_r) crc_sequence[k] = crc_r[CRC_LONG_W-1-k];
      else if (k < CRC_SHORT_W) crc_sequence[k] = crc_r[CRC_SHORT_W-1-k];
      else crc_sequence[k] = 1'b0;
    end
  end

  always_comb begin
    logic [N_W-1:0] position;
    logic [N_W-1:0] distance;
    word_base = N_W'(inflight_idx_r) << WORD_SHIFT;
    for (int b = 0; b < PAY_WORD_W; b++) begin
      position = word_base + N_W'(b);
      distance = position - N_W'(i_a);
      if (position < N_W'(i_a)) word_in[b] = i_pay_word[b];
      else if (phase_r == PHASE_STREAM && distance < N_W'(CRC_LONG_W)) word_in[b] = crc_sequence[distance[3:0]];
      else word_in[b] = 1'b0;
    end
    word_left = total_r - word_base;
    word_bits = word_left >= N_W'(PAY_WORD_W) ? PAY_BIT_W'(PAY_WORD_W) : word_left[PAY_BIT_W-1:0];
  end

  // WINDOW
  logic                      crc_take;
  logic [ PLACE_COUNT_W-1:0] consume;
  logic [   WINDOW_BITS-1:0] rest;
  logic [WINDOW_COUNT_W-1:0] rest_count;
  logic                      insert;
  logic [   WINDOW_BITS-1:0] window_nxt;
  logic [WINDOW_COUNT_W-1:0] count_nxt;

  assign crc_take = phase_r == PHASE_CRC && chunks_left_r != '0 && count_r >= WINDOW_COUNT_W'(PLACE_BITS);

  always_comb begin
    consume = '0;
    if (crc_take) consume = PLACE_COUNT_W'(PLACE_BITS);
    else if (phase_r == PHASE_STREAM && i_take) consume = i_take_bits;
    rest       = window_r >> consume;
    rest_count = count_r - WINDOW_COUNT_W'(consume);
    insert     = fifo_count_r != '0 && rest_count <= WINDOW_COUNT_W'(PLACE_BITS);
    window_nxt = rest;
    count_nxt  = rest_count;
    if (insert) begin
      window_nxt = rest | (WINDOW_BITS'(fifo_word_r[0]) << rest_count);
      count_nxt  = rest_count + WINDOW_COUNT_W'(fifo_bits_r[0]);
    end
  end

  // CONTROL AND DATAPATH
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_r       <= PHASE_IDLE;
      crc_long_r    <= 1'b0;
      total_r       <= '0;
      words_r       <= '0;
      req_idx_r     <= '0;
      inflight_r    <= 1'b0;
      fifo_count_r  <= '0;
      count_r       <= '0;
      chunks_left_r <= '0;
      crc_done_r    <= 1'b0;
      crc_r         <= '0;
      window_r      <= '0;
    end else if (i_abort) begin
      phase_r      <= PHASE_IDLE;
      inflight_r   <= 1'b0;
      fifo_count_r <= '0;
      count_r      <= '0;
      crc_done_r   <= 1'b0;
    end else if (i_start || i_stream_start) begin
      phase_r      <= i_start ? PHASE_CRC : PHASE_STREAM;
      req_idx_r    <= '0;
      inflight_r   <= 1'b0;
      fifo_count_r <= '0;
      window_r     <= '0;
      total_r      <= stream_total;
      words_r      <= (PAY_IDX_W + 1)'((stream_total + N_W'(PAY_WORD_W - 1)) >> WORD_SHIFT);
      if (i_start) begin
        // Leading zeros leave a zero-start CRC unchanged, so the payload is padded in front to whole chunks.
        crc_long_r    <= i_a > A_UCI_W'(A_CRC6_MAX);
        count_r       <= WINDOW_COUNT_W'((~i_a + 1'b1) & A_UCI_W'(PLACE_BITS - 1));
        chunks_left_r <= CHUNKS_W'((N_W'(i_a) + N_W'(PLACE_BITS - 1)) >> $clog2(PLACE_BITS));
        crc_r         <= '0;
        crc_done_r    <= 1'b0;
      end else begin
        count_r <= '0;
      end
    end else begin
      inflight_r <= issue;
      if (issue) req_idx_r <= req_idx_r + 1'b1;

      fifo_count_r <= fifo_count_r + FIFO_COUNT_W'(push) - FIFO_COUNT_W'(insert);
      window_r     <= window_nxt;
      count_r      <= count_nxt;

      if (crc_take) begin
        chunks_left_r <= chunks_left_r - 1'b1;
        if (crc_long_r) crc_r <= crc_step(CRC11_TAPS, crc_r, window_r[PLACE_BITS-1:0]);
        else crc_r <= crc_step(CRC6_TAPS, crc_r, window_r[PLACE_BITS-1:0]);
        if (chunks_left_r == CHUNKS_W'(1)) crc_done_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inflight_idx_r <= '0;
    end else begin
      if (i_start || i_stream_start) begin
        inflight_idx_r <= '0;
      end else if (issue) begin
        inflight_idx_r <= req_idx_r[PAY_IDX_W-1:0];
      end
    end
  end

  // WORD FIFO
  // Entry 0 is the head. A push in the cycle of a pop lands behind the remaining entry.
  always_ff @(posedge clk) begin
    logic slot;  // entry behind the ones that stay
    slot = fifo_count_r - FIFO_COUNT_W'(insert) != '0;
    if (insert) begin
      fifo_word_r[0] <= fifo_word_r[1];
      fifo_bits_r[0] <= fifo_bits_r[1];
    end
    if (push && !(i_abort || i_start || i_stream_start)) begin
      fifo_word_r[slot] <= word_in;
      fifo_bits_r[slot] <= word_bits;
    end
  end

  assign o_crc_done     = crc_done_r;
  assign o_stream_bits  = window_r[PLACE_BITS-1:0];
  assign o_stream_count = phase_r == PHASE_STREAM ? count_r : '0;

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) 32'(fifo_count_r) <= FIFO_DEPTH);
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count_r) <= WINDOW_BITS);
  assert property (@(posedge clk) disable iff (!rst_n) i_take |-> phase_r == PHASE_STREAM && WINDOW_COUNT_W'(i_take_bits) <= count_r);
  assert property (@(posedge clk) disable iff (!rst_n) i_stream_start |-> crc_done_r);
  assert property (@(posedge clk) disable iff (!rst_n)
                   push && !(i_abort || i_start || i_stream_start) |-> 32'(fifo_count_r) - 32'(insert) < FIFO_DEPTH);
`endif

endmodule
