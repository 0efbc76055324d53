// Partial sums per physical row and stage, and decided bits per logical path.
module kal_psum
  import kal_pkg::*;
#(
    parameter int unsigned L         = L_MAX,
    parameter int unsigned LOG_N_MAX = LOG_N_MAX_DL
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic                                             i_init,
    input  logic [    L_MAX-1:0][ROW_STAGES-1:0][PATH_W-1:0] i_ptr,               // current pointers
    input  logic                                             i_leaf_valid,
    input  logic                                             i_leaf_frozen,
    input  logic [    L_MAX-1:0][    PATH_W-1:0]             i_leaf_parent,       // r itself for a frozen leaf
    input  logic [    L_MAX-1:0][ROW_STAGES-1:0][PATH_W-1:0] i_leaf_ptr,          // parent's pointer vector
    input  logic [    L_MAX-1:0][ PATTERN_W-1:0]             i_leaf_pattern,
    input  logic [  STAGE_W-1:0]                             i_leaf_store_stage,
    input  logic [LEAF_BITS-1:0]                             i_info_valid,
    input  logic [    L_MAX-1:0][ LEAF_BITS-1:0]             i_info_bit,
    input  logic [LEAF_BITS-1:0][       K_W-1:0]             i_info_pos,
    input  logic                                             i_beta_rd,
    input  logic [  STAGE_W-1:0]                             i_beta_stage,
    input  logic [  CHUNK_W-1:0]                             i_beta_chunk,
    output logic [    L_MAX-1:0][     LANES-1:0]             o_beta,
    output logic [    L_MAX-1:0][  K_MAX_DL-1:0]             o_decided
);

  localparam int unsigned STAGE_TOP = LOG_N_MAX - 1;  // highest stored stage
  localparam int unsigned ROW_W = (L > 1) ? $clog2(L) : 1;
  localparam int unsigned K_LIVE = (K_MAX_DL < (1 << LOG_N_MAX)) ? K_MAX_DL : (1 << LOG_N_MAX);

  // LEAF CODEWORD
  // Bit i is x_i, and pattern bit 3 - i is u_i.
  function automatic logic [LEAF_BITS-1:0] leaf_codeword(input logic [PATTERN_W-1:0] pattern);
    logic [LEAF_BITS-1:0] u;
    logic [LEAF_BITS-1:0] x;
    for (int i = 0; i < LEAF_BITS; i++) u[i] = pattern[LEAF_BITS-1-i];
    x[0] = u[0] ^ u[1] ^ u[2] ^ u[3];
    x[1] = u[1] ^ u[3];
    x[2] = u[2] ^ u[3];
    x[3] = u[3];
    return x;
  endfunction

  // PARTIAL SUM ROWS
  // Stage t holds 2^t bits per physical row. Combine reads take the parent's row at each
  // stage below the store stage, and a store writes every row at one stage.
  logic [STAGE_TOP:STAGE_LEAF][L-1:0][LANES-1:0] stage_chunk;

  for (genvar t = STAGE_LEAF; t <= STAGE_TOP; t++) begin : g_stage
    localparam int unsigned WIDTH = 1 << t;

    logic [L-1:0]            wr_en;
    logic [L-1:0][WIDTH-1:0] wr_data;
    logic [L-1:0][ROW_W-1:0] rd_addr;
    // The top stage is never the left input of a combine, so its read data goes unused there.
    // verilator lint_off UNUSEDSIGNAL
    logic [L-1:0][WIDTH-1:0] rd_data;  // parent's left codeword
    // verilator lint_on UNUSEDSIGNAL
    logic [L-1:0][WIDTH-1:0] words;
    logic [L-1:0][WIDTH-1:0] code;  // leaf codeword combined up to this stage

    for (genvar r = 0; r < L; r++) begin : g_row
      // Upward combine, left half XORed with the right half as in G_2
      if (t == STAGE_LEAF) begin : g_leaf
        assign code[r] = i_leaf_frozen ? '0 : leaf_codeword(i_leaf_pattern[r]);
      end else begin : g_node
        assign code[r] = {g_stage[t-1].code[r], g_stage[t-1].code[r] ^ g_stage[t-1].rd_data[r]};
      end

      assign wr_en[r]   = i_init || (i_leaf_valid && i_leaf_store_stage == STAGE_W'(t));
      assign wr_data[r] = i_init ? '0 : code[r];
      assign rd_addr[r] = i_leaf_ptr[r][t-STAGE_LEAF][ROW_W-1:0];

      // Beta chunk of this row
      if (WIDTH <= LANES) begin : g_narrow
        always_comb begin
          stage_chunk[t][r]            = '0;
          stage_chunk[t][r][WIDTH-1:0] = words[r];
        end
      end else begin : g_wide
        always_comb begin
          stage_chunk[t][r] = '0;
          for (int j = 0; j < WIDTH / LANES; j++) begin
            if (i_beta_chunk == CHUNK_W'(j)) stage_chunk[t][r] = words[r][j*LANES+:LANES];
          end
        end
      end
    end

    kal_regarray #(
        .WIDTH     (WIDTH),
        .DEPTH     (L),
        .READ_PORTS(L)
    ) u_rows (
        .clk      (clk),
        .rst_n    (rst_n),
        .i_wr_en  (wr_en),
        .i_wr_data(wr_data),
        .i_rd_addr(rd_addr),
        .o_rd_data(rd_data),
        .o_words  (words)
    );
  end

  // BETA READ
  logic [    L-1:0][LANES-1:0] row_chunk;
  logic [L_MAX-1:0][LANES-1:0] beta_nxt;

  always_comb begin
    row_chunk = '0;
    for (int t = STAGE_LEAF; t <= STAGE_TOP; t++) begin
      if (i_beta_stage == STAGE_W'(t)) row_chunk = stage_chunk[t];
    end
  end

  always_comb begin
    beta_nxt = '0;
    for (int l = 0; l < L; l++) begin
      logic [PATH_W-1:0] row;
      row = '0;
      for (int t = STAGE_LEAF; t <= STAGE_TOP; t++) begin
        if (i_beta_stage == STAGE_W'(t)) row = i_ptr[l][t-STAGE_LEAF];
      end
      beta_nxt[l] = row_chunk[row[ROW_W-1:0]];
    end
  end

  always_ff @(posedge clk) begin
    if (i_beta_rd) o_beta <= beta_nxt;
  end

  // DECIDED BITS
  logic [        L-1:0]             decided_wr_en;
  logic [        L-1:0][K_LIVE-1:0] decided_wr_data;
  logic [        L-1:0][ ROW_W-1:0] decided_rd_addr;
  logic [        L-1:0][K_LIVE-1:0] decided_parent;
  logic [        L-1:0][K_LIVE-1:0] decided_words;
  logic [LEAF_BITS-1:0][K_LIVE-1:0] info_onehot;

  always_comb begin
    for (int s = 0; s < LEAF_BITS; s++) begin
      for (int k = 0; k < K_LIVE; k++) begin
        info_onehot[s][k] = i_info_valid[s] && (i_info_pos[s] == K_W'(k));
      end
    end
  end

  always_comb begin
    for (int r = 0; r < L; r++) begin
      logic [K_LIVE-1:0] bits;
      bits = decided_parent[r];
      for (int s = 0; s < LEAF_BITS; s++) begin
        bits = (bits & ~info_onehot[s]) | (info_onehot[s] & {K_LIVE{i_info_bit[r][s]}});
      end
      decided_wr_en[r]   = i_init || (i_leaf_valid && !i_leaf_frozen);
      decided_wr_data[r] = i_init ? '0 : bits;
    end
  end

  for (genvar r = 0; r < L; r++) begin : g_decided_addr
    assign decided_rd_addr[r] = i_leaf_parent[r][ROW_W-1:0];
  end

  kal_regarray #(
      .WIDTH     (K_LIVE),
      .DEPTH     (L),
      .READ_PORTS(L)
  ) u_decided (
      .clk      (clk),
      .rst_n    (rst_n),
      .i_wr_en  (decided_wr_en),
      .i_wr_data(decided_wr_data),
      .i_rd_addr(decided_rd_addr),
      .o_rd_data(decided_parent),
      .o_words  (decided_words)
  );

  always_comb begin
    o_decided = '0;
    for (int l = 0; l < L; l++) o_decided[l][K_LIVE-1:0] = decided_words[l];
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (L >= 2 && L <= L_MAX && (1 << ROW_W) == L && LOG_N_MAX >= LOG_N_MIN && LOG_N_MAX <= LOG_N_MAX_DL)
    else $fatal(1, "kal_psum: bad parameters");
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    i_leaf_valid && i_leaf_store_stage != '0 |->
      i_leaf_store_stage >= STAGE_W'(STAGE_LEAF) && i_leaf_store_stage <= STAGE_W'(STAGE_TOP))
  else $error("store stage out of range");

  assert property (@(posedge clk) disable iff (!rst_n)
    i_beta_rd |-> i_beta_stage >= STAGE_W'(STAGE_LEAF) && i_beta_stage <= STAGE_W'(STAGE_TOP))
  else $error("beta read stage out of range");

  assert property (@(posedge clk) disable iff (!rst_n) i_leaf_valid && i_leaf_frozen |-> i_info_valid == '0)
  else $error("information bits on a frozen leaf");

  for (genvar s = 0; s < LEAF_BITS; s++) begin : g_check_slot
    assert property (@(posedge clk) disable iff (!rst_n)
      i_leaf_valid && i_info_valid[s] |-> i_info_pos[s] < K_W'(K_LIVE))
    else $error("decided bit index out of range");
  end

  // A beta read registers the rows and pointers as they are before the clock edge, so a read beside a store or an
  // init would return the old partial sums.
  assert property (@(posedge clk) disable iff (!rst_n) i_beta_rd |-> !i_leaf_valid && !i_init)
  else $error("beta read in a leaf store or init cycle");

  // Pointer ranges of a reduced list, which the row addresses truncate
  if (ROW_W < PATH_W) begin : g_check_row
    for (genvar l = 0; l < L; l++) begin : g_path
      assert property (@(posedge clk) disable iff (!rst_n) i_leaf_valid |-> int'(i_leaf_parent[l]) < L)
      else $error("parent %0d of path %0d is not a row", i_leaf_parent[l], l);

      for (genvar t = STAGE_LEAF; t <= STAGE_TOP; t++) begin : g_stage
        assert property (@(posedge clk) disable iff (!rst_n) i_leaf_valid |-> int'(i_leaf_ptr[l][t-STAGE_LEAF]) < L)
        else $error("parent pointer of path %0d at stage %0d is not a row", l, t);

        assert property (@(posedge clk) disable iff (!rst_n)
          i_beta_rd && i_beta_stage == STAGE_W'(t) |-> int'(i_ptr[l][t-STAGE_LEAF]) < L)
        else $error("beta read pointer of path %0d at stage %0d is not a row", l, t);
      end
    end
  end
`endif

endmodule
