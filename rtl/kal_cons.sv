// Polar code construction tables, built into the spare half of a double buffer.
module kal_cons
  import kal_pkg::*;
  import kal_tables_pkg::*;
#(
    parameter int unsigned LOG_N_MAX = LOG_N_MAX_UL
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       i_srch_build,
    input  logic         [    N_W-1:0] i_srch_k,        // information bits with CRC, without PC bits
    input  logic         [    E_W-1:0] i_srch_e,
    input  logic         [LOG_N_W-1:0] i_srch_log2_n,
    input  logic         [        1:0] i_srch_n_pc,     // 0 or 3
    input  logic                       i_srch_n_pc_wm,  // 0 or 1
    input  logic                       i_srch_crc_il,   // CRC interleaving, K up to 164
    input  logic                       i_srch_swap,
    input  logic                       i_enc_build,
    input  logic         [    N_W-1:0] i_enc_k,
    input  logic         [    E_W-1:0] i_enc_e,
    input  logic         [LOG_N_W-1:0] i_enc_log2_n,
    input  logic         [        1:0] i_enc_n_pc,
    input  logic                       i_enc_n_pc_wm,
    input  logic                       i_enc_crc_il,
    input  logic                       i_enc_swap,
    output logic                       o_busy,
    output logic                       o_built,
    output cons_tables_t               o_tables
);

  localparam int unsigned LANES_Q = 8;  // reliability entries per cycle
  localparam int unsigned LANES_W = $clog2(LANES_Q + 1);
  localparam int unsigned N_LIVE = 1 << LOG_N_MAX;
  localparam int unsigned LEAVES_LIVE = N_LIVE / LEAF_BITS < LEAVES_MAX ? N_LIVE / LEAF_BITS : LEAVES_MAX;
  localparam int unsigned K_LIVE = N_LIVE < K_MAX_DL ? N_LIVE : K_MAX_DL;
  localparam int unsigned Q_W = LOG_N_MAX;
  localparam int unsigned STEP_W = $clog2(N_LIVE / LANES_Q);
  localparam int unsigned CRC_STEPS = (CRC_IL_LEN + LANES_Q - 1) / LANES_Q;
  localparam int unsigned CRC_STEP_W = $clog2(CRC_STEPS);
  localparam int unsigned WEIGHT_W = $clog2(Q_W + 1);
  localparam int unsigned BLOCK_W = SUBBLOCK_W;

  // Tables of the codes up to N_LIVE. K never exceeds N, so the CRC order needs at most N_LIVE entries.
  typedef struct packed {
    logic [N_LIVE-1:0]           frozen;
    logic [N_LIVE-1:0]           pc;
    logic [LEAVES_LIVE-1:0][1:0] leaf_class;
    logic [K_LIVE-1:0][K_W-1:0]  crc_idx;
  } live_tables_t;

  localparam int unsigned TABLE_W = $bits(live_tables_t);

  // Reliability sequence of the codes up to N_LIVE, Q_0 least reliable
  function automatic logic [N_LIVE-1:0][Q_W-1:0] reliability_live();
    logic        [N_LIVE-1:0][Q_W-1:0] order;
    int unsigned                       kept;
    kept = 0;
    for (int i = 0; i < RELIABILITY_LEN; i++) begin
      if (32'(RELIABILITY_Q[i]) < N_LIVE) begin
        order[kept] = Q_W'(RELIABILITY_Q[i]);
        kept++;
      end
    end
    return order;
  endfunction

  localparam logic [N_LIVE-1:0][Q_W-1:0] RELIABILITY_LIVE = reliability_live();

  // Inverse of the sub-block permutation
  function automatic logic [SUBBLOCK_LEN-1:0][BLOCK_W-1:0] subblock_inverse();
    logic [SUBBLOCK_LEN-1:0][BLOCK_W-1:0] inverse;
    inverse = '0;
    for (int i = 0; i < SUBBLOCK_LEN; i++) inverse[SUBBLOCK_P[i]] = BLOCK_W'(i);
    return inverse;
  endfunction

  localparam logic [SUBBLOCK_LEN-1:0][BLOCK_W-1:0] SUBBLOCK_P_INV = subblock_inverse();

  // Interleaver pattern padded to a power of two with entries the walk never keeps
  function automatic logic [(1<<CRC_IL_W)-1:0][CRC_IL_W-1:0] crc_il_padded();
    logic [(1<<CRC_IL_W)-1:0][CRC_IL_W-1:0] padded;
    padded = '0;
    for (int i = 0; i < CRC_IL_LEN; i++) padded[i] = CRC_IL_PI_MAX[i];
    return padded;
  endfunction

  localparam logic [(1<<CRC_IL_W)-1:0][CRC_IL_W-1:0] CRC_IL_TABLE = crc_il_padded();

  function automatic logic [WEIGHT_W-1:0] ones(input logic [Q_W-1:0] value);
    logic [WEIGHT_W-1:0] count;
    count = '0;
    for (int b = 0; b < Q_W; b++) count = count + WEIGHT_W'(value[b]);
    return count;
  endfunction

  function automatic logic [N_W-1:0] count_down(input logic [N_W-1:0] left, input logic [LANES_W-1:0] count);
    logic [N_W:0] difference;
    difference = {1'b0, left} - (N_W + 1)'(count);
    return difference[N_W] ? '0 : difference[N_W-1:0];
  endfunction

  // Identity CRC-chain order, used without interleaving
  function automatic logic [K_MAX_DL-1:0][K_W-1:0] crc_identity();
    logic [K_MAX_DL-1:0][K_W-1:0] order;
    for (int j = 0; j < K_MAX_DL; j++) order[j] = K_W'(j);
    return order;
  endfunction

  localparam logic [K_MAX_DL-1:0][K_W-1:0] CRC_IDENTITY = crc_identity();

  // Entries past the live ones read as a full-size build leaves them, since no code reaches them.
  function automatic cons_tables_t tables_above_live();
    cons_tables_t tables;
    tables.frozen  = '1;
    tables.pc      = '0;
    tables.crc_idx = CRC_IDENTITY;
    for (int q = 0; q < LEAVES_MAX; q++) tables.leaf_class[q] = LEAF_FROZEN;
    return tables;
  endfunction

  localparam cons_tables_t TABLES_ABOVE_LIVE = tables_above_live();

  typedef enum logic [2:0] {
    ST_IDLE   = 3'd0,
    ST_SETUP  = 3'd1,
    ST_WALK   = 3'd2,
    ST_DRAIN  = 3'd3,
    ST_DRAIN2 = 3'd4,
    ST_FINISH = 3'd5
  } state_e;

  // REQUEST SELECTION
  // Decode and UCI jobs never overlap and the parameters are sampled only with a build pulse, so the encoder's
  // parameters are taken in the cycle of its own build pulse and the job engine's otherwise.
  logic               build;
  logic               swap;
  logic [    N_W-1:0] build_k;
  logic [    E_W-1:0] build_e;
  logic [LOG_N_W-1:0] build_log2_n;
  logic [        1:0] build_n_pc;
  logic               build_n_pc_wm;
  logic               build_crc_il;

  assign build         = i_srch_build | i_enc_build;
  assign swap          = i_srch_swap | i_enc_swap;
  assign build_k       = i_enc_build ? i_enc_k : i_srch_k;
  assign build_e       = i_enc_build ? i_enc_e : i_srch_e;
  assign build_log2_n  = i_enc_build ? i_enc_log2_n : i_srch_log2_n;
  assign build_n_pc    = i_enc_build ? i_enc_n_pc : i_srch_n_pc;
  assign build_n_pc_wm = i_enc_build ? i_enc_n_pc_wm : i_srch_n_pc_wm;
  assign build_crc_il  = i_enc_build ? i_enc_crc_il : i_srch_crc_il;

  // PARAMETERS OF THE BUILD
  state_e                 state_r;
  logic     [    N_W-1:0] k_r;
  logic     [    E_W-1:0] e_r;
  logic     [LOG_N_W-1:0] log2_n_r;
  logic     [        1:0] n_pc_r;
  logic                   pc_wm_r;
  logic                   crc_il_r;
  logic     [    N_W-1:0] n_r;
  logic     [    E_W-1:0] lo_bound_r;  // de-interleaved index below it is frozen
  logic     [    E_W-1:0] hi_bound_r;  // de-interleaved index at or above it is frozen
  logic     [    E_W-1:0] low_range_r;  // index below it is frozen
  logic     [        2:0] block_shift_r;
  logic                   cur_sel_r;
  logic                   built_r;

  // Rate matching class and pre-freeze bounds of 38.212 clause 5.4.1.1
  rm_mode_e               rm_mode;
  logic     [    E_W+1:0] n_wide;
  logic     [    E_W+1:0] e_wide;
  logic     [    E_W-1:0] low_range;

  assign n_wide  = (E_W + 2)'(1) << log2_n_r;
  assign e_wide  = (E_W + 2)'(e_r);

  assign rm_mode = select_rm_mode(e_r, A_UCI_W'(k_r), log2_n_r);

  // The range ends below 9N/16, so the cast drops only zeros.
  always_comb begin
    // verilator lint_off UNUSEDSIGNAL
    logic [E_W+1:0] range_end;
    // verilator lint_on UNUSEDSIGNAL
    if ((e_wide << 2) >= n_wide * 3) range_end = (n_wide * 3 - (e_wide << 1) + 3) >> 2;
    else range_end = (n_wide * 9 - (e_wide << 2) + 15) >> 4;
    low_range = E_W'(range_end);
  end

  // RELIABILITY WALK, STAGE A
  logic [ STEP_W-1:0]          step_r;
  logic                        walk_issue;
  logic                        walk_last;
  logic [LANES_Q-1:0][Q_W-1:0] lane_q;
  logic [LANES_Q-1:0]          lane_valid;

  assign walk_issue = (state_r == ST_WALK);
  assign walk_last  = (step_r == '1);

  always_comb begin
    for (int m = 0; m < LANES_Q; m++) begin
      logic [    Q_W-1:0] q;
      logic [BLOCK_W-1:0] block;
      logic [    Q_W-1:0] offset_mask;
      logic [    Q_W-1:0] deinterleaved;
      q = RELIABILITY_LIVE[Q_W'(N_LIVE-1-LANES_Q*step_r-m)];
      block = BLOCK_W'(q >> block_shift_r);
      offset_mask = ~(Q_W'('1) << block_shift_r);
      deinterleaved = (Q_W'(SUBBLOCK_P_INV[block]) << block_shift_r) | (q & offset_mask);
      lane_q[m] = q;
      lane_valid[m] = (N_W'(q) < n_r) && (E_W'(deinterleaved) >= lo_bound_r) &&
          (E_W'(deinterleaved) < hi_bound_r) && (E_W'(q) >= low_range_r);
    end
  end

  // RELIABILITY WALK, STAGE B
  // The ranks left below each bound are counted down rather than the ranks counted up. A lane then compares its
  // prefix count of at most seven with a register and not with an N_W-bit running sum.
  logic                             lane_step_r;
  logic [LANES_Q-1:0][     Q_W-1:0] lane_q_r;
  logic [LANES_Q-1:0]               lane_valid_r;
  logic [    N_W-1:0]               chosen_left_r;  // K + n_PC - ranks, floored at zero
  logic [    N_W-1:0]               info_left_r;  // K + n_PC^wm - ranks, floored at zero
  logic [    N_W-1:0]               weight_left_r;  // K - ranks, floored at zero
  logic                             walk_full;
  logic [LANES_Q-1:0][ LANES_W-1:0] prefix;
  logic [LANES_W-1:0]               lane_count;
  logic [LANES_Q-1:0]               lane_info;
  logic [LANES_Q-1:0]               lane_pc;
  logic [LANES_Q-1:0]               lane_candidate;
  logic [LANES_Q-1:0][WEIGHT_W-1:0] lane_weight;

  assign walk_full = (chosen_left_r == '0);

  always_comb begin
    logic [LANES_W-1:0] running;
    running = '0;
    for (int m = 0; m < LANES_Q; m++) begin
      prefix[m] = running;
      running   = running + LANES_W'(lane_valid_r[m]);
    end
    lane_count = running;
  end

  always_comb begin
    for (int m = 0; m < LANES_Q; m++) begin
      logic chosen;
      chosen = lane_step_r && lane_valid_r[m] && (N_W'(prefix[m]) < chosen_left_r);
      lane_pc[m] = chosen && (N_W'(prefix[m]) >= info_left_r);
      lane_info[m] = chosen && !lane_pc[m];
      lane_candidate[m] = chosen && pc_wm_r && (N_W'(prefix[m]) < weight_left_r);
      lane_weight[m] = ones(lane_q_r[m]);
    end
  end

  // Minimum row weight among the most reliable K, the first found on a tie, one stage after the ranks
  logic [ LANES_Q-1:0]               candidate_r;
  logic [ LANES_Q-1:0][     Q_W-1:0] candidate_q_r;
  logic [ LANES_Q-1:0][WEIGHT_W-1:0] candidate_weight_r;
  logic [WEIGHT_W-1:0]               best_weight_r;
  logic [     Q_W-1:0]               best_q_r;
  logic                              best_found_r;
  logic                              lane_best_found;
  logic [WEIGHT_W-1:0]               lane_best_weight;
  logic [     Q_W-1:0]               lane_best_q;

  always_comb begin
    logic [LANES_Q-1:0]               found;
    logic [LANES_Q-1:0][WEIGHT_W-1:0] weight;
    logic [LANES_Q-1:0][     Q_W-1:0] index;
    for (int m = 0; m < LANES_Q; m++) begin
      found[m]  = candidate_r[m];
      weight[m] = candidate_weight_r[m];
      index[m]  = candidate_q_r[m];
    end
    for (int span = 1; span < LANES_Q; span = span * 2) begin
      for (int m = 0; m < LANES_Q; m = m + 2 * span) begin
        if (found[m+span] && (!found[m] || weight[m+span] < weight[m])) begin
          found[m]  = 1'b1;
          weight[m] = weight[m+span];
          index[m]  = index[m+span];
        end
      end
    end
    lane_best_found  = found[0];
    lane_best_weight = weight[0];
    lane_best_q      = index[0];
  end

  // CRC INTERLEAVER COMPACTION
  logic [CRC_STEP_W-1:0]          crc_step_r;
  logic                           crc_issue;
  logic                           crc_last;
  logic [   LANES_Q-1:0][K_W-1:0] crc_value;
  logic [   LANES_Q-1:0]          crc_keep;
  logic [         K_W:0]          crc_drop;  // 164 - K

  assign crc_issue = (state_r == ST_WALK) && crc_il_r && (crc_step_r <= CRC_STEP_W'(CRC_STEPS - 1));
  assign crc_last  = (crc_step_r >= CRC_STEP_W'(CRC_STEPS - 1));
  assign crc_drop  = (K_W + 1)'(CRC_IL_LEN) - (K_W + 1)'(k_r);

  always_comb begin
    for (int m = 0; m < LANES_Q; m++) begin
      logic [CRC_IL_W-1:0] index;
      logic [CRC_IL_W-1:0] entry;
      index = CRC_IL_W'(LANES_Q * crc_step_r + m);
      entry = CRC_IL_TABLE[index];
      crc_keep[m] = crc_issue && (index < CRC_IL_W'(CRC_IL_LEN)) && ({1'b0, entry} >= crc_drop);
      crc_value[m] = K_W'({1'b0, entry} - crc_drop);
    end
  end

  logic [LANES_Q-1:0]          crc_keep_r;
  logic [LANES_Q-1:0][K_W-1:0] crc_value_r;
  logic [    K_W-1:0]          crc_count_r;
  logic [LANES_Q-1:0][K_W-1:0] crc_pos;

  always_comb begin
    logic [K_W-1:0] running;
    running = crc_count_r;
    for (int m = 0; m < LANES_Q; m++) begin
      crc_pos[m] = running;
      running = running + K_W'(crc_keep_r[m]);
    end
  end

  // TABLE BUFFER
  logic         [1:0]              table_wr_en;
  logic         [1:0][TABLE_W-1:0] table_wr_data;
  logic         [1:0][TABLE_W-1:0] table_words;
  logic         [0:0][TABLE_W-1:0] table_rd_data;
  live_tables_t                    spare;
  live_tables_t                    spare_nxt;
  logic                            spare_sel;

  assign spare_sel = !cur_sel_r;
  assign spare = live_tables_t'(table_words[spare_sel]);

  logic [     N_LIVE-1:0]          info_clear;
  logic [     N_LIVE-1:0]          pc_set;
  logic [     N_LIVE-1:0]          fixed_frozen;
  logic [     N_LIVE-1:0]          fixed_pc;
  logic [LEAVES_LIVE-1:0][    1:0] fixed_class;
  logic [     K_LIVE-1:0][K_W-1:0] walk_crc_idx;

  // The position is decoded from its flops alone and the late lane choice enters at the last gate.
  always_comb begin
    info_clear = '0;
    pc_set = '0;
    for (int m = 0; m < LANES_Q; m++) begin
      logic [N_LIVE-1:0] position;
      position = N_LIVE'(1) << lane_q_r[m];
      info_clear = info_clear | (position & {N_LIVE{lane_info[m]}});
      pc_set = pc_set | (position & {N_LIVE{lane_pc[m]}});
    end
  end

  always_comb begin
    walk_crc_idx = spare.crc_idx;
    for (int j = 0; j < K_LIVE; j++) begin
      for (int m = 0; m < LANES_Q; m++) begin
        if (crc_keep_r[m] && crc_pos[m] == K_W'(j)) walk_crc_idx[j] = crc_value_r[m];
      end
    end
  end

  // The row-weight PC bit was taken as information during the walk.
  always_comb begin
    fixed_frozen = spare.frozen;
    fixed_pc = spare.pc;
    if (best_found_r) begin
      fixed_frozen[best_q_r] = 1'b1;
      fixed_pc[best_q_r] = 1'b1;
    end
    for (int q = 0; q < LEAVES_LIVE; q++) begin
      fixed_class[q] = LEAF_MIXED;
      if (fixed_frozen[LEAF_BITS*q+:LEAF_BITS] == '1) fixed_class[q] = LEAF_FROZEN;
      if (fixed_frozen[LEAF_BITS*q+:LEAF_BITS] == '0) fixed_class[q] = LEAF_INFO;
    end
  end

  always_comb begin
    spare_nxt = spare;
    spare_nxt.frozen = spare.frozen & ~info_clear;
    spare_nxt.pc = spare.pc | pc_set;
    spare_nxt.crc_idx = walk_crc_idx;
    if (state_r == ST_SETUP) begin
      spare_nxt.frozen = '1;
      spare_nxt.pc = '0;
      spare_nxt.leaf_class = '0;
      spare_nxt.crc_idx = CRC_IDENTITY[K_LIVE-1:0];
    end
    if (state_r == ST_FINISH) begin
      spare_nxt.frozen = fixed_frozen;
      spare_nxt.pc = fixed_pc;
      spare_nxt.leaf_class = fixed_class;
    end
  end

  always_comb begin
    table_wr_en = '0;
    table_wr_en[spare_sel] = (state_r != ST_IDLE);
    table_wr_data = '0;
    table_wr_data[spare_sel] = TABLE_W'(spare_nxt);
  end

  kal_regarray #(
      .WIDTH     (TABLE_W),
      .DEPTH     (2),
      .READ_PORTS(1)
  ) u_tables (
      .clk      (clk),
      .rst_n    (rst_n),
      .i_wr_en  (table_wr_en),
      .i_wr_data(table_wr_data),
      .i_rd_addr(cur_sel_r),
      .o_rd_data(table_rd_data),
      .o_words  (table_words)
  );

  always_comb begin
    live_tables_t current;
    current                              = live_tables_t'(table_rd_data[0]);
    o_tables                             = TABLES_ABOVE_LIVE;
    o_tables.frozen[N_LIVE-1:0]          = current.frozen;
    o_tables.pc[N_LIVE-1:0]              = current.pc;
    o_tables.leaf_class[LEAVES_LIVE-1:0] = current.leaf_class;
    o_tables.crc_idx[K_LIVE-1:0]         = current.crc_idx;
  end

  // CONTROL
  state_e           state_nxt;
  logic             accept;
  logic             setup;
  logic             walk_done;
  logic             better;
  logic   [K_W-1:0] crc_kept;

  assign accept    = (state_r == ST_IDLE) && build;
  assign setup     = (state_r == ST_SETUP);
  assign walk_done = walk_issue && (walk_last || walk_full) && (crc_last || !crc_il_r);
  assign better    = lane_best_found && (!best_found_r || lane_best_weight < best_weight_r);
  assign crc_kept  = K_W'($countones(crc_keep_r));

  always_comb begin
    state_nxt = state_r;
    if (accept) state_nxt = ST_SETUP;
    if (setup) state_nxt = ST_WALK;
    if (walk_done) state_nxt = ST_DRAIN;
    if (state_r == ST_DRAIN) state_nxt = ST_DRAIN2;
    if (state_r == ST_DRAIN2) state_nxt = ST_FINISH;
    if (state_r == ST_FINISH) state_nxt = ST_IDLE;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_r <= ST_IDLE;
      k_r <= '0;
      e_r <= '0;
      log2_n_r <= LOG_N_W'(LOG_N_MIN);
      n_pc_r <= '0;
      pc_wm_r <= 1'b0;
      crc_il_r <= 1'b0;
      n_r <= '0;
      lo_bound_r <= '0;
      hi_bound_r <= '0;
      low_range_r <= '0;
      block_shift_r <= '0;
      cur_sel_r <= 1'b0;
      built_r <= 1'b0;
      step_r <= '0;
      lane_step_r <= 1'b0;
      lane_q_r <= '0;
      lane_valid_r <= '0;
      chosen_left_r <= '0;
      info_left_r <= '0;
      weight_left_r <= '0;
      best_weight_r <= '0;
      candidate_r <= '0;
      candidate_q_r <= '0;
      candidate_weight_r <= '0;
      best_q_r <= '0;
      best_found_r <= 1'b0;
      crc_step_r <= '0;
      crc_keep_r <= '0;
      crc_value_r <= '0;
      crc_count_r <= '0;
    end else begin
      state_r <= state_nxt;

      // parameters
      k_r <= accept ? build_k : k_r;
      e_r <= accept ? build_e : e_r;
      log2_n_r <= accept ? build_log2_n : log2_n_r;
      n_pc_r <= accept ? build_n_pc : n_pc_r;
      pc_wm_r <= accept ? build_n_pc_wm && (build_n_pc != '0) : pc_wm_r;
      crc_il_r <= accept ? build_crc_il : crc_il_r;
      n_r <= setup ? N_W'(n_wide) : n_r;
      block_shift_r <= setup ? 3'(log2_n_r - LOG_N_W'(LOG_N_MIN)) : block_shift_r;
      lo_bound_r <= !setup ? lo_bound_r : (rm_mode == RM_PUNCTURE) ? E_W'(n_wide - e_wide) : '0;
      hi_bound_r <= !setup ? hi_bound_r : (rm_mode == RM_SHORTEN) ? e_r : E_W'(n_wide);
      low_range_r <= !setup ? low_range_r : (rm_mode == RM_PUNCTURE) ? low_range : '0;

      // double buffer
      cur_sel_r <= swap ? !cur_sel_r : cur_sel_r;
      built_r <= (state_r == ST_FINISH) || (built_r && !swap && !accept);

      // reliability walk
      step_r <= setup ? '0 : walk_issue ? step_r + STEP_W'(1) : step_r;
      lane_step_r <= walk_issue && !walk_full;
      lane_q_r <= lane_q;
      lane_valid_r <= lane_valid;
      chosen_left_r <= setup ? k_r + N_W'(n_pc_r) : lane_step_r ? count_down(chosen_left_r, lane_count) : chosen_left_r;
      info_left_r <= setup ? k_r + N_W'(pc_wm_r) : lane_step_r ? count_down(info_left_r, lane_count) : info_left_r;
      weight_left_r <= setup ? k_r : lane_step_r ? count_down(weight_left_r, lane_count) : weight_left_r;
      candidate_r <= lane_candidate;
      candidate_q_r <= lane_q_r;
      candidate_weight_r <= lane_weight;
      best_found_r <= !setup && (best_found_r || better);
      best_weight_r <= better ? lane_best_weight : best_weight_r;
      best_q_r <= better ? lane_best_q : best_q_r;

      // CRC interleaver
      crc_step_r <= setup ? '0 : !walk_issue ? crc_step_r :
          (crc_issue && !crc_last) ? crc_step_r + CRC_STEP_W'(1) : CRC_STEP_W'(CRC_STEPS);
      crc_keep_r <= crc_keep;
      crc_value_r <= crc_value;
      crc_count_r <= setup ? '0 : crc_count_r + crc_kept;
    end
  end

  assign o_busy  = (state_r != ST_IDLE);
  assign o_built = built_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (LOG_N_MAX >= LOG_N_MIN && LOG_N_MAX <= LOG_N_MAX_UL)
    else $fatal(1, "kal_cons: LOG_N_MAX out of range");
  end

  assert property (@(posedge clk) disable iff (!rst_n) !(i_srch_build && i_enc_build));
  assert property (@(posedge clk) disable iff (!rst_n) !(i_srch_swap && i_enc_swap));
  assert property (@(posedge clk) disable iff (!rst_n) build |-> !o_busy);
  assert property (@(posedge clk) disable iff (!rst_n) swap |-> !o_busy);
  assert property (@(posedge clk) disable iff (!rst_n)
      build |-> build_log2_n >= LOG_N_W'(LOG_N_MIN) && build_log2_n <= LOG_N_W'(LOG_N_MAX));
  assert property (@(posedge clk) disable iff (!rst_n)
      build |-> 32'(build_k) + 32'(build_n_pc) <= 32'(1) << build_log2_n);
  assert property (@(posedge clk) disable iff (!rst_n) build && build_crc_il |-> build_k <= N_W'(K_MAX_DL));
  assert property (@(posedge clk) disable iff (!rst_n) build |-> build_n_pc == 2'd0 || build_n_pc == 2'd3);
  assert property (@(posedge clk) disable iff (!rst_n) state_r == ST_FINISH |-> chosen_left_r == '0);
`endif

endmodule
