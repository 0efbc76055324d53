// UCI CRC attach and the aligned stream of CRC-attached bits for placement, one code block at a time.
module kal_enc_crc
  import kal_pkg::*;
  import kal_tables_pkg::*;
  import kal_enc_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      i_start,         // CRC pass over block 0, or over the only block
    input  logic                      i_next,          // CRC pass over block 1
    input  logic                      i_abort,
    input  logic [       A_UCI_W-1:0] i_a,             // held for the whole job
    input  logic                      i_two_blocks,    // held for the whole job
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
  localparam int unsigned BIT_OFFSET_W = WORD_SHIFT + 2;  // signed bit offset in a word, -16 to 64

  typedef enum logic [1:0] {
    PHASE_IDLE,
    PHASE_CRC,
    PHASE_SKIP,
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
  logic                                        filler_r;
  logic   [           N_W-1:0]                 seg_lo_r;
  logic   [           N_W-1:0]                 seg_hi_r;
  logic   [    WORD_SHIFT-1:0]                 skip_r;
  logic   [           N_W-1:0]                 total_r;
  logic   [       PAY_IDX_W:0]                 words_r;
  logic   [       PAY_IDX_W:0]                 req_idx_r;
  logic                                        inflight_r;
  logic   [     PAY_BIT_W-1:0]                 inflight_bits_r;
  logic   [    WORD_SHIFT-1:0]                 inflight_lo_r;
  logic   [  BIT_OFFSET_W-1:0]                 inflight_hi_r;
  logic   [    FIFO_DEPTH-1:0][PAY_WORD_W-1:0] fifo_word_r;
  logic   [    FIFO_DEPTH-1:0][ PAY_BIT_W-1:0] fifo_bits_r;
  logic   [  FIFO_COUNT_W-1:0]                 fifo_count_r;
  logic   [   WINDOW_BITS-1:0]                 window_r;
  logic   [WINDOW_COUNT_W-1:0]                 count_r;
  logic   [      CHUNKS_W-1:0]                 chunks_left_r;
  logic   [    CRC_LONG_W-1:0]                 crc_r;
  logic                                        crc_done_r;

  // CODE BLOCK SEGMENT
  // Of two code blocks, block 0 holds the filler of an odd A and a_0 to a_(floor(A/2) - 1), and block 1 the rest.
  logic                                        pass_start;
  logic   [           N_W-1:0]                 half_a;
  logic   [           N_W-1:0]                 seg_lo;
  logic   [           N_W-1:0]                 seg_hi;
  logic   [           N_W-1:0]                 seg_base;
  logic   [           N_W-1:0]                 stream_total;

  assign pass_start   = i_start || i_next;
  assign half_a       = N_W'(i_a >> 1);
  assign seg_lo       = i_next ? half_a : '0;
  assign seg_hi       = i_start && i_two_blocks ? half_a : N_W'(i_a);
  assign seg_base     = seg_lo & ~N_W'(PAY_WORD_W - 1);
  assign stream_total = seg_hi_r + N_W'(crc_long_r ? CRC_LONG_W : CRC_SHORT_W);

  // PAYLOAD READS
  // A read is issued while the FIFO has room for it, and its word arrives in the next cycle. The block's bounds
  // within the word are taken at the issue, to keep the position compares out of the cycle of the word.
  logic                    issue;
  logic                    push;
  logic [         N_W-1:0] req_base;
  logic [         N_W-1:0] req_left;
  logic [   PAY_BIT_W-1:0] req_bits;
  logic [  WORD_SHIFT-1:0] req_lo;
  logic [           N_W:0] req_hi;
  logic [BIT_OFFSET_W-1:0] req_hi_offset;

  assign issue = phase_r != PHASE_IDLE && req_idx_r < words_r && (32'(fifo_count_r) + 32'(inflight_r) < FIFO_DEPTH);
  assign push = inflight_r;
  assign o_pay_idx = req_idx_r[PAY_IDX_W-1:0];

  always_comb begin
    req_base = N_W'(req_idx_r[PAY_IDX_W-1:0]) << WORD_SHIFT;
    req_left = total_r - req_base;
    req_bits = req_left >= N_W'(PAY_WORD_W) ? PAY_BIT_W'(PAY_WORD_W) : req_left[PAY_BIT_W-1:0];
    req_lo   = req_idx_r[PAY_IDX_W-1:0] == seg_lo_r[N_W-1:WORD_SHIFT] ? seg_lo_r[WORD_SHIFT-1:0] : '0;
    req_hi   = {1'b0, seg_hi_r} - {1'b0, req_base};
    if ($signed(req_hi) >= $signed((N_W + 1)'(PAY_WORD_W))) req_hi_offset = BIT_OFFSET_W'(PAY_WORD_W);
    else if ($signed(req_hi) < -$signed((N_W + 1)'(16))) req_hi_offset = -BIT_OFFSET_W'(16);
    else req_hi_offset = req_hi[BIT_OFFSET_W-1:0];
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      inflight_bits_r <= req_bits;
      inflight_lo_r   <= req_lo;
      inflight_hi_r   <= req_hi_offset;
    end
  end

  // WORD CONDITIONING
  // Payload bits outside the block are cleared, and in the stream pass the CRC bits follow the block's last bit.
  logic [CRC_LONG_W-1:0] crc_sequence;
  logic                  streaming;
  logic [PAY_WORD_W-1:0] keep;
  logic [PAY_WORD_W-1:0] crc_word;
  logic [PAY_WORD_W-1:0] word_in;

  always_comb begin
    for (int k = 0; k < CRC_LONG_W; k++) begin
      if (crc_long_r) crc_sequence[k] = crc_r[CRC_LONG_W-1-k];
      else if (k < CRC_SHORT_W) crc_sequence[k] = crc_r[CRC_SHORT_W-1-k];
      else crc_sequence[k] = 1'b0;
    end
  end

  assign streaming = phase_r == PHASE_SKIP || phase_r == PHASE_STREAM;

  always_comb begin
    for (int b = 0; b < PAY_WORD_W; b++) begin
      keep[b] = WORD_SHIFT'(b) >= inflight_lo_r && $signed(BIT_OFFSET_W'(b)) < $signed(inflight_hi_r);
    end
    if (!streaming) crc_word = '0;
    else if (inflight_hi_r[BIT_OFFSET_W-1]) crc_word = PAY_WORD_W'(crc_sequence) >> (-inflight_hi_r);
    else crc_word = PAY_WORD_W'(crc_sequence) << inflight_hi_r;
    word_in = (i_pay_word & keep) | crc_word;
  end

  // WINDOW
  // Block 1 starts inside a payload word, so its stream pass first drops the bits of that word below the block.
  logic                      crc_take;
  logic [ PLACE_COUNT_W-1:0] skip_step;
  logic                      skip_take;
  logic [ PLACE_COUNT_W-1:0] consume;
  logic [   WINDOW_BITS-1:0] rest;
  logic [WINDOW_COUNT_W-1:0] rest_count;
  logic                      insert;
  logic [   WINDOW_BITS-1:0] window_nxt;
  logic [WINDOW_COUNT_W-1:0] count_nxt;

  assign crc_take  = phase_r == PHASE_CRC && chunks_left_r != '0 && count_r >= WINDOW_COUNT_W'(PLACE_BITS);
  assign skip_step = skip_r > WORD_SHIFT'(PLACE_BITS) ? PLACE_COUNT_W'(PLACE_BITS) : PLACE_COUNT_W'(skip_r);
  assign skip_take = phase_r == PHASE_SKIP && count_r >= WINDOW_COUNT_W'(skip_step);

  always_comb begin
    consume = '0;
    if (crc_take) consume = PLACE_COUNT_W'(PLACE_BITS);
    else if (skip_take) consume = skip_step;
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
      filler_r      <= 1'b0;
      seg_lo_r      <= '0;
      seg_hi_r      <= '0;
      skip_r        <= '0;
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
    end else if (pass_start) begin
      // Leading zeros leave a zero-start CRC unchanged, so the block is padded in front to whole chunks.
      phase_r       <= PHASE_CRC;
      crc_long_r    <= i_two_blocks || i_a > A_UCI_W'(A_CRC6_MAX);
      filler_r      <= i_start && i_two_blocks && i_a[0];
      seg_lo_r      <= seg_lo;
      seg_hi_r      <= seg_hi;
      total_r       <= seg_hi;
      words_r       <= (PAY_IDX_W + 1)'((seg_hi + N_W'(PAY_WORD_W - 1)) >> WORD_SHIFT);
      req_idx_r     <= (PAY_IDX_W + 1)'(seg_lo >> WORD_SHIFT);
      inflight_r    <= 1'b0;
      fifo_count_r  <= '0;
      window_r      <= '0;
      count_r       <= WINDOW_COUNT_W'((~seg_hi + 1'b1) & N_W'(PLACE_BITS - 1));
      chunks_left_r <= CHUNKS_W'((seg_hi - seg_base + N_W'(PLACE_BITS - 1)) >> $clog2(PLACE_BITS));
      crc_r         <= '0;
      crc_done_r    <= 1'b0;
    end else if (i_stream_start) begin
      // The filler of block 0 is the zero preloaded at the bottom of the window.
      phase_r      <= seg_lo_r[WORD_SHIFT-1:0] != '0 ? PHASE_SKIP : PHASE_STREAM;
      skip_r       <= seg_lo_r[WORD_SHIFT-1:0];
      total_r      <= stream_total;
      words_r      <= (PAY_IDX_W + 1)'((stream_total + N_W'(PAY_WORD_W - 1)) >> WORD_SHIFT);
      req_idx_r    <= (PAY_IDX_W + 1)'(seg_lo_r >> WORD_SHIFT);
      inflight_r   <= 1'b0;
      fifo_count_r <= '0;
      window_r     <= '0;
      count_r      <= WINDOW_COUNT_W'(filler_r);
    end else begin
      inflight_r <= issue;
      if (issue) req_idx_r <= req_idx_r + 1'b1;

      fifo_count_r <= fifo_count_r + FIFO_COUNT_W'(push) - FIFO_COUNT_W'(insert);
      window_r     <= window_nxt;
      count_r      <= count_nxt;

      if (skip_take) begin
        skip_r <= skip_r - WORD_SHIFT'(skip_step);
        if (skip_r == WORD_SHIFT'(skip_step)) phase_r <= PHASE_STREAM;
      end

      if (crc_take) begin
        chunks_left_r <= chunks_left_r - 1'b1;
        if (crc_long_r) crc_r <= crc_step(CRC11_TAPS, crc_r, window_r[PLACE_BITS-1:0]);
        else crc_r <= crc_step(CRC6_TAPS, crc_r, window_r[PLACE_BITS-1:0]);
        if (chunks_left_r == CHUNKS_W'(1)) crc_done_r <= 1'b1;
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
    if (push && !(i_abort || pass_start || i_stream_start)) begin
      fifo_word_r[slot] <= word_in;
      fifo_bits_r[slot] <= inflight_bits_r;
    end
  end

  assign o_crc_done     = crc_done_r;
  assign o_stream_bits  = window_r[PLACE_BITS-1:0];
  assign o_stream_count = phase_r == PHASE_STREAM ? count_r : '0;

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) !(i_start && i_next));
  assert property (@(posedge clk) disable iff (!rst_n) i_next |-> i_two_blocks);
  assert property (@(posedge clk) disable iff (!rst_n) 32'(fifo_count_r) <= FIFO_DEPTH);
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count_r) <= WINDOW_BITS);
  assert property (@(posedge clk) disable iff (!rst_n) i_take |-> WINDOW_COUNT_W'(i_take_bits) <= o_stream_count);
  assert property (@(posedge clk) disable iff (!rst_n) i_stream_start |-> crc_done_r);
  assert property (@(posedge clk) disable iff (!rst_n) pass_start |-> phase_r == PHASE_IDLE || !issue && !inflight_r);
  assert property (@(posedge clk) disable iff (!rst_n)
                   push && !(i_abort || pass_start || i_stream_start) |-> 32'(fifo_count_r) - 32'(insert) < FIFO_DEPTH);
`endif

endmodule
