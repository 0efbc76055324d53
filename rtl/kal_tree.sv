// Polar f/g array with per-path stage memories and lazy-copy pointer crossbar.
module kal_tree
  import kal_pkg::*;
#(
    parameter int unsigned L         = L_MAX,
    parameter int unsigned LOG_N_MAX = LOG_N_MAX_DL
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  tree_op_t                                         i_pre_op,      // op of the next cycle
    input  logic                                             i_op_valid,
    input  logic     [L_MAX-1:0][ROW_STAGES-1:0][PATH_W-1:0] i_ptr,
    // verilator lint_off UNUSEDSIGNAL
    // Paths and lanes above a reduced L or LOG_N_MAX stay unconnected.
    input  logic     [L_MAX-1:0][     LANES-1:0]             i_beta,
    // verilator lint_on UNUSEDSIGNAL
    input  llr_t     [LANES-1:0]                             i_chan_lo,
    input  llr_t     [LANES-1:0]                             i_chan_hi,
    output logic                                             o_leaf_valid,
    output llr_t     [L_MAX-1:0][ LEAF_BITS-1:0]             o_leaf_llr
);

  localparam int unsigned ROW_W = L > 1 ? $clog2(L) : 1;
  localparam int unsigned LIVE_LANES = (1 << (LOG_N_MAX - 1)) < LANES ? (1 << (LOG_N_MAX - 1)) : LANES;
  localparam int unsigned STAGE_LOW = STAGE_LEAF + 1;
  localparam int unsigned WIDE_STAGE = $clog2(LANES) + 1;  // first stage read as two entries per lane

  // Pending write of the previous op, held in the output register
  logic                              wr_valid_r;
  logic     [STAGE_W-1:0]            wr_stage_r;
  logic     [CHUNK_W-1:0]            wr_chunk_r;
  llr_t     [      L-1:0][LANES-1:0] out_r;
  llr_t     [      L-1:0][LANES-1:0] out_nxt;

  // Per-op read control
  tree_op_t                          op_r;  // op of this cycle
  logic                              wide_read;
  logic     [CHUNK_W-1:0]            chunk_b;  // entry of the upper operand in a wide read
  logic                              fwd_a;
  logic                              fwd_b;
  logic                              beta_off;
  llr_t     [  LANES-1:0]            chan_a;
  llr_t     [  LANES-1:0]            chan_b;

  llr_t     [      L-1:0][LANES-1:0] row_a;
  llr_t     [      L-1:0][LANES-1:0] row_b;
  logic     [      L-1:0][ROW_W-1:0] row_sel;

  // OP REGISTER
  // The op fields come a cycle ahead of i_op_valid, so every read select starts at a flop. They are qualified by
  // i_op_valid and left without reset, so an op can still issue in the first cycle after reset.
  always_ff @(posedge clk) begin
    op_r <= i_pre_op;
  end

  // READ CONTROL
  assign wide_read = op_r.stage >= STAGE_W'(WIDE_STAGE);
  assign chunk_b   = op_r.chunk + CHUNK_W'(1 << (op_r.stage - STAGE_W'(WIDE_STAGE)));
  assign beta_off  = ~op_r.is_g | op_r.beta_zero;

  // The previous op's results reach the rows one cycle late, so an op that
  // reads the stage just written takes those LLRs from its own path's output
  // register. kal_list has set that path's pointer to its own row by then.
  always_comb begin
    fwd_a = 1'b0;
    fwd_b = 1'b0;
    if (wr_valid_r && !op_r.from_chan && wr_stage_r == op_r.stage) begin
      if (wide_read) begin
        fwd_a = wr_chunk_r == op_r.chunk;
        fwd_b = wr_chunk_r == chunk_b;
      end else begin
        fwd_a = 1'b1;
        fwd_b = 1'b1;
      end
    end
  end

  // CHANNEL OPERANDS
  always_comb begin
    chan_a = i_chan_lo;
    chan_b = i_chan_hi;
    if (!wide_read) begin
      for (int i = 0; i < LANES; i++) begin
        chan_b[i] = '0;
        for (int s = LOG_N_MIN; s < WIDE_STAGE; s++) begin
          if (op_r.stage == STAGE_W'(s) && i + (1 << (s - 1)) < LANES) chan_b[i] = i_chan_lo[i+(1<<(s-1))];
        end
      end
    end
  end

  // PHYSICAL ROWS
  for (genvar r = 0; r < L; r++) begin : g_row
    kal_tree_row #(
        .LOG_N_MAX(LOG_N_MAX)
    ) u_row (
        .clk       (clk),
        .rst_n     (rst_n),
        .i_wr_valid(wr_valid_r),
        .i_wr_stage(wr_stage_r),
        .i_wr_chunk(wr_chunk_r),
        .i_wr_llr  (out_r[r]),
        .i_rd_stage(op_r.stage),
        .i_rd_chunk(op_r.chunk),
        .o_rd_a    (row_a[r]),
        .o_rd_b    (row_b[r])
    );
  end

  // LOGICAL PATHS
  for (genvar l = 0; l < L; l++) begin : g_path
    // verilator lint_off UNUSEDSIGNAL
    llr_t [LANES-1:0] oper_a;
    llr_t [LANES-1:0] oper_b;
    // verilator lint_on UNUSEDSIGNAL
    llr_t [LANES-1:0] fwd_llr_b;

    // Pointer of the source stage
    always_comb begin
      row_sel[l] = '0;
      for (int s = STAGE_LOW; s < LOG_N_MAX; s++) begin
        if (op_r.stage == STAGE_W'(s)) row_sel[l] = i_ptr[l][s-STAGE_LEAF][ROW_W-1:0];
      end
    end

    // Upper operand from the output register
    always_comb begin
      fwd_llr_b = out_r[l];
      if (!wide_read) begin
        for (int i = 0; i < LANES; i++) begin
          fwd_llr_b[i] = '0;
          for (int s = STAGE_LOW; s < WIDE_STAGE; s++) begin
            if (op_r.stage == STAGE_W'(s) && i + (1 << (s - 1)) < LANES) fwd_llr_b[i] = out_r[l][i+(1<<(s-1))];
          end
        end
      end
    end

    // Crossbar and operand select
    always_comb begin
      if (op_r.from_chan) begin
        oper_a = chan_a;
        oper_b = chan_b;
      end else begin
        oper_a = fwd_a ? out_r[l] : row_a[row_sel[l]];
        oper_b = fwd_b ? fwd_llr_b : row_b[row_sel[l]];
      end
    end

    // f/g lanes
    for (genvar i = 0; i < LANES; i++) begin : g_lane
      if (i < LIVE_LANES) begin : g_live
        kal_fg u_fg (
            .i_a   (oper_a[i]),
            .i_b   (oper_b[i]),
            .i_is_g(op_r.is_g),
            .i_beta(i_beta[l][i] & ~beta_off),
            .o_llr (out_nxt[l][i])
        );
      end else begin : g_dead
        assign out_nxt[l][i] = '0;
      end
    end
  end

  // OUTPUT REGISTER
  always_ff @(posedge clk) begin
    if (i_op_valid) out_r <= out_nxt;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_valid_r <= 1'b0;
      wr_stage_r <= '0;
      wr_chunk_r <= '0;
    end else begin
      wr_valid_r <= i_op_valid;
      if (i_op_valid) begin
        wr_stage_r <= op_r.stage - STAGE_W'(1);
        wr_chunk_r <= op_r.chunk;
      end
    end
  end

  // LEAF OUTPUT
  assign o_leaf_valid = wr_valid_r && wr_stage_r == STAGE_W'(STAGE_LEAF);

  always_comb begin
    o_leaf_llr = '0;
    for (int l = 0; l < L; l++) o_leaf_llr[l] = out_r[l][LEAF_BITS-1:0];
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic op_legal;
  logic ptr_legal;
  logic ptr_own;

  always_comb begin
    op_legal = 1'b0;
    if (op_r.from_chan) begin
      op_legal = op_r.stage >= STAGE_W'(LOG_N_MIN) && op_r.stage <= STAGE_W'(LOG_N_MAX);
    end else begin
      op_legal = op_r.stage >= STAGE_W'(STAGE_LOW) && op_r.stage < STAGE_W'(LOG_N_MAX);
    end
    if (wide_read) begin
      op_legal = op_legal && int'(op_r.chunk) < (1 << (int'(op_r.stage) - WIDE_STAGE));
    end else begin
      op_legal = op_legal && op_r.chunk == '0;
    end
  end

  always_comb begin
    ptr_legal = 1'b1;
    ptr_own   = 1'b1;
    for (int l = 0; l < L; l++) begin
      for (int s = STAGE_LOW; s < LOG_N_MAX; s++) begin
        if (op_r.stage == STAGE_W'(s)) begin
          ptr_legal = ptr_legal && int'(i_ptr[l][s-STAGE_LEAF]) < L;
          ptr_own   = ptr_own && i_ptr[l][s-STAGE_LEAF] == PATH_W'(l);
        end
      end
    end
  end

  a_op_legal :
  assert property (@(posedge clk) disable iff (!rst_n) i_op_valid |-> op_legal)
  else $error("op stage %0d or chunk %0d out of range", op_r.stage, op_r.chunk);

  a_ptr_legal :
  assert property (@(posedge clk) disable iff (!rst_n) i_op_valid && !op_r.from_chan |-> ptr_legal)
  else $error("pointer at stage %0d names no row", op_r.stage);

  a_ptr_own_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      i_op_valid && !op_r.from_chan && wr_valid_r && wr_stage_r == op_r.stage |-> ptr_own)
  else $error("op reads stage %0d, written in the cycle before, through another path's row", op_r.stage);

  a_leaf_after_stage3 :
  assert property (@(posedge clk) disable iff (!rst_n) i_op_valid && op_r.stage == STAGE_W'(STAGE_LOW) |=> o_leaf_valid)
  else $error("op at stage 3 without leaf LLRs");

  a_leaf_only_after_stage3 :
  assert property (@(posedge clk) disable iff (!rst_n) o_leaf_valid |-> $past(
      i_op_valid && op_r.stage == STAGE_W'(STAGE_LOW)
  ))
  else $error("leaf LLRs without an op at stage 3");

  a_leaf_known :
  assert property (@(posedge clk) disable iff (!rst_n) o_leaf_valid |-> !$isunknown(o_leaf_llr))
  else $error("unknown leaf LLRs");
`endif

endmodule
