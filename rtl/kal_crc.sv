// Distributed CRC-24C check per path with RNTI alive masks.
module kal_crc
  import kal_pkg::*;
  import kal_tables_pkg::CRC24C_ROW;
  import kal_tables_pkg::CRC24C_ROWS;
#(
    parameter int unsigned L = L_MAX
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      i_init,
    input  core_mode_e                                i_mode,
    input  logic       [      K_W-1:0]                i_a,
    input  logic       [ RNTI_MAX-1:0]                i_rnti_valid,
    input  logic       [ RNTI_MAX-1:0][   RNTI_W-1:0] i_rnti,
    input  logic       [ K_MAX_DL-1:0][      K_W-1:0] i_crc_idx,
    input  logic                                      i_update,       // survivors applied this cycle
    input  logic       [LEAF_BITS-1:0]                i_info_valid,   // slot s holds an information bit
    input  logic       [    L_MAX-1:0][   PATH_W-1:0] i_parent,
    input  logic       [    L_MAX-1:0][LEAF_BITS-1:0] i_info_bit,     // value of slot s for new path r
    output logic                                      o_ready,        // slot lookahead valid
    output logic       [LEAF_BITS-1:0][      K_W-1:0] o_slot_pos,     // CRC-chain index of slot s
    output logic       [    L_MAX-1:0]                o_failed,
    output logic       [    L_MAX-1:0]                o_unmasked_ok,
    output logic       [    L_MAX-1:0][ RNTI_MAX-1:0] o_alive
);

  localparam int unsigned SEEDS = A_MAX_DCI + 1;

  typedef logic [CRC24_W-1:0] syndrome_t;

  // PDCCH SEED TABLE
  // Entry a is the contribution of the 24 leading ones ahead of a payload of a bits,
  // the XOR of ROW(a) to ROW(a + 23). It folds into one constant lookup at i_init.
  function automatic logic [SEEDS-1:0][CRC24_W-1:0] seed_table();
    logic [SEEDS-1:0][CRC24_W-1:0] table_value;
    for (int a = 0; a < SEEDS; a++) begin
      table_value[a] = '0;
      for (int d = a; d < a + CRC24_W; d++) table_value[a] ^= CRC24C_ROW[d];
    end
    return table_value;
  endfunction

  localparam logic [SEEDS-1:0][CRC24_W-1:0] PDCCH_SEED = seed_table();

  // PER-PATH STATE
  syndrome_t [L_MAX-1:0]               syndrome_r;
  syndrome_t [L_MAX-1:0]               syndrome_nxt;
  logic      [L_MAX-1:0][RNTI_MAX-1:0] alive_r;
  logic      [L_MAX-1:0][RNTI_MAX-1:0] alive_nxt;
  logic      [L_MAX-1:0]               failed_r;
  logic      [L_MAX-1:0]               failed_nxt;
  logic      [L_MAX-1:0]               unmasked_ok_r;
  logic      [L_MAX-1:0]               unmasked_ok_nxt;

  // INFORMATION BIT COUNTER
  logic      [  K_W-1:0]               info_count_r;
  logic      [      2:0]               info_new;
  logic      [      1:0]               stale_r;

  always_comb begin
    info_new = '0;
    for (int s = 0; s < LEAF_BITS; s++) info_new += 3'(i_info_valid[s]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      info_count_r <= '0;
      stale_r      <= 2'b11;
    end else if (i_init) begin
      info_count_r <= '0;
      stale_r      <= 2'b11;
    end else if (i_update) begin
      info_count_r <= info_count_r + K_W'(info_new);
      stale_r      <= 2'b11;
    end else begin
      stale_r <= stale_r >> 1;
    end
  end

  assign o_ready = (stale_r == 2'b00);

  // SLOT LOOKAHEAD, FIRST STAGE
  // The next four chain indices are fetched two cycles ahead, so the survivor cycle
  // sees only registered constants and the 164:1 index mux stays off that path.
  logic [LEAF_BITS-1:0][K_W-1:0] fetch_pos_r;

  always_ff @(posedge clk) begin
    for (int s = 0; s < LEAF_BITS; s++) begin
      if (int'(info_count_r) + s < K_MAX_DL) begin
        fetch_pos_r[s] <= i_crc_idx[int'(info_count_r)+s];
      end else begin
        fetch_pos_r[s] <= '0;
      end
    end
  end

  // SLOT LOOKAHEAD, SECOND STAGE
  logic      [LEAF_BITS-1:0][     K_W-1:0] slot_pos_r;
  logic      [LEAF_BITS-1:0]               slot_payload_r;  // payload bit, XORs its row
  logic      [LEAF_BITS-1:0]               slot_check_r;  // CRC bit, checked
  logic      [LEAF_BITS-1:0]               slot_unmasked_r;
  syndrome_t [LEAF_BITS-1:0]               slot_row_r;
  syndrome_t [LEAF_BITS-1:0]               slot_select_r;  // one-hot syndrome bit of the CRC bit
  logic      [LEAF_BITS-1:0][RNTI_MAX-1:0] slot_rnti_bit_r;

  logic                                    crc_mode;
  logic                                    pbch_mode;

  assign crc_mode  = (i_mode == CORE_PDCCH) || (i_mode == CORE_PBCH);
  assign pbch_mode = (i_mode == CORE_PBCH);

  always_ff @(posedge clk) begin
    for (int s = 0; s < LEAF_BITS; s++) begin
      logic [K_W-1:0] row_index;
      logic [K_W-1:0] crc_bit;

      row_index = i_a - K_W'(1) - fetch_pos_r[s];
      crc_bit   = fetch_pos_r[s] - i_a;

      slot_pos_r[s]      <= fetch_pos_r[s];
      slot_payload_r[s]  <= crc_mode && (fetch_pos_r[s] < i_a);
      slot_check_r[s]    <= crc_mode && (fetch_pos_r[s] >= i_a) && (crc_bit < K_W'(CRC24_W));
      slot_unmasked_r[s] <= pbch_mode || (crc_bit < K_W'(CRC_UNMASKED));
      slot_row_r[s]      <= (int'(row_index) < CRC24C_ROWS) ? CRC24C_ROW[row_index] : '0;

      for (int b = 0; b < CRC24_W; b++) begin
        slot_select_r[s][b] <= (crc_bit == K_W'(CRC24_W - 1 - b));
      end

      // RNTI bit 15 - (k - 8) is bit 23 - k
      for (int r = 0; r < RNTI_MAX; r++) begin
        slot_rnti_bit_r[s][r] <= 1'b0;
        for (int b = 0; b < RNTI_W; b++) begin
          if (crc_bit == K_W'(CRC24_W - 1 - b) && !pbch_mode) slot_rnti_bit_r[s][r] <= i_rnti[r][b];
        end
      end
    end
  end

  assign o_slot_pos = slot_pos_r;

  // SURVIVOR UPDATE
  // The expected value of each slot's CRC bit is formed per parent from registers, and an
  // earlier payload slot of the same leaf only flips it through a precomputed row bit. Every
  // slot is then resolved in parallel after the parent select, which keeps the survivor cycle
  // free of the 24-bit reductions.
  logic      [    L_MAX-1:0][LEAF_BITS-1:0] parent_expect;
  logic      [LEAF_BITS-1:0][LEAF_BITS-1:0] slot_cross;  // payload slot s2 flips the check of slot s
  syndrome_t [    L_MAX-1:0]                update_syndrome;
  logic      [    L_MAX-1:0][ RNTI_MAX-1:0] update_alive;
  logic      [    L_MAX-1:0]                update_failed;
  logic      [    L_MAX-1:0]                update_unmasked_ok;

  always_comb begin
    for (int l = 0; l < L_MAX; l++) begin
      for (int s = 0; s < LEAF_BITS; s++) parent_expect[l][s] = |(syndrome_r[l] & slot_select_r[s]);
    end
    for (int s = 0; s < LEAF_BITS; s++) begin
      for (int s2 = 0; s2 < LEAF_BITS; s2++) begin
        slot_cross[s][s2] = (s2 < s) && slot_payload_r[s2] && |(slot_row_r[s2] & slot_select_r[s]);
      end
    end
  end

  always_comb begin
    for (int r = 0; r < L_MAX; r++) begin
      logic [   PATH_W-1:0] parent;
      logic [LEAF_BITS-1:0] payload_one;
      logic [LEAF_BITS-1:0] expected;
      logic [LEAF_BITS-1:0] mismatch;
      logic [LEAF_BITS-1:0] unmasked_fail;
      logic [LEAF_BITS-1:0] masked_check;
      logic [ RNTI_MAX-1:0] masked_alive;

      parent             = i_parent[r];
      payload_one        = i_info_valid & slot_payload_r & i_info_bit[r];

      // Syndrome
      update_syndrome[r] = syndrome_r[parent];
      for (int s = 0; s < LEAF_BITS; s++) begin
        if (payload_one[s]) update_syndrome[r] ^= slot_row_r[s];
      end

      // Checks of the slots
      masked_alive = alive_r[parent];
      for (int s = 0; s < LEAF_BITS; s++) begin
        expected[s]      = parent_expect[parent][s] ^ (^(payload_one & slot_cross[s]));
        mismatch[s]      = i_info_bit[r][s] ^ expected[s];
        unmasked_fail[s] = i_info_valid[s] && slot_check_r[s] && slot_unmasked_r[s] && mismatch[s];
        masked_check[s]  = i_info_valid[s] && slot_check_r[s] && !slot_unmasked_r[s];
        if (masked_check[s]) masked_alive &= ~({RNTI_MAX{mismatch[s]}} ^ slot_rnti_bit_r[s]);
      end

      // Flags
      update_unmasked_ok[r] = unmasked_ok_r[parent] && (unmasked_fail == '0);
      update_alive[r] = (unmasked_fail != '0) ? '0 : masked_alive;
      update_failed[r] = failed_r[parent] || (unmasked_fail != '0) || ((masked_check != '0) && (masked_alive == '0));
    end
  end

  always_comb begin
    syndrome_nxt    = syndrome_r;
    alive_nxt       = alive_r;
    failed_nxt      = failed_r;
    unmasked_ok_nxt = unmasked_ok_r;

    if (i_init) begin
      for (int l = 0; l < L_MAX; l++) begin
        syndrome_nxt[l]    = (i_mode == CORE_PDCCH && int'(i_a) < SEEDS) ? PDCCH_SEED[i_a] : '0;
        alive_nxt[l]       = (i_mode == CORE_PDCCH) ? i_rnti_valid : RNTI_MAX'(1);
        failed_nxt[l]      = 1'b0;
        unmasked_ok_nxt[l] = 1'b1;
      end
    end else if (i_update) begin
      for (int r = 0; r < L; r++) begin
        syndrome_nxt[r]    = update_syndrome[r];
        alive_nxt[r]       = update_alive[r];
        failed_nxt[r]      = update_failed[r];
        unmasked_ok_nxt[r] = update_unmasked_ok[r];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      syndrome_r    <= '0;
      alive_r       <= '0;
      failed_r      <= '0;
      unmasked_ok_r <= '1;
    end else begin
      syndrome_r    <= syndrome_nxt;
      alive_r       <= alive_nxt;
      failed_r      <= failed_nxt;
      unmasked_ok_r <= unmasked_ok_nxt;
    end
  end

  assign o_failed      = failed_r;
  assign o_unmasked_ok = unmasked_ok_r;
  assign o_alive       = alive_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) i_update && (i_info_valid != '0) |-> o_ready)
  else $error("information bits before the slot lookahead is ready");

  assert property (@(posedge clk) disable iff (!rst_n) i_init |-> !i_update)
  else $error("survivors in the init cycle");

  // Past K_MAX_DL the lookahead fetches chain index 0. kal_list, which holds K, checks the count against it.
  assert property (@(posedge clk) disable iff (!rst_n) i_update |-> int'(info_count_r) + int'(info_new) <= K_MAX_DL)
  else $error("information bit %0d beyond the chain index table", int'(info_count_r) + int'(info_new));

  for (genvar l = 0; l < L_MAX; l++) begin : g_check_path
    assert property (@(posedge clk) disable iff (!rst_n) !failed_r[l] |-> unmasked_ok_r[l])
    else $error("unmasked mismatch without the failed flag");

    assert property (@(posedge clk) disable iff (!rst_n) !unmasked_ok_r[l] |-> alive_r[l] == '0)
    else $error("unmasked mismatch left RNTIs alive");
  end
`endif

endmodule
