// Proof harness of kal_list at N = 32 and four paths.
module kal_list_formal
  import kal_pkg::*;
(
    input logic                                clk,
    input logic                                i_op_wr,
    input logic [  STAGE_W-1:0]                i_op_wr_stage,
    input logic                                i_beta_rd,
    input logic [  STAGE_W-1:0]                i_beta_stage,
    input logic [  CHUNK_W-1:0]                i_beta_chunk,
    input logic                                i_leaf_valid,
    input logic [LEAF_BITS-1:0]                i_leaf_frozen_bits,
    input logic [    L_MAX-1:0][     PM_W-1:0] i_frozen_metric,
    input logic [    L_MAX-1:0]                i_surv_valid,
    input logic [    L_MAX-1:0][   PATH_W-1:0] i_surv_parent,
    input logic [    L_MAX-1:0][PATTERN_W-1:0] i_surv_pattern,
    input logic [    L_MAX-1:0][     PM_W-1:0] i_surv_metric
);

  localparam int unsigned L = 4;
  localparam int unsigned LOG_N = 5;
  localparam int unsigned LEAVES = 1 << (LOG_N - 2);
  localparam int unsigned STAGE_TOP = LOG_N - 1;
  localparam int unsigned STAGES = STAGE_TOP - STAGE_LEAF + 1;
  localparam int unsigned K_LIVE = 1 << LOG_N;
  localparam int unsigned SEQ_W = 5;
  localparam int unsigned TAG_W = SEQ_W + PATH_W;

  // RESET AND INIT
  logic [5:0] step_r = '0;
  logic       rst_n;
  logic       init;

  always_ff @(posedge clk) begin
    if (step_r != '1) step_r <= step_r + 6'd1;
  end

  assign rst_n = (step_r != '0);
  assign init  = (step_r == 6'd1);

  // LEAF SEQUENCE
  logic [3:0] leaf_r;
  logic [2:0] since_update_r;  // cycles since the last survivor update or init
  logic       leaf_frozen;
  logic [3:0] leaf_store_stage;
  logic       leaf_last;

  assign leaf_frozen = (i_leaf_frozen_bits == 4'hF);
  assign leaf_last   = (leaf_r == 4'(LEAVES - 1));

  always_comb begin
    leaf_store_stage = 4'd2;
    if (leaf_r[0]) leaf_store_stage = 4'd3;
    if (leaf_r[1:0] == 2'b11) leaf_store_stage = 4'd4;
    if (leaf_r[2:0] == 3'b111) leaf_store_stage = 4'd0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || init) begin
      leaf_r         <= '0;
      since_update_r <= '0;
    end else begin
      if (i_leaf_valid) leaf_r <= leaf_r + 4'd1;
      if (i_leaf_valid && !leaf_frozen) since_update_r <= '0;
      else if (since_update_r != '1) since_update_r <= since_update_r + 3'd1;
    end
  end

  // DEVICE UNDER TEST
  core_att_t                                               att;
  logic         [K_MAX_DL-1:0][       K_W-1:0]             crc_idx;
  logic         [   L_MAX-1:0][ROW_STAGES-1:0][PATH_W-1:0] ptr;
  logic         [   L_MAX-1:0][      PM_W-1:0]             pm;
  logic         [   L_MAX-1:0]                             active;
  logic         [   L_MAX-1:0][     LANES-1:0]             beta;
  logic                                                    status_valid;
  logic                                                    all_failed;
  logic                                                    gate_exceeded;
  logic                                                    final_valid;
  core_result_t                                            final_result;
  logic                                                    trace_valid;
  core_trace_t                                             trace;

  kal_list #(
      .L        (L),
      .LOG_N_MAX(LOG_N)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .i_init            (init),
      .i_att             (att),
      .i_crc_idx         (crc_idx),
      .i_op_wr           (i_op_wr),
      .i_op_wr_stage     (i_op_wr_stage),
      .i_beta_rd         (i_beta_rd),
      .i_beta_stage      (i_beta_stage),
      .i_beta_chunk      (i_beta_chunk),
      .o_beta            (beta),
      .i_leaf_valid      (i_leaf_valid),
      .i_leaf_frozen     (leaf_frozen),
      .i_leaf_idx        (7'(leaf_r)),
      .i_leaf_frozen_bits(i_leaf_frozen_bits),
      .i_leaf_store_stage(leaf_store_stage),
      .i_leaf_last       (leaf_last),
      .i_frozen_metric   (i_frozen_metric),
      .i_surv_valid      (i_surv_valid),
      .i_surv_parent     (i_surv_parent),
      .i_surv_pattern    (i_surv_pattern),
      .i_surv_metric     (i_surv_metric),
      .o_ptr             (ptr),
      .o_pm              (pm),
      .o_active          (active),
      .o_status_valid    (status_valid),
      .o_all_failed      (all_failed),
      .o_gate_exceeded   (gate_exceeded),
      .o_final_valid     (final_valid),
      .o_final           (final_result),
      .o_trace_valid     (trace_valid),
      .o_trace           (trace)
  );

  // ENVIRONMENT
  // The attempt parameters and the key of the chain indices are free constants, held by
  // registers without a reset. The chain index of information bit j is j XOR the key, a
  // permutation of 0 to 31.
  core_mode_e                               mode_r;
  logic       [        K_W-1:0]             a_r;
  logic       [        K_W-1:0]             k_r;
  logic       [LIST_LOG2_W-1:0]             list_log2_r;
  logic       [   RNTI_MAX-1:0]             rnti_valid_r;
  logic       [   RNTI_MAX-1:0][RNTI_W-1:0] rnti_r;
  logic       [      ABS_W-1:0]             gate_r;
  logic       [            4:0]             key_r;
  logic       [            2:0]             active_count;
  logic       [            2:0]             info_count;
  logic       [            2:0]             list_size;
  logic       [            6:0]             extensions;
  logic       [            2:0]             survivor_count;

  always_ff @(posedge clk) begin
    mode_r       <= mode_r;
    a_r          <= a_r;
    k_r          <= k_r;
    list_log2_r  <= list_log2_r;
    rnti_valid_r <= rnti_valid_r;
    rnti_r       <= rnti_r;
    gate_r       <= gate_r;
    key_r        <= key_r;
  end

  always_comb begin
    att            = '0;
    att.mode       = mode_r;
    att.log2_n     = LOG_N_W'(LOG_N);
    att.a          = a_r;
    att.k          = k_r;
    att.list_log2  = list_log2_r;
    att.rnti_valid = rnti_valid_r;
    att.rnti       = rnti_r;
    att.gate       = gate_r;
    for (int j = 0; j < K_MAX_DL; j++) crc_idx[j] = K_W'(j) ^ {3'd0, key_r};
  end

  always_comb begin
    active_count = '0;
    info_count   = '0;
    for (int l = 0; l < L; l++) active_count += 3'(active[l]);
    for (int i = 0; i < LEAF_BITS; i++) info_count += 3'(!i_leaf_frozen_bits[i]);
    list_size      = (att.list_log2 == 2'd1) ? 3'd2 : 3'd4;
    extensions     = 7'(active_count) << info_count;
    survivor_count = (extensions < 7'(list_size)) ? 3'(extensions) : list_size;
  end

  always_comb begin
    assume (mode_r != 2'd3);
    assume (list_log2_r == 2'd1 || list_log2_r == 2'd2);
    assume (k_r <= 8'(K_LIVE) && a_r <= k_r);

    // Leaves in order, one attempt, non-frozen leaves spaced as the schedule spaces them
    if (!rst_n || init || leaf_r == 4'(LEAVES)) assume (!i_leaf_valid);
    if (i_leaf_valid && !leaf_frozen) assume (since_update_r >= 3'd2 && !i_op_wr);
    if (i_op_wr) assume (i_op_wr_stage >= 4'd2 && i_op_wr_stage <= 4'(STAGE_TOP));
    if (i_beta_rd) assume (i_beta_stage >= 4'd2 && i_beta_stage <= 4'(STAGE_TOP));

`ifdef KAL_LIST_METRICS
    // Frozen leaf: pattern-0 metrics of the active paths
    for (int l = 0; l < L; l++) begin
      if (i_leaf_valid && leaf_frozen && active[l]) begin
        assume (i_frozen_metric[l] >= pm[l] && 13'(i_frozen_metric[l]) <= 13'(pm[l]) + 13'd508);
      end
    end
`endif

    // Survivors as a correct sorter delivers them: the first min(L, extensions) ranks, distinct
    // valid extensions of active parents. The metric task adds the metric bounds and the
    // ascending key order, which the structural properties do not depend on.
    if (i_leaf_valid && !leaf_frozen) begin
      for (int r = 0; r < L_MAX; r++) begin
        assume (i_surv_valid[r] == (3'(r) < survivor_count));
        if (3'(r) < survivor_count) begin
          assume (i_surv_parent[r] < 3'(L) && active[i_surv_parent[r][1:0]]);
          for (int i = 0; i < LEAF_BITS; i++) begin
            if (i_leaf_frozen_bits[i]) assume (!i_surv_pattern[r][LEAF_BITS-1-i]);
          end
`ifdef KAL_LIST_METRICS
          assume (i_surv_metric[r] >= pm[i_surv_parent[r][1:0]]);
          assume (13'(i_surv_metric[r]) <= 13'(pm[i_surv_parent[r][1:0]]) + 13'd508);
          if (r > 0) begin
            assume ({i_surv_metric[r-1], i_surv_parent[r-1], i_surv_pattern[r-1]} <
                    {i_surv_metric[r], i_surv_parent[r], i_surv_pattern[r]});
          end
`endif
          for (int q = 0; q < r; q++) begin
            assume ({i_surv_parent[q], i_surv_pattern[q]} != {i_surv_parent[r], i_surv_pattern[r]});
          end
        end
      end
    end
  end

  // GHOST STATE
  // Expected active count after each leaf, and a tag per row and stage that names the write
  // it holds. A path's expected tag comes from its own writes and from its parent.
  logic [       2:0]                        expect_count_r;
  logic                                     leaf_done_r;
  logic [STAGES-1:0]                        written_r;
  logic [STAGES-1:0][ SEQ_W-1:0]            seq_r;
  logic [     L-1:0][STAGES-1:0][TAG_W-1:0] row_tag_r;
  logic [     L-1:0][STAGES-1:0][TAG_W-1:0] expect_tag_r;
  logic [     L-1:0][STAGES-1:0][TAG_W-1:0] expect_tag;
  logic [STAGES-1:0]                        stage_write;

  always_comb begin
    for (int t = 0; t < STAGES; t++) begin
      stage_write[t] = (i_op_wr && i_op_wr_stage == 4'(t + STAGE_LEAF)) ||
                       (i_leaf_valid && leaf_store_stage == 4'(t + STAGE_LEAF));
    end
    expect_tag = expect_tag_r;
    if (i_leaf_valid) begin
      for (int r = 0; r < L; r++) expect_tag[r] = expect_tag_r[leaf_frozen?2'(r) : i_surv_parent[r][1:0]];
    end
    for (int t = 0; t < STAGES; t++) begin
      if (stage_write[t]) begin
        for (int r = 0; r < L; r++) expect_tag[r][t] = {seq_r[t] + SEQ_W'(1), PATH_W'(r)};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || init) begin
      expect_count_r <= 3'd1;
      leaf_done_r    <= 1'b0;
      written_r      <= '0;
      seq_r          <= '0;
      row_tag_r      <= '0;
      expect_tag_r   <= '0;
    end else begin
      leaf_done_r <= i_leaf_valid;
      if (i_leaf_valid) expect_count_r <= leaf_frozen ? active_count : survivor_count;
      for (int t = 0; t < STAGES; t++) begin
        if (stage_write[t]) begin
          written_r[t] <= 1'b1;
          seq_r[t]     <= seq_r[t] + SEQ_W'(1);
          for (int r = 0; r < L; r++) row_tag_r[r][t] <= {seq_r[t] + SEQ_W'(1), PATH_W'(r)};
        end
      end
      expect_tag_r <= expect_tag;
    end
  end

  // PROPERTIES
  logic [2:0] count_now;
  logic       distinct;
  logic       pointers_live;
  logic       undecided_zero;
  logic       lookahead_aligned;
  logic       min_zero;

  always_comb begin
    count_now = '0;
    for (int l = 0; l < L; l++) count_now += 3'(active[l]);

    distinct = 1'b1;
    for (int i = 0; i < L; i++) begin
      for (int j = i + 1; j < L; j++) begin
        if (active[i] && active[j] && dut.decided[i] == dut.decided[j]) distinct = 1'b0;
      end
    end

    pointers_live = 1'b1;
    for (int l = 0; l < L; l++) begin
      for (int t = 0; t < STAGES; t++) begin
        if (active[l] && written_r[t] && row_tag_r[ptr[l][t][1:0]][t] != expect_tag_r[l][t]) pointers_live = 1'b0;
        if (active[l] && ptr[l][t] >= 3'(L)) pointers_live = 1'b0;
      end
    end

    // Chain positions of bits not decided yet are 0 on every active path
    undecided_zero = 1'b1;
    for (int l = 0; l < L; l++) begin
      for (int j = 0; j < K_LIVE; j++) begin
        if (active[l] && 8'(j) >= dut.u_crc.info_count_r && dut.decided[l][crc_idx[j][4:0]]) undecided_zero = 1'b0;
      end
    end

    // The slot lookahead holds the chain indices that follow the information bit count
    lookahead_aligned = 1'b1;
    for (int s = 0; s < LEAF_BITS; s++) begin
      if (since_update_r >= 3'd1 && dut.u_crc.fetch_pos_r[s] != crc_idx[int'(dut.u_crc.info_count_r)+s]) begin
        lookahead_aligned = 1'b0;
      end
      if (since_update_r >= 3'd2 && dut.u_crc.slot_pos_r[s] != crc_idx[int'(dut.u_crc.info_count_r)+s]) begin
        lookahead_aligned = 1'b0;
      end
    end

    min_zero = 1'b0;
    for (int l = 0; l < L; l++) begin
      if (active[l] && pm[l] == '0) min_zero = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (step_r > 6'd1) begin
      // Exactly min(L, valid extensions) paths, a thermometer from path 0
      assert (count_now == expect_count_r);
      assert ((active & (active + 8'd1)) == '0 && active[0] && active[L_MAX-1:L] == '0);

      // Distinct decided-bit vectors of the active paths
      assert (distinct);

      // Every pointer of an active path holds an ancestor's write at that stage
      assert (pointers_live);

      // Helper invariants that make the properties above inductive
      assert (leaf_r <= 4'(LEAVES));
      assert (dut.u_crc.info_count_r <= {2'd0, leaf_r, 2'd0});
      assert (undecided_zero);
      assert (lookahead_aligned);

      // Reachability of a full attempt with a full list and two survivor updates
      cover (leaf_r == 4'(LEAVES) && count_now == 3'(L) && dut.u_crc.info_count_r >= 8'd6);
`ifdef KAL_LIST_METRICS

      // Normalized metrics reach 0 after every leaf
      if (leaf_done_r) assert (min_zero);
`endif
    end
  end

endmodule
