// List manager of the SCL decoder core: metrics, pointers, survivors and the winner.
module kal_list
  import kal_pkg::*;
#(
    parameter int unsigned L         = L_MAX,
    parameter int unsigned LOG_N_MAX = LOG_N_MAX_DL
) (
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    input  logic                                                      i_init,
    input  core_att_t                                                 i_att,
    input  logic         [  K_MAX_DL-1:0][       K_W-1:0]             i_crc_idx,
    input  logic                                                      i_op_wr,
    input  logic         [   STAGE_W-1:0]                             i_op_wr_stage,
    input  logic                                                      i_beta_rd,
    input  logic         [   STAGE_W-1:0]                             i_beta_stage,
    input  logic         [   CHUNK_W-1:0]                             i_beta_chunk,
    output logic         [     L_MAX-1:0][     LANES-1:0]             o_beta,
    input  logic                                                      i_leaf_valid,
    input  logic                                                      i_leaf_frozen,
    input  logic         [LEAF_IDX_W-1:0]                             i_leaf_idx,
    input  logic         [ LEAF_BITS-1:0]                             i_leaf_frozen_bits,
    input  logic         [   STAGE_W-1:0]                             i_leaf_store_stage,
    input  logic                                                      i_leaf_last,
    input  logic         [     L_MAX-1:0][      PM_W-1:0]             i_frozen_metric,
    input  logic         [     L_MAX-1:0]                             i_surv_valid,
    input  logic         [     L_MAX-1:0][    PATH_W-1:0]             i_surv_parent,
    input  logic         [     L_MAX-1:0][ PATTERN_W-1:0]             i_surv_pattern,
    input  logic         [     L_MAX-1:0][      PM_W-1:0]             i_surv_metric,
    output logic         [     L_MAX-1:0][ROW_STAGES-1:0][PATH_W-1:0] o_ptr,
    output logic         [     L_MAX-1:0][      PM_W-1:0]             o_pm,
    output logic         [     L_MAX-1:0]                             o_active,
    output logic                                                      o_status_valid,
    output logic                                                      o_all_failed,
    output logic                                                      o_gate_exceeded,
    output core_stop_t                                                o_stop,
    output logic                                                      o_final_valid,
    output core_result_t                                              o_final,
    output logic                                                      o_trace_valid,
    output core_trace_t                                               o_trace
);

  localparam int unsigned STAGE_TOP = LOG_N_MAX - 1;
  localparam int unsigned K_LIVE = (K_MAX_DL < (1 << LOG_N_MAX)) ? K_MAX_DL : (1 << LOG_N_MAX);
  localparam int unsigned COUNT_W = PATH_W + 1;

  typedef logic [ROW_STAGES-1:0][PATH_W-1:0] ptr_vec_t;

  // LIST STATE
  ptr_vec_t [   L_MAX-1:0]                ptr_r;
  ptr_vec_t [   L_MAX-1:0]                ptr_nxt;
  logic     [   L_MAX-1:0][     PM_W-1:0] pm_r;
  logic     [   L_MAX-1:0][     PM_W-1:0] pm_nxt;
  logic     [   L_MAX-1:0]                active_r;
  logic     [   L_MAX-1:0]                active_nxt;
  logic     [OFFSET_W-1:0]                offset_r;
  logic     [OFFSET_W-1:0]                offset_nxt;

  // LEAF INPUT SELECTION
  // A frozen leaf keeps the path order, so each path is its own parent with pattern 0.
  logic     [   L_MAX-1:0][   PATH_W-1:0] leaf_parent;
  logic     [   L_MAX-1:0][PATTERN_W-1:0] leaf_pattern;
  ptr_vec_t [   L_MAX-1:0]                leaf_ptr;
  logic                                   leaf_update;  // non-frozen leaf

  assign leaf_update = i_leaf_valid && !i_leaf_frozen;

  always_comb begin
    for (int r = 0; r < L_MAX; r++) begin
      leaf_parent[r]  = i_leaf_frozen ? PATH_W'(r) : i_surv_parent[r];
      leaf_pattern[r] = i_leaf_frozen ? '0 : i_surv_pattern[r];
      leaf_ptr[r]     = ptr_r[leaf_parent[r]];
    end
  end

  // INFORMATION SLOTS
  // Slot s is the s-th unfrozen u bit of the leaf in decoding order.
  logic [LEAF_BITS-1:0]                info_valid;
  logic [    L_MAX-1:0][LEAF_BITS-1:0] info_bit;
  logic [LEAF_BITS-1:0][LEAF_BITS-1:0] slot_u;  // one-hot u position of slot s
  logic [          2:0]                info_count;

  always_comb begin
    slot_u     = '0;
    info_count = '0;
    for (int i = 0; i < LEAF_BITS; i++) begin
      if (!i_leaf_frozen_bits[i]) begin
        slot_u[info_count[1:0]][i] = 1'b1;
        info_count = info_count + 3'd1;
      end
    end
    for (int s = 0; s < LEAF_BITS; s++) info_valid[s] = leaf_update && (3'(s) < info_count);
    for (int r = 0; r < L_MAX; r++) begin
      for (int s = 0; s < LEAF_BITS; s++) begin
        info_bit[r][s] = 1'b0;
        for (int i = 0; i < LEAF_BITS; i++) begin
          if (slot_u[s][i] && leaf_pattern[r][LEAF_BITS-1-i]) info_bit[r][s] = 1'b1;
        end
      end
    end
  end

  // FROZEN LEAF MINIMUM
  // Pairwise compares in one level give a one-hot minimum. Every difference and every offset sum is formed beside
  // them, so the minimum only selects and is ORed into the next state last.
  logic [L_MAX-1:0]                      frozen_is_min;
  logic                                  frozen_none;  // no active path
  logic [L_MAX-1:0][L_MAX-1:0][PM_W-1:0] frozen_diff;  // metric r - metric i

  always_comb begin
    frozen_is_min = '0;
    for (int i = 0; i < L; i++) begin
      frozen_is_min[i] = active_r[i];
      for (int j = 0; j < L; j++) begin
        if (j < i && active_r[j] && i_frozen_metric[j] <= i_frozen_metric[i]) frozen_is_min[i] = 1'b0;
        if (j > i && active_r[j] && i_frozen_metric[j] < i_frozen_metric[i]) frozen_is_min[i] = 1'b0;
      end
    end
    frozen_none = (active_r[L-1:0] == '0);

    frozen_diff = '0;
    for (int r = 0; r < L; r++) begin
      for (int i = 0; i < L; i++) begin
        if (i != r) frozen_diff[r][i] = i_frozen_metric[r] - i_frozen_metric[i];
      end
    end
  end

  // OFFSET SUMS
  // A metric reaches only the low PM_W bits, so the upper bits take the carry through an increment of offset_r alone.
  localparam int unsigned HIGH_W = OFFSET_W - PM_W;

  logic [  HIGH_W-1:0]               offset_high;
  logic [  HIGH_W-1:0]               offset_high_inc;
  logic                              offset_high_full;
  logic [   L_MAX-1:0][OFFSET_W-1:0] frozen_offset;
  logic [    PM_W-1:0]               surv_min;
  logic [OFFSET_W-1:0]               surv_offset;

  assign offset_high      = offset_r[OFFSET_W-1:PM_W];
  assign offset_high_inc  = offset_high + HIGH_W'(1);
  assign offset_high_full = (offset_high == '1);

  // Offset plus one metric, saturated
  function automatic logic [OFFSET_W-1:0] offset_plus(input logic [PM_W-1:0] metric);
    logic [PM_W:0] low_sum;
    low_sum = {1'b0, offset_r[PM_W-1:0]} + {1'b0, metric};
    if (!low_sum[PM_W]) return {offset_high, low_sum[PM_W-1:0]};
    else if (offset_high_full) return '1;
    else return {offset_high_inc, low_sum[PM_W-1:0]};
  endfunction

  always_comb begin
    frozen_offset = '0;
    for (int i = 0; i < L; i++) frozen_offset[i] = offset_plus(i_frozen_metric[i]);
    surv_min    = i_surv_valid[0] ? i_surv_metric[0] : '0;
    surv_offset = offset_plus(surv_min);
  end

  // SURVIVOR APPLICATION
  // The frozen-leaf terms are gated by control alone, so the late one-hot minimum meets them in the final AND-OR.
  logic                                     frozen_update;
  logic [L_MAX-1:0][   L_MAX-1:0][PM_W-1:0] frozen_pm_term;
  logic [L_MAX-1:0][OFFSET_W-1:0]           frozen_offset_term;

  assign frozen_update = !i_init && i_leaf_valid && i_leaf_frozen;

  always_comb begin
    frozen_offset_term = '0;
    frozen_pm_term     = '0;
    for (int i = 0; i < L; i++) begin
      frozen_offset_term[i] = frozen_update ? frozen_offset[i] : '0;
      for (int r = 0; r < L; r++) frozen_pm_term[r][i] = (frozen_update && active_r[r]) ? frozen_diff[r][i] : '0;
    end
  end

  always_comb begin
    ptr_nxt    = ptr_r;
    pm_nxt     = pm_r;
    active_nxt = active_r;
    offset_nxt = offset_r;

    if (i_init) begin
      ptr_nxt       = '0;
      pm_nxt        = '0;
      active_nxt    = '0;
      active_nxt[0] = 1'b1;
      offset_nxt    = '0;
    end else begin
      if (i_leaf_valid) begin
        offset_nxt = i_leaf_frozen ? (frozen_none ? offset_r : '0) : surv_offset;  // frozen sum ORed in below
        for (int r = 0; r < L; r++) begin
          ptr_nxt[r] = leaf_ptr[r];
          if (i_leaf_store_stage >= STAGE_W'(STAGE_LEAF) && i_leaf_store_stage <= STAGE_W'(STAGE_TOP)) begin
            ptr_nxt[r][i_leaf_store_stage-STAGE_W'(STAGE_LEAF)] = PATH_W'(r);
          end
          if (i_leaf_frozen) begin
            pm_nxt[r] = '0;  // ORed in below
          end else begin
            active_nxt[r] = i_surv_valid[r];
            pm_nxt[r]     = i_surv_valid[r] ? i_surv_metric[r] - surv_min : '0;
          end
        end
      end

      // Tree writes
      if (i_op_wr && i_op_wr_stage >= STAGE_W'(STAGE_LEAF) && i_op_wr_stage <= STAGE_W'(STAGE_TOP)) begin
        for (int l = 0; l < L; l++) ptr_nxt[l][i_op_wr_stage-STAGE_W'(STAGE_LEAF)] = PATH_W'(l);
      end
    end

    // Frozen minimum
    for (int i = 0; i < L; i++) begin
      if (frozen_is_min[i]) begin
        offset_nxt |= frozen_offset_term[i];
        for (int r = 0; r < L; r++) pm_nxt[r] |= frozen_pm_term[r][i];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ptr_r    <= '0;
      pm_r     <= '0;
      active_r <= '0;
      offset_r <= '0;
    end else begin
      ptr_r    <= ptr_nxt;
      pm_r     <= pm_nxt;
      active_r <= active_nxt;
      offset_r <= offset_nxt;
    end
  end

  assign o_ptr    = ptr_r;
  assign o_pm     = pm_r;
  assign o_active = active_r;

  // PARTIAL SUMS AND DECIDED BITS
  logic [LEAF_BITS-1:0][     K_W-1:0] slot_pos;
  logic [    L_MAX-1:0][K_MAX_DL-1:0] decided;

  kal_psum #(
      .L        (L),
      .LOG_N_MAX(LOG_N_MAX)
  ) u_psum (
      .clk               (clk),
      .rst_n             (rst_n),
      .i_init            (i_init),
      .i_ptr             (ptr_r),
      .i_leaf_valid      (i_leaf_valid),
      .i_leaf_frozen     (i_leaf_frozen),
      .i_leaf_parent     (leaf_parent),
      .i_leaf_ptr        (leaf_ptr),
      .i_leaf_pattern    (leaf_pattern),
      .i_leaf_store_stage(i_leaf_store_stage),
      .i_info_valid      (info_valid),
      .i_info_bit        (info_bit),
      .i_info_pos        (slot_pos),
      .i_beta_rd         (i_beta_rd),
      .i_beta_stage      (i_beta_stage),
      .i_beta_chunk      (i_beta_chunk),
      .o_beta            (o_beta),
      .o_decided         (decided)
  );

  // CRC STATE
  logic                           crc_ready;
  logic [L_MAX-1:0]               failed;
  logic [L_MAX-1:0]               unmasked_ok;
  logic [L_MAX-1:0][RNTI_MAX-1:0] alive;

  kal_crc #(
      .L(L)
  ) u_crc (
      .clk          (clk),
      .rst_n        (rst_n),
      .i_init       (i_init),
      .i_mode       (i_att.mode),
      .i_a          (i_att.a),
      .i_rnti_valid (i_att.rnti_valid),
      .i_rnti       (i_att.rnti),
      .i_crc_idx    (i_crc_idx),
      .i_update     (leaf_update),
      .i_info_valid (info_valid),
      .i_parent     (leaf_parent),
      .i_info_bit   (info_bit),
      .o_ready      (crc_ready),
      .o_slot_pos   (slot_pos),
      .o_failed     (failed),
      .o_unmasked_ok(unmasked_ok),
      .o_alive      (alive)
  );

  // LEAF PIPELINE
  logic leaf_d1_r;
  logic last_d1_r;
  logic final_d2_r;

  always_ff @(posedge clk) begin
    if (!rst_n || i_init) begin
      leaf_d1_r      <= 1'b0;
      last_d1_r      <= 1'b0;
      o_status_valid <= 1'b0;
      final_d2_r     <= 1'b0;
      o_final_valid  <= 1'b0;
    end else begin
      leaf_d1_r      <= i_leaf_valid;
      last_d1_r      <= i_leaf_valid && i_leaf_last;
      o_status_valid <= leaf_d1_r;
      final_d2_r     <= last_d1_r;
      o_final_valid  <= final_d2_r;
    end
  end

  // TRACE
  logic [LEAF_IDX_W-1:0]                trace_leaf_r;
  logic                                 trace_frozen_r;
  logic [     L_MAX-1:0][   PATH_W-1:0] trace_parent_r;
  logic [     L_MAX-1:0][PATTERN_W-1:0] trace_pattern_r;

  always_ff @(posedge clk) begin
    if (i_leaf_valid) begin
      trace_leaf_r    <= i_leaf_idx;
      trace_frozen_r  <= i_leaf_frozen;
      trace_parent_r  <= leaf_parent;
      trace_pattern_r <= leaf_pattern;
    end
  end

  assign o_trace_valid = leaf_d1_r;

  always_comb begin
    o_trace        = '0;
    o_trace.leaf   = trace_leaf_r;
    o_trace.frozen = trace_frozen_r;
    o_trace.active = active_r;
    o_trace.pm     = pm_r;
    o_trace.offset = offset_r;
    o_trace.failed = failed;
    o_trace.alive  = alive;
    for (int r = 0; r < L; r++) begin
      o_trace.parent[r]  = trace_parent_r[r];
      o_trace.pattern[r] = trace_pattern_r[r];
    end
  end

  // STATUS
  // Absolute metrics are compared as PM against gate - OFFSET, which needs no 20-bit add per path.
  // A gate at the saturation value is never exceeded, because the absolute metric saturates there.
  logic             crc_mode;
  logic [L_MAX-1:0] unfailed;  // counts for early stop and gate
  logic [L_MAX-1:0] exceeded;
  logic [ABS_W-1:0] gate_margin;

  assign crc_mode    = (i_att.mode != CORE_NOCRC);
  assign gate_margin = i_att.gate - offset_r;

  always_comb begin
    for (int l = 0; l < L_MAX; l++) begin
      unfailed[l] = active_r[l] && !(crc_mode && failed[l]);
      exceeded[l] = (i_att.gate != ABS_W'(ABS_MAX)) && ((offset_r > i_att.gate) || (ABS_W'(pm_r[l]) > gate_margin));
    end
  end

  always_ff @(posedge clk) begin
    if (leaf_d1_r) begin
      o_all_failed    <= (unfailed == '0);
      o_gate_exceeded <= ((unfailed & ~exceeded) == '0);
    end
  end

  // PATH RANKING
  // Path i ranks ahead of path j on a smaller metric, or on an equal one with the lower index. Frozen leaves add each
  // path's own penalty after the last sort, so the list order is not the metric order here.
  logic [L_MAX-1:0][L_MAX-1:0] ahead;
  logic [L_MAX-1:0]            win_ok;  // active, unfailed, mask not empty
  logic [L_MAX-1:0]            best_unfailed;  // one-hot
  logic [L_MAX-1:0]            win_onehot;

  always_comb begin
    ahead = '0;
    for (int i = 0; i < L; i++) begin
      for (int j = i + 1; j < L; j++) begin
        ahead[i][j] = (pm_r[i] <= pm_r[j]);
        ahead[j][i] = !ahead[i][j];
      end
    end

    for (int l = 0; l < L_MAX; l++) begin
      win_ok[l] = active_r[l] && (!crc_mode || (!failed[l] && alive[l] != '0));
    end

    best_unfailed = '0;
    win_onehot    = '0;
    for (int i = 0; i < L; i++) begin
      best_unfailed[i] = unfailed[i];
      win_onehot[i]    = win_ok[i];
      for (int j = 0; j < L; j++) begin
        if (j != i && unfailed[j] && !ahead[i][j]) best_unfailed[i] = 1'b0;
        if (j != i && win_ok[j] && !ahead[i][j]) win_onehot[i] = 1'b0;
      end
    end
  end

  // STOP OUTCOME
  // Formed after every leaf beside the status, for an attempt that ends early on it.
  logic       [   L_MAX-1:0]               stop_select;  // best unfailed path, or path 0 when every path failed
  logic       [   L_MAX-1:0][   ABS_W-1:0] path_abs;
  logic       [   L_MAX-1:0][RNTI_MAX-1:0] stop_alive_term;
  logic       [   L_MAX-1:0][   ABS_W-1:0] stop_abs_term;
  logic       [   L_MAX-1:0][  PATH_W-1:0] stop_path_term;
  logic       [RNTI_MAX-1:0]               stop_alive;
  core_stop_t                              stop_nxt;

  always_comb begin
    stop_select     = (unfailed == '0) ? L_MAX'(1) : best_unfailed;
    path_abs        = '0;
    stop_alive_term = '0;
    stop_abs_term   = '0;
    stop_path_term  = '0;
    for (int l = 0; l < L; l++) begin
      path_abs[l] = ABS_W'(offset_plus(pm_r[l]));
      if (stop_select[l]) begin
        stop_alive_term[l] = (unfailed != '0) ? alive[l] : '0;
        stop_abs_term[l]   = path_abs[l];
        stop_path_term[l]  = PATH_W'(l);
      end
    end

    stop_alive = '0;
    stop_nxt   = '0;
    for (int l = 0; l < L; l++) begin
      stop_alive |= stop_alive_term[l];
      stop_nxt.abs_metric |= stop_abs_term[l];
      stop_nxt.path |= stop_path_term[l];
    end
    for (int r = RNTI_MAX - 1; r >= 0; r--) begin
      if (stop_alive[r]) stop_nxt.rnti_idx = RNTI_IDX_W'(r);
    end
    stop_nxt.multi = ((unfailed & (unfailed - L_MAX'(1))) != '0) || ((stop_alive & (stop_alive - RNTI_MAX'(1))) != '0);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) o_stop <= '0;
    else if (leaf_d1_r) o_stop <= stop_nxt;
  end

  // WINNER, FIRST STAGE
  // A shadow path must rank ahead of the winner, which the margin alone does not ensure at 0.
  logic [L_MAX-1:0] win_select;  // winner, or path 0 when nothing passed
  logic [L_MAX-1:0] ahead_of_win;
  logic [L_MAX-1:0] shadow_cand;

  always_comb begin
    win_select = (win_ok == '0) ? L_MAX'(1) : win_onehot;
    for (int l = 0; l < L_MAX; l++) begin
      ahead_of_win[l] = (ahead[l] & win_onehot) != '0;
      shadow_cand[l] = (i_att.mode == CORE_PDCCH) && active_r[l] && unmasked_ok[l] && alive[l] == '0 && ahead_of_win[l];
    end
  end

  logic                win_found_r;
  logic [  PATH_W-1:0] win_path_r;
  logic [    PM_W-1:0] win_pm_r;
  logic [RNTI_MAX-1:0] win_alive_r;
  logic [K_MAX_DL-1:0] win_decided_r;
  logic                win_multi_path_r;
  logic [   L_MAX-1:0] shadow_cand_r;

  always_ff @(posedge clk) begin
    if (last_d1_r) begin
      win_found_r      <= (win_ok != '0);
      win_multi_path_r <= (win_ok & (win_ok - L_MAX'(1))) != '0;
      shadow_cand_r    <= shadow_cand;
      win_path_r       <= '0;
      win_pm_r         <= '0;
      win_alive_r      <= '0;
      win_decided_r    <= '0;
      for (int l = 0; l < L; l++) begin
        if (win_select[l]) begin
          win_path_r    <= PATH_W'(l);
          win_pm_r      <= pm_r[l];
          win_alive_r   <= alive[l];
          win_decided_r <= decided[l];
        end
      end
    end
  end

  // ATTEMPT MASKS
  // A is constant for the attempt, so its masks are registered at the start, which keeps the port off the paths into
  // the final outcome.
  logic [ K_MAX_DL-1:0] compare_mask_r;
  logic [A_MAX_DCI-1:0] payload_mask_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      compare_mask_r <= '0;
      payload_mask_r <= '0;
    end else if (i_init) begin
      for (int k = 0; k < K_MAX_DL; k++) compare_mask_r[k] <= (k < K_LIVE) && (k < int'(i_att.a) + CRC_UNMASKED);
      for (int i = 0; i < A_MAX_DCI; i++) payload_mask_r[i] <= (i < int'(i_att.a));
    end
  end

  // WINNER, SECOND STAGE
  // The shadow compare skips the masked CRC bits, chain indices A + 8 and above. The metric condition reads pm_r,
  // which holds its last-leaf value here, and is no deeper than the absolute-metric add and gate compare beside it.
  logic         [     L_MAX-1:0] shadow_match;
  logic         [     L_MAX-1:0] shadow_gap_ok;  // PM_q + margin <= PM_w
  logic                          shadowed;
  logic         [       ABS_W:0] win_abs_sum;
  logic         [     ABS_W-1:0] win_abs;
  logic         [RNTI_IDX_W-1:0] win_rnti;
  logic                          win_saturated;  // every unfailed path saturated, order lost
  core_result_t                  final_nxt;

  always_comb begin
    for (int l = 0; l < L_MAX; l++) shadow_match[l] = ((decided[l] ^ win_decided_r) & compare_mask_r) == '0;
    for (int l = 0; l < L_MAX; l++) begin
      shadow_gap_ok[l] = (i_att.shadow_margin == '0) ||
          ({1'b0, pm_r[l]} + {1'b0, i_att.shadow_margin} <= {1'b0, win_pm_r});
    end
    shadowed      = (shadow_cand_r & shadow_match & shadow_gap_ok) != '0;

    win_abs_sum   = {1'b0, offset_r} + (ABS_W + 1)'(win_pm_r);
    win_abs       = win_abs_sum[ABS_W] ? '1 : win_abs_sum[ABS_W-1:0];
    win_saturated = (win_pm_r == PM_W'(PM_MAX));

    win_rnti      = '0;
    for (int r = RNTI_MAX - 1; r >= 0; r--) begin
      if (win_alive_r[r]) win_rnti = RNTI_IDX_W'(r);
    end

    final_nxt            = '0;
    final_nxt.path       = win_path_r;
    final_nxt.rnti_idx   = win_rnti;
    final_nxt.multi      = win_found_r && (win_multi_path_r || (win_alive_r & (win_alive_r - RNTI_MAX'(1))) != '0);
    final_nxt.shadowed   = win_found_r && shadowed;
    final_nxt.abs_metric = win_abs;
    final_nxt.payload    = win_decided_r[A_MAX_DCI-1:0] & payload_mask_r;
    if (!win_found_r || shadowed) begin
      final_nxt.status = ATT_NO_HIT;
    end else if (win_saturated || win_abs > i_att.gate) begin
      final_nxt.status = ATT_GATED;
    end else begin
      final_nxt.status = ATT_HIT;
    end
  end

  always_ff @(posedge clk) begin
    if (final_d2_r) o_final <= final_nxt;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [COUNT_W-1:0] active_count;
  logic [COUNT_W-1:0] list_size;
  logic [COUNT_W+LEAF_BITS-1:0] extensions;
  logic [COUNT_W-1:0] expected_count;

  always_comb begin
    active_count = '0;
    for (int l = 0; l < L_MAX; l++) active_count += COUNT_W'(active_r[l]);
    list_size  = (COUNT_W'(1) << i_att.list_log2) < COUNT_W'(L) ? (COUNT_W'(1) << i_att.list_log2) : COUNT_W'(L);
    extensions = (COUNT_W + LEAF_BITS)'(active_count) << info_count;
    if (i_leaf_frozen) expected_count = active_count;
    else if (extensions < (COUNT_W + LEAF_BITS)'(list_size)) expected_count = COUNT_W'(extensions);
    else expected_count = list_size;
  end

  // Invariant: exactly min(L, valid extensions) paths after a leaf
  assert property (@(posedge clk) disable iff (!rst_n) i_leaf_valid |=> active_count == $past(expected_count))
  else $error("active count differs from min(L, valid extensions)");

  // Invariant: distinct decided-bit vectors of the active paths
  for (genvar i = 0; i < L; i++) begin : g_check_distinct
    for (genvar j = i + 1; j < L; j++) begin : g_pair
      assert property (@(posedge clk) disable iff (!rst_n) active_r[i] && active_r[j] |-> decided[i] != decided[j])
      else $error("active paths %0d and %0d share their decided bits", i, j);
    end
  end

  // Invariant: every pointer of an active path holds an ancestor's write at that stage
  // Each write at a stage gets a fresh sequence tag. A path's expected tag is set by its own
  // write and inherited from the parent, independently of the pointer logic.
  localparam int unsigned SEQ_W = 6;
  localparam int unsigned TAG_W = SEQ_W + PATH_W;

  logic [ROW_STAGES-1:0]                            written_r;
  logic [ROW_STAGES-1:0][     SEQ_W-1:0]            seq_r;
  logic [     L_MAX-1:0][ROW_STAGES-1:0][TAG_W-1:0] row_tag_r;
  logic [     L_MAX-1:0][ROW_STAGES-1:0][TAG_W-1:0] expect_tag_r;

  always_ff @(posedge clk) begin
    if (!rst_n || i_init) begin
      written_r    <= '0;
      seq_r        <= '0;
      row_tag_r    <= '0;
      expect_tag_r <= '0;
    end else begin
      logic [L_MAX-1:0][ROW_STAGES-1:0][TAG_W-1:0] expect_tag;
      expect_tag = expect_tag_r;
      if (i_leaf_valid) begin
        for (int r = 0; r < L; r++) expect_tag[r] = expect_tag_r[leaf_parent[r]];
      end
      for (int t = STAGE_LEAF; t <= STAGE_TOP; t++) begin
        if ((i_op_wr && i_op_wr_stage == STAGE_W'(t)) || (i_leaf_valid && i_leaf_store_stage == STAGE_W'(t))) begin
          written_r[t-STAGE_LEAF] <= 1'b1;
          seq_r[t-STAGE_LEAF]     <= seq_r[t-STAGE_LEAF] + SEQ_W'(1);
          for (int r = 0; r < L; r++) begin
            row_tag_r[r][t-STAGE_LEAF] <= {seq_r[t-STAGE_LEAF] + SEQ_W'(1), PATH_W'(r)};
            expect_tag[r][t-STAGE_LEAF] = {seq_r[t-STAGE_LEAF] + SEQ_W'(1), PATH_W'(r)};
          end
        end
      end
      expect_tag_r <= expect_tag;
    end
  end

  for (genvar l = 0; l < L; l++) begin : g_check_ptr
    for (genvar t = STAGE_LEAF; t <= STAGE_TOP; t++) begin : g_stage
      assert property (@(posedge clk) disable iff (!rst_n)
        active_r[l] && written_r[t-STAGE_LEAF] |->
          row_tag_r[ptr_r[l][t-STAGE_LEAF]][t-STAGE_LEAF] == expect_tag_r[l][t-STAGE_LEAF])
      else $error("pointer of path %0d at stage %0d lost its ancestor's row", l, t);
    end
  end

  // Invariant: the active mask is a thermometer from path 0
  assert property (@(posedge clk) disable iff (!rst_n) (active_r & (active_r + L_MAX'(1))) == '0)
  else $error("active mask is not a thermometer");

  // Attempt sizes
  assert property (@(posedge clk) disable iff (!rst_n) i_init |-> i_att.log2_n <= LOG_N_W'(LOG_N_MAX))
  else $error("attempt log2 N of %0d above the build's %0d", i_att.log2_n, LOG_N_MAX);

  assert property (@(posedge clk) disable iff (!rst_n) i_init |-> i_att.k <= K_W'(K_LIVE))
  else $error("attempt K of %0d above the %0d decided bits of a path", i_att.k, K_LIVE);

  assert property (@(posedge clk) disable iff (!rst_n) i_init |-> i_att.a <= i_att.k)
  else $error("attempt A of %0d above its K of %0d", i_att.a, i_att.k);

  // Information bits of the attempt
  logic [K_W:0] info_seen_r;

  always_ff @(posedge clk) begin
    if (!rst_n || i_init) info_seen_r <= '0;
    else if (leaf_update) info_seen_r <= info_seen_r + (K_W + 1)'(info_count);
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    leaf_update |-> info_seen_r + (K_W + 1)'(info_count) <= (K_W + 1)'(i_att.k))
  else $error("%0d information bits in an attempt with K of %0d", info_seen_r + (K_W + 1)'(info_count), i_att.k);

  assert property (@(posedge clk) disable iff (!rst_n) i_init |=> active_r[0])
  else $error("no active path after init");

  // Invariant: normalized metrics of the active paths have minimum 0
  logic [L_MAX-1:0] pm_zero;

  always_comb begin
    for (int l = 0; l < L_MAX; l++) pm_zero[l] = active_r[l] && pm_r[l] == '0;
  end

  assert property (@(posedge clk) disable iff (!rst_n) leaf_d1_r |-> pm_zero != '0)
  else $error("normalized metrics do not reach 0");

  // Winner and stop path hold the smallest metric of their kind, the lower index winning a tie
  logic [ L_MAX-1:0][PM_W-1:0] rank_pm_r;
  logic [ L_MAX-1:0]           rank_unfailed_r;
  logic [ L_MAX-1:0]           rank_win_ok_r;
  logic                        rank_stop_r;
  logic                        rank_last_r;
  logic [PATH_W-1:0]           rank_stop_path;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rank_stop_r <= 1'b0;
      rank_last_r <= 1'b0;
    end else begin
      rank_stop_r <= leaf_d1_r;
      rank_last_r <= last_d1_r;
    end
    if (leaf_d1_r) begin
      rank_pm_r       <= pm_r;
      rank_unfailed_r <= unfailed;
      rank_win_ok_r   <= win_ok;
    end
  end

  assign rank_stop_path = o_stop.path;

  // The index compare is constant for the last path
  // verilator lint_off CMPCONST
  for (genvar l = 0; l < L; l++) begin : g_check_rank
    assert property (@(posedge clk) disable iff (!rst_n)
      rank_last_r && rank_win_ok_r[l] |->
        win_pm_r < rank_pm_r[l] || (win_pm_r == rank_pm_r[l] && win_path_r <= PATH_W'(l)))
    else $error("winner ranks behind passing path %0d", l);

    assert property (@(posedge clk) disable iff (!rst_n)
      rank_stop_r && rank_unfailed_r[l] |-> rank_unfailed_r[rank_stop_path] &&
        (rank_pm_r[rank_stop_path] < rank_pm_r[l] ||
         (rank_pm_r[rank_stop_path] == rank_pm_r[l] && rank_stop_path <= PATH_W'(l))))
    else $error("stop path ranks behind unfailed path %0d", l);
  end
  // verilator lint_on CMPCONST

  // The winner passes, and path 0 stands in when nothing passed or every path failed
  assert property (@(posedge clk) disable iff (!rst_n)
    rank_last_r |-> (win_found_r ? rank_win_ok_r[win_path_r] : win_path_r == '0))
  else $error("winner path %0d has not passed", win_path_r);

  assert property (@(posedge clk) disable iff (!rst_n) rank_stop_r && rank_unfailed_r == '0 |-> o_stop.path == '0)
  else $error("stop outcome names path %0d with every path failed", o_stop.path);

  // Survivors as the sorter delivers them
  for (genvar r = 0; r < L_MAX; r++) begin : g_check_surv
    assert property (@(posedge clk) disable iff (!rst_n)
      leaf_update && i_surv_valid[r] |-> i_surv_metric[r] >= i_surv_metric[0] && r < L &&
        active_r[i_surv_parent[r]])
    else $error("survivor %0d out of order or from an inactive parent", r);
  end

  assert property (@(posedge clk) disable iff (!rst_n) leaf_update |-> !i_op_wr)
  else $error("tree write in a survivor cycle");

  assert property (@(posedge clk) disable iff (!rst_n) leaf_update && info_count != '0 |-> crc_ready)
  else $error("information bits before the CRC lookahead is ready");
`endif

endmodule
