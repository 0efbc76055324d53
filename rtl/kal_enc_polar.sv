// UCI u vector with PC bits, and polar encoding in place.
module kal_enc_polar
  import kal_pkg::*;
  import kal_enc_pkg::*;
#(
    parameter int unsigned LOG_N_MAX = LOG_N_MAX_UL
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      i_start,         // construction tables are current
    input  logic                      i_abort,
    input  logic [       LOG_N_W-1:0] i_log2_n,        // held for the whole job
    input  logic [(1<<LOG_N_MAX)-1:0] i_frozen,        // PC bits included
    input  logic [(1<<LOG_N_MAX)-1:0] i_pc,
    input  logic [    PLACE_BITS-1:0] i_stream_bits,
    input  logic [WINDOW_COUNT_W-1:0] i_stream_count,
    output logic                      o_take,
    output logic [ PLACE_COUNT_W-1:0] o_take_bits,
    output logic                      o_done,          // o_x holds the codeword
    output logic                      o_x_write,       // o_x changes at the next edge
    output logic [(1<<LOG_N_MAX)-1:0] o_x
);

  localparam int unsigned N_LIVE = 1 << LOG_N_MAX;
  localparam int unsigned PLACE_CHUNKS = N_LIVE / PLACE_BITS;
  localparam int unsigned PLACE_CHUNK_W = $clog2(PLACE_CHUNKS);
  localparam int unsigned STAGE_COUNT_W = $clog2(LOG_N_MAX);

  typedef enum logic [1:0] {
    PHASE_IDLE,
    PHASE_PLACE,
    PHASE_BUTTERFLY
  } phase_e;

  phase_e                                        phase_r;
  logic   [  PLACE_CHUNK_W:0]                    load_chunk_r;
  logic   [  PLACE_CHUNK_W:0]                    chunks;
  logic                                          mask_valid_r;
  logic   [PLACE_CHUNK_W-1:0]                    mask_chunk_r;
  logic   [   PLACE_BITS-1:0]                    info_r;
  logic   [   PLACE_BITS-1:0]                    pc_r;
  logic   [PLACE_COUNT_W-1:0]                    info_count_r;
  logic   [   PLACE_BITS-1:0][PLACE_COUNT_W-2:0] prefix_r;  // info bits below each position
  logic   [    PC_PERIOD-1:0]                    parity_r;  // entry j: class of chunk start + j
  logic   [STAGE_COUNT_W-1:0]                    stage_r;
  logic   [       N_LIVE-1:0]                    u_r;
  logic                                          done_r;

  assign chunks = (PLACE_CHUNK_W + 1)'(1) << (i_log2_n - LOG_N_W'(SUBBLOCK_LOG2));

  // FETCH STAGE
  // The masks of the next chunk are fetched one cycle ahead, so the 32:1 chunk select and the prefix count
  // below sit in separate cycles. The fetch at i_start reads chunk 0, since the tables are current from then on.
  logic                     load;
  logic                     take;
  logic [PLACE_CHUNK_W-1:0] fetch_chunk;
  logic [   PLACE_BITS-1:0] fetch_info_r;
  logic [   PLACE_BITS-1:0] fetch_pc_r;

  assign take = phase_r == PHASE_PLACE && mask_valid_r && i_stream_count >= WINDOW_COUNT_W'(info_count_r);
  assign load = phase_r == PHASE_PLACE && load_chunk_r < chunks && (!mask_valid_r || take);
  assign fetch_chunk = i_start ? '0 : load_chunk_r[PLACE_CHUNK_W-1:0] + 1'b1;

  always_ff @(posedge clk) begin
    if (i_start || load) begin
      for (int c = 0; c < PLACE_CHUNKS; c++) begin
        if (fetch_chunk == PLACE_CHUNK_W'(c)) begin
          fetch_info_r <= ~i_frozen[c*PLACE_BITS+:PLACE_BITS];
          fetch_pc_r   <= i_pc[c*PLACE_BITS+:PLACE_BITS];
        end
      end
    end
  end

  // MASK STAGE
  // Kogge-Stone count of information bits, inclusive
  logic [PLACE_BITS-1:0][PLACE_COUNT_W-1:0] inclusive_count;

  always_comb begin
    logic [PLACE_BITS-1:0][PLACE_COUNT_W-1:0] count;
    for (int i = 0; i < PLACE_BITS; i++) count[i] = PLACE_COUNT_W'(fetch_info_r[i]);
    for (int span = 1; span < PLACE_BITS; span *= 2) begin
      for (int i = PLACE_BITS - 1; i >= span; i--) count[i] = count[i] + count[i-span];
    end
    inclusive_count = count;
  end

  always_ff @(posedge clk) begin
    if (load) begin
      prefix_r[0] <= '0;
      for (int i = 1; i < PLACE_BITS; i++) prefix_r[i] <= inclusive_count[i-1][PLACE_COUNT_W-2:0];
      info_r       <= fetch_info_r;
      pc_r         <= fetch_pc_r;
      info_count_r <= inclusive_count[PLACE_BITS-1];
      mask_chunk_r <= load_chunk_r[PLACE_CHUNK_W-1:0];
    end
  end

  // PLACEMENT WITH PC BITS
  // The shift register y0..y4 is kept as five parities, one per class of u index modulo 5. A PC bit takes the
  // parity of the earlier information bits of its class.
  logic [PLACE_BITS-1:0] u_chunk;
  logic [ PC_PERIOD-1:0] parity_nxt;

  always_comb begin
    logic [PC_PERIOD-1:0] running;
    logic                 info_bit;
    running = parity_r;
    for (int i = 0; i < PLACE_BITS; i++) begin
      info_bit = info_r[i] & i_stream_bits[prefix_r[i]];
      u_chunk[i] = info_bit | (pc_r[i] & running[i%PC_PERIOD]);
      running[i%PC_PERIOD] = running[i%PC_PERIOD] ^ info_bit;
    end
    for (int j = 0; j < PC_PERIOD; j++) parity_nxt[j] = running[(j+PLACE_BITS)%PC_PERIOD];
  end

  // CONTROL
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_r      <= PHASE_IDLE;
      load_chunk_r <= '0;
      mask_valid_r <= 1'b0;
      parity_r     <= '0;
      stage_r      <= '0;
      done_r       <= 1'b0;
    end else if (i_abort) begin
      phase_r      <= PHASE_IDLE;
      mask_valid_r <= 1'b0;
      done_r       <= 1'b0;
    end else if (i_start) begin
      phase_r      <= PHASE_PLACE;
      load_chunk_r <= '0;
      mask_valid_r <= 1'b0;
      parity_r     <= '0;
      stage_r      <= '0;
      done_r       <= 1'b0;
    end else begin
      if (load) load_chunk_r <= load_chunk_r + 1'b1;
      if (load) mask_valid_r <= 1'b1;
      else if (take) mask_valid_r <= 1'b0;
      if (take) parity_r <= parity_nxt;

      if (take && (PLACE_CHUNK_W + 1)'(mask_chunk_r) == chunks - 1'b1) phase_r <= PHASE_BUTTERFLY;

      done_r <= 1'b0;
      if (phase_r == PHASE_BUTTERFLY) begin
        stage_r <= stage_r + 1'b1;
        if (LOG_N_W'(stage_r) == i_log2_n - 1'b1) begin
          phase_r <= PHASE_IDLE;
          done_r  <= 1'b1;
        end
      end
    end
  end

  // U REGISTER AND BUTTERFLY
  // Stage s adds u[i + 2^s] into u[i] for every i with bit s clear, giving x = u G_N without bit reversal.
  function automatic logic [LOG_N_MAX-1:0][N_LIVE-1:0] stage_masks();
    logic [LOG_N_MAX-1:0][N_LIVE-1:0] masks;
    for (int s = 0; s < LOG_N_MAX; s++) begin
      for (int i = 0; i < N_LIVE; i++) masks[s][i] = ((i >> s) & 1) == 0;
    end
    return masks;
  endfunction

  localparam logic [LOG_N_MAX-1:0][N_LIVE-1:0] STAGE_MASK = stage_masks();

  logic [N_LIVE-1:0] butterfly;

  always_comb begin
    butterfly = u_r;
    for (int s = 0; s < LOG_N_MAX; s++) begin
      if (stage_r == STAGE_COUNT_W'(s)) butterfly = u_r ^ ((u_r >> (1 << s)) & STAGE_MASK[s]);
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      for (int c = 0; c < PLACE_CHUNKS; c++) begin
        if (mask_chunk_r == PLACE_CHUNK_W'(c)) u_r[c*PLACE_BITS+:PLACE_BITS] <= u_chunk;
      end
    end else if (phase_r == PHASE_BUTTERFLY) begin
      u_r <= butterfly;
    end
  end

  assign o_take      = take;
  assign o_take_bits = info_count_r;
  assign o_done      = done_r;
  assign o_x_write   = take || phase_r == PHASE_BUTTERFLY;
  assign o_x         = u_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (LOG_N_MAX > SUBBLOCK_LOG2 && LOG_N_MAX <= LOG_N_MAX_UL)
    else $fatal(1, "kal_enc_polar: LOG_N_MAX out of range");
  end

  assert property (@(posedge clk) disable iff (!rst_n) i_start |-> 32'(i_log2_n) >= LOG_N_MIN && 32'(i_log2_n) <= LOG_N_MAX);
  assert property (@(posedge clk) disable iff (!rst_n) take |-> (PLACE_CHUNK_W + 1)'(mask_chunk_r) < chunks);
  assert property (@(posedge clk) disable iff (!rst_n) load |->
                   fetch_info_r == ~i_frozen[load_chunk_r[PLACE_CHUNK_W-1:0]*PLACE_BITS+:PLACE_BITS] &&
                   fetch_pc_r == i_pc[load_chunk_r[PLACE_CHUNK_W-1:0]*PLACE_BITS+:PLACE_BITS]);
  assert property (@(posedge clk) disable iff (!rst_n) phase_r == PHASE_BUTTERFLY |-> LOG_N_W'(stage_r) < i_log2_n);
`endif

endmodule
