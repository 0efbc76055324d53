// Successive-cancellation schedule sequencer of the decoder core.
module kal_dec
  import kal_pkg::*;
#(
    parameter int unsigned LOG_N_MAX = LOG_N_MAX_DL
) (
    input logic clk,
    input logic rst_n,
    // attempt
    input logic i_start,
    input core_att_t i_att,
    // verilator lint_off UNUSEDSIGNAL
    // The decoder reads the frozen bits and leaf classes of the tables only.
    input cons_tables_t i_tables,
    // verilator lint_on UNUSEDSIGNAL
    input logic i_abort,
    output logic o_idle,
    output logic o_done,
    output core_result_t o_result,
    // channel buffer
    output logic o_chan_rd,
    output logic [CHAN_BLOCK_W-1:0] o_chan_blk_lo,
    output logic [CHAN_BLOCK_W-1:0] o_chan_blk_hi,
    // kal_tree
    output tree_op_t o_pre_op,  // op of the next cycle
    output logic o_op_valid,
    input logic i_tree_leaf_valid,
    // kal_leaf and kal_sort
    output logic [LEAF_BITS-1:0] o_eval_frozen_bits,
    input logic i_eval_valid,
    output logic o_sort_valid,
    output logic o_sort_flush,
    output logic [LIST_LOG2_W-1:0] o_list_log2,
    input logic i_sort_valid,
    input logic [L_MAX-1:0][PATTERN_W-1:0] i_surv_pattern,
    output logic [L_MAX-1:0][LANES-1:0] o_tree_beta,
    // kal_list
    output logic o_list_init,
    output core_att_t o_att,
    output logic o_op_wr,
    output logic [STAGE_W-1:0] o_op_wr_stage,
    output logic o_beta_rd,
    output logic [STAGE_W-1:0] o_beta_stage,
    output logic [CHUNK_W-1:0] o_beta_chunk,
    input logic [L_MAX-1:0][LANES-1:0] i_list_beta,
    output logic o_leaf_valid,
    output logic o_leaf_frozen,
    output logic [LEAF_IDX_W-1:0] o_leaf_idx,
    output logic [LEAF_BITS-1:0] o_leaf_frozen_bits,
    output logic [STAGE_W-1:0] o_leaf_store_stage,
    output logic o_leaf_last,
    input logic i_status_valid,
    input logic i_all_failed,
    input logic i_gate_exceeded,
    input logic i_final_valid,
    input core_stop_t i_stop,  // with the status, for an attempt that stops
    // verilator lint_off UNUSEDSIGNAL
    input core_result_t i_final  // leaves and cycles are filled here
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int unsigned PHASE_W = 4;
  localparam int unsigned RUN_W = 8;  // consecutive frozen leaves, saturating
  localparam logic [STAGE_W-1:0] STAGE_LAST_OP = STAGE_W'(STAGE_LEAF + 1);

  // Phases count from the cycle in which kal_tree presents the leaf LLRs.
  localparam logic [PHASE_W-1:0] PHASE_LEAF = '0;
  localparam logic [PHASE_W-1:0] PHASE_PRE_OP = '1;  // the cycle before the leaf, op at stage 3 in flight
  localparam logic [PHASE_W-1:0] RESUME_FROZEN = PHASE_W'(2);
  localparam logic [PHASE_W-1:0] RESUME_LEAF_BETA = PHASE_W'(SORT_LATENCY + 1);
  localparam logic [PHASE_W-1:0] RESUME_LIST = PHASE_W'(SORT_LATENCY + 2);
  localparam logic [PHASE_W-1:0] SURVIVOR_DELAY = PHASE_W'(SORT_LATENCY);

  // Attempt cycle bound per code length
  // The bound allows the 8-cycle leaf budget rather than the actual leaf loop, so it stays 1,200 at N = 512 and
  // does not move with SORT_LATENCY.
  localparam int unsigned WATCHDOG_MAX = 1200;
  localparam int unsigned WATCHDOG_MARGIN = 64;
  localparam int unsigned WATCHDOG_LEAF = 8;

  function automatic int unsigned op_cycles(input int unsigned log2_n);
    int unsigned total;
    total = 0;
    for (int unsigned s = STAGE_LEAF + 1; s <= log2_n; s++) begin
      total += (2 << (log2_n - s)) * ((s > 7) ? (1 << (s - 7)) : 1);
    end
    return total;
  endfunction

  function automatic int unsigned watchdog_limit(input int unsigned log2_n);
    int unsigned bound;
    bound = op_cycles(log2_n) + WATCHDOG_LEAF * (1 << (log2_n - STAGE_LEAF)) + WATCHDOG_MARGIN;
    return (bound > WATCHDOG_MAX) ? WATCHDOG_MAX : bound;
  endfunction

  localparam logic [CYCLE_W-1:0] WATCHDOG_N32 = CYCLE_W'(watchdog_limit(5));
  localparam logic [CYCLE_W-1:0] WATCHDOG_N64 = CYCLE_W'(watchdog_limit(6));
  localparam logic [CYCLE_W-1:0] WATCHDOG_N128 = CYCLE_W'(watchdog_limit(7));
  localparam logic [CYCLE_W-1:0] WATCHDOG_N256 = CYCLE_W'(watchdog_limit(8));
  localparam logic [CYCLE_W-1:0] WATCHDOG_N512 = CYCLE_W'(watchdog_limit(9));

  // Last 64-element chunk of an op at a source stage
  function automatic logic [CHUNK_W-1:0] last_chunk(input logic [STAGE_W-1:0] stage);
    return (stage >= STAGE_W'(9)) ? CHUNK_W'(3) : (stage == STAGE_W'(8)) ? CHUNK_W'(1) : '0;
  endfunction

  // Codeword x = u G4 of a pattern p = 8 u0 + 4 u1 + 2 u2 + u3, bit i holding x_i
  function automatic logic [LEAF_BITS-1:0] leaf_codeword(input logic [PATTERN_W-1:0] pattern);
    logic u0, u1, u2, u3;
    {u0, u1, u2, u3} = pattern;
    return {u3, u2 ^ u3, u1 ^ u3, u0 ^ u1 ^ u2 ^ u3};
  endfunction

  function automatic logic [2:0] trailing_ones(input logic [LEAF_IDX_W-1:0] value);
    logic [2:0] count;
    logic       run;
    count = '0;
    run   = 1'b1;
    for (int b = 0; b < LEAF_IDX_W; b++) begin
      run = run & value[b];
      if (run) count = count + 3'd1;
    end
    return count;
  endfunction

  typedef enum logic [0:0] {
    ST_IDLE = 1'b0,
    ST_RUN  = 1'b1
  } state_e;

  // STATE
  state_e state_r;
  core_att_t att_r;
  logic [CYCLE_W-1:0] bound_r;
  logic [CYCLE_W-1:0] cycle_count_r;
  logic [LEAF_IDX_W:0] leaf_count_r;
  logic abort_r;
  logic done_r;
  core_result_t result_r;
  logic init_r;

  // WALK
  logic walk_r;
  tree_op_t seq_op_r;
  logic wait_r;
  logic [PHASE_W-1:0] phase_r;
  logic resume_r;
  logic [PHASE_W-1:0] resume_at_r;
  logic [LEAF_IDX_W-1:0] leaf_r;
  logic [RUN_W-1:0] frozen_run_r;
  logic [LEAF_IDX_W-1:0] leaf_max_r;

  // table look-up of the current leaf, one cycle behind leaf_r
  logic [LEAF_BITS-1:0] tbl_bits_r;
  logic tbl_frozen_r;
  logic [2:0] tbl_trail_r;
  logic tbl_last_r;

  // LEAF UPDATE
  logic upd_pending_r;
  logic [PHASE_W-1:0] upd_timer_r;
  logic upd_frozen_r;
  logic [LEAF_IDX_W-1:0] upd_idx_r;
  logic [LEAF_BITS-1:0] upd_bits_r;
  logic [STAGE_W-1:0] upd_store_r;
  logic upd_last_r;
  logic sort_due_r;
  logic last_sent_r;
  logic last_status_r;
  logic final_expected_r;

  // OP ISSUE
  logic op_valid_r;
  tree_op_t op_r;

  // PRE-ISSUE
  logic running;
  logic leaf_now;
  logic leaf_frozen;
  logic [RUN_W-1:0] run_after_leaf;
  logic resume_beta_zero;
  logic [PHASE_W-1:0] resume_at;
  tree_op_t resume_op;
  logic pre_from_leaf;
  logic pre_from_resume;
  logic pre_valid;
  tree_op_t pre_op;
  logic [STAGE_W-1:0] resume_stage;
  logic [LEAF_IDX_W:0] subtree_leaves;
  logic resume_leaf_beta;
  logic resume_leaf_beta_r;
  logic pre_leaf_beta;
  logic op_leaf_beta_r;
  logic [L_MAX-1:0][LEAF_BITS-1:0] leaf_beta_r;
  logic [L_MAX-1:0][LEAF_BITS-1:0] leaf_codewords;

  assign running = (state_r == ST_RUN);
  assign leaf_now = running && wait_r && (phase_r == PHASE_LEAF);
  assign leaf_frozen = tbl_frozen_r;
  assign run_after_leaf = !leaf_frozen ? '0 : (&frozen_run_r) ? frozen_run_r : frozen_run_r + RUN_W'(1);

  // The left sibling's codeword is zero when every leaf under it is frozen.
  assign subtree_leaves = (LEAF_IDX_W + 1)'(1) << tbl_trail_r;
  assign resume_beta_zero = leaf_frozen && ({1'b0, run_after_leaf} >= (RUN_W + 1)'(subtree_leaves));
  assign resume_stage = STAGE_W'(tbl_trail_r) + STAGE_LAST_OP;

  // The g after a non-frozen left leaf takes the leaf codewords from the survivors, one cycle before kal_list can
  // return them as partial sums.
  assign resume_leaf_beta = !leaf_frozen && (tbl_trail_r == '0);

  always_comb begin
    resume_op = '0;
    resume_op.is_g = 1'b1;
    resume_op.beta_zero = resume_beta_zero;
    resume_op.from_chan = (resume_stage == att_r.log2_n);
    resume_op.stage = resume_stage;
    resume_at = PHASE_LEAF;
    if (!resume_beta_zero) resume_at = RESUME_FROZEN;
    if (!leaf_frozen) resume_at = resume_leaf_beta ? RESUME_LEAF_BETA : RESUME_LIST;
  end

  // A frozen leaf under an all-frozen left subtree resumes in its own leaf cycle with a g of zero partial sums. The g
  // then writes the stage that the leaf update stores, which kal_list accepts because both set the same pointers.
  assign pre_from_leaf = leaf_now && !tbl_last_r && (resume_at == PHASE_LEAF);
  assign pre_from_resume = running && wait_r && resume_r && (phase_r == resume_at_r);
  assign pre_valid = running && (walk_r || pre_from_leaf || pre_from_resume);
  assign pre_op = pre_from_leaf ? resume_op : seq_op_r;
  assign pre_leaf_beta = pre_from_resume && resume_leaf_beta_r;

  // Channel and partial-sum reads one cycle ahead of the op
  always_comb begin
    o_chan_rd = pre_valid && pre_op.from_chan;
    o_chan_blk_lo = (pre_op.stage >= STAGE_W'(8)) ? CHAN_BLOCK_W'(pre_op.chunk) : '0;
    o_chan_blk_hi = (pre_op.stage == STAGE_W'(7)) ? CHAN_BLOCK_W'(1) : '0;
    if (pre_op.stage >= STAGE_W'(8)) o_chan_blk_hi = o_chan_blk_lo + CHAN_BLOCK_W'(1 << (pre_op.stage - STAGE_W'(7)));
  end

  assign o_beta_rd = pre_valid && pre_op.is_g && !pre_op.beta_zero && !pre_leaf_beta;
  assign o_beta_stage = pre_op.stage - STAGE_W'(1);
  assign o_beta_chunk = pre_op.chunk;

  // Successor of the pre-issued op
  logic more_ops;
  tree_op_t successor_op;
  logic enter_wait;

  always_comb begin
    logic more_chunks;
    logic more_stages;
    more_chunks = (pre_op.chunk != last_chunk(pre_op.stage));
    more_stages = (pre_op.stage > STAGE_LAST_OP);
    more_ops = more_chunks || more_stages;
    enter_wait = !more_ops;
    successor_op = '0;
    successor_op.stage = pre_op.stage - STAGE_W'(1);
    if (more_chunks) begin
      successor_op = pre_op;
      successor_op.chunk = pre_op.chunk + CHUNK_W'(1);
    end
  end

  // ATTEMPT END
  logic stop_now;
  logic final_now;
  logic watchdog_now;
  logic end_now;
  att_status_e end_status;

  assign stop_now = running && i_status_valid && !last_status_r && (i_all_failed || i_gate_exceeded);
  assign final_now = running && i_final_valid && final_expected_r;
  assign watchdog_now = running && (cycle_count_r >= bound_r);
  assign end_now = running && (abort_r || final_now || stop_now || watchdog_now);

  always_comb begin
    end_status = ATT_WATCHDOG;
    if (stop_now) end_status = i_all_failed ? ATT_EARLY_STOP : ATT_GATED;
    if (final_now) end_status = i_final.status;
    if (abort_r) end_status = ATT_ABORTED;
  end

  // LEAF UPDATE
  logic upd_fire;

  // A leaf update never meets the end of the attempt, so the leaf count and the trace stop at the stopping leaf.
  assign upd_fire = running && upd_pending_r && (upd_timer_r == '0) && !end_now;

  assign o_leaf_valid = upd_fire;
  assign o_leaf_frozen = upd_frozen_r;
  assign o_leaf_idx = upd_idx_r;
  assign o_leaf_frozen_bits = upd_bits_r;
  assign o_leaf_store_stage = upd_store_r;
  assign o_leaf_last = upd_last_r;
  assign o_sort_valid = sort_due_r;
  assign o_sort_flush = done_r;
  assign o_list_log2 = att_r.list_log2;
  assign o_eval_frozen_bits = tbl_bits_r;

  // SEQUENCER
  state_e state_nxt;
  core_att_t att_nxt;
  logic [CYCLE_W-1:0] bound_nxt;
  logic [CYCLE_W-1:0] cycle_count_nxt;
  logic [LEAF_IDX_W:0] leaf_count_nxt;
  logic abort_nxt;
  logic done_nxt;
  core_result_t result_nxt;
  core_result_t end_result;
  logic init_nxt;
  logic walk_nxt;
  tree_op_t seq_op_nxt;
  logic wait_nxt;
  logic [PHASE_W-1:0] phase_nxt;
  logic resume_nxt;
  logic [PHASE_W-1:0] resume_at_nxt;
  logic [LEAF_IDX_W-1:0] leaf_nxt;
  logic [LEAF_IDX_W-1:0] leaf_max_nxt;
  logic [RUN_W-1:0] frozen_run_nxt;
  logic starting;
  logic [CYCLE_W-1:0] bound_start;

  assign starting = i_start && o_idle;

  always_comb begin
    bound_start = WATCHDOG_N512;
    if (i_att.log2_n == LOG_N_W'(5)) bound_start = WATCHDOG_N32;
    if (i_att.log2_n == LOG_N_W'(6)) bound_start = WATCHDOG_N64;
    if (i_att.log2_n == LOG_N_W'(7)) bound_start = WATCHDOG_N128;
    if (i_att.log2_n == LOG_N_W'(8)) bound_start = WATCHDOG_N256;
  end

  always_comb begin
    state_nxt = state_r;
    att_nxt = att_r;
    bound_nxt = bound_r;
    cycle_count_nxt = (cycle_count_r != '1) ? cycle_count_r + CYCLE_W'(1) : cycle_count_r;
    leaf_count_nxt = upd_fire ? leaf_count_r + (LEAF_IDX_W + 1)'(1) : leaf_count_r;
    abort_nxt = i_abort && (running || starting) && !end_now;
    done_nxt = 1'b0;
    result_nxt = result_r;
    init_nxt = 1'b0;
    walk_nxt = walk_r;
    seq_op_nxt = seq_op_r;
    wait_nxt = wait_r;
    phase_nxt = wait_r ? phase_r + PHASE_W'(1) : phase_r;
    resume_nxt = resume_r;
    resume_at_nxt = resume_at_r;
    leaf_nxt = leaf_r;
    leaf_max_nxt = leaf_max_r;
    frozen_run_nxt = frozen_run_r;

    // start
    if (starting) begin
      state_nxt = ST_RUN;
      att_nxt = i_att;
      bound_nxt = bound_start;
      cycle_count_nxt = CYCLE_W'(1);
      leaf_count_nxt = '0;
      init_nxt = 1'b1;
      walk_nxt = 1'b1;
      seq_op_nxt = '0;
      seq_op_nxt.from_chan = 1'b1;
      seq_op_nxt.stage = i_att.log2_n;
      wait_nxt = 1'b0;
      resume_nxt = 1'b0;
      leaf_nxt = '0;
      leaf_max_nxt = LEAF_IDX_W'((32'd1 << (i_att.log2_n - LOG_N_W'(STAGE_LEAF))) - 32'd1);
      frozen_run_nxt = '0;
    end

    // walk
    if (leaf_now) begin
      frozen_run_nxt = run_after_leaf;
      resume_nxt = !tbl_last_r && (resume_at != PHASE_LEAF);
      resume_at_nxt = resume_at;
      seq_op_nxt = resume_op;
    end
    if (leaf_now && tbl_last_r) wait_nxt = 1'b0;
    if (pre_from_resume) resume_nxt = 1'b0;
    if (pre_from_leaf || pre_from_resume) leaf_nxt = leaf_r + LEAF_IDX_W'(1);
    if (pre_valid) begin
      walk_nxt   = more_ops;
      seq_op_nxt = successor_op;
      wait_nxt   = enter_wait;
    end
    if (pre_valid && enter_wait) phase_nxt = PHASE_PRE_OP;

    // end
    if (end_now) begin
      state_nxt  = ST_IDLE;
      done_nxt   = 1'b1;
      walk_nxt   = 1'b0;
      wait_nxt   = 1'b0;
      resume_nxt = 1'b0;
      result_nxt = end_result;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_r <= ST_IDLE;
      att_r <= '0;
      bound_r <= '0;
      cycle_count_r <= '0;
      leaf_count_r <= '0;
      abort_r <= 1'b0;
      done_r <= 1'b0;
      result_r <= '0;
      init_r <= 1'b0;
      walk_r <= 1'b0;
      seq_op_r <= '0;
      wait_r <= 1'b0;
      phase_r <= '0;
      resume_r <= 1'b0;
      resume_at_r <= '0;
      leaf_r <= '0;
      leaf_max_r <= '0;
      frozen_run_r <= '0;
      op_valid_r <= 1'b0;
      op_r <= '0;
    end else begin
      state_r <= state_nxt;
      att_r <= att_nxt;
      bound_r <= bound_nxt;
      cycle_count_r <= cycle_count_nxt;
      leaf_count_r <= leaf_count_nxt;
      abort_r <= abort_nxt;
      done_r <= done_nxt;
      result_r <= result_nxt;
      init_r <= init_nxt;
      walk_r <= walk_nxt;
      seq_op_r <= seq_op_nxt;
      wait_r <= wait_nxt;
      phase_r <= phase_nxt;
      resume_r <= resume_nxt;
      resume_at_r <= resume_at_nxt;
      leaf_r <= leaf_nxt;
      leaf_max_r <= leaf_max_nxt;
      frozen_run_r <= frozen_run_nxt;
      op_valid_r <= pre_valid && !end_now;
      op_r <= pre_op;
    end
  end

  always_comb begin
    end_result = '0;
    end_result.status = end_status;
    if (stop_now && !abort_r && !final_now) begin
      end_result.path = i_stop.path;
      end_result.rnti_idx = i_stop.rnti_idx;
      end_result.multi = i_stop.multi;
      end_result.abs_metric = i_stop.abs_metric;
    end
    if (final_now && !abort_r) begin
      end_result.path = i_final.path;
      end_result.rnti_idx = i_final.rnti_idx;
      end_result.multi = i_final.multi;
      end_result.shadowed = i_final.shadowed;
      end_result.abs_metric = i_final.abs_metric;
      end_result.payload = i_final.payload;
    end
    end_result.leaves = leaf_count_r;
    end_result.cycles = (cycle_count_r == '1) ? cycle_count_r : cycle_count_r + CYCLE_W'(1);
  end

  // LEAF TABLE LOOK-UP
  logic [N_MAX_UL/LEAF_BITS-1:0][LEAF_BITS-1:0] frozen_leaves;
  logic [2:0] leaf_trail;
  logic leaf_is_frozen;

  assign frozen_leaves = i_tables.frozen;
  assign leaf_trail = trailing_ones(leaf_r);
  assign leaf_is_frozen = (i_tables.leaf_class[leaf_r] == LEAF_FROZEN);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tbl_bits_r   <= '0;
      tbl_frozen_r <= 1'b0;
      tbl_trail_r  <= '0;
      tbl_last_r   <= 1'b0;
    end else begin
      tbl_bits_r   <= frozen_leaves[leaf_r];
      tbl_frozen_r <= leaf_is_frozen;
      tbl_trail_r  <= leaf_trail;
      tbl_last_r   <= (leaf_r == leaf_max_r);
    end
  end

  // LEAF UPDATE
  logic upd_pending_nxt;
  logic [PHASE_W-1:0] upd_timer_nxt;
  logic upd_frozen_nxt;
  logic [LEAF_IDX_W-1:0] upd_idx_nxt;
  logic [LEAF_BITS-1:0] upd_bits_nxt;
  logic [STAGE_W-1:0] upd_store_nxt;
  logic upd_last_nxt;
  logic final_expected_nxt;

  always_comb begin
    upd_pending_nxt = upd_pending_r && !upd_fire;
    upd_timer_nxt = (upd_pending_r && upd_timer_r != '0) ? upd_timer_r - PHASE_W'(1) : upd_timer_r;
    upd_frozen_nxt = upd_frozen_r;
    upd_idx_nxt = upd_idx_r;
    upd_bits_nxt = upd_bits_r;
    upd_store_nxt = upd_store_r;
    upd_last_nxt = upd_last_r;
    final_expected_nxt = final_expected_r || (upd_fire && upd_last_r);
    if (leaf_now) begin
      upd_pending_nxt = 1'b1;
      upd_timer_nxt = leaf_frozen ? '0 : SURVIVOR_DELAY;
      upd_frozen_nxt = leaf_frozen;
      upd_idx_nxt = leaf_r;
      upd_bits_nxt = tbl_bits_r;
      upd_store_nxt = tbl_last_r ? '0 : STAGE_W'(tbl_trail_r) + STAGE_W'(STAGE_LEAF);
      upd_last_nxt = tbl_last_r;
    end
    if (starting || end_now) begin
      upd_pending_nxt = 1'b0;
      final_expected_nxt = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      upd_pending_r <= 1'b0;
      upd_timer_r <= '0;
      upd_frozen_r <= 1'b0;
      upd_idx_r <= '0;
      upd_bits_r <= '0;
      upd_store_r <= '0;
      upd_last_r <= 1'b0;
      sort_due_r <= 1'b0;
      last_sent_r <= 1'b0;
      last_status_r <= 1'b0;
      final_expected_r <= 1'b0;
    end else begin
      upd_pending_r <= upd_pending_nxt;
      upd_timer_r <= upd_timer_nxt;
      upd_frozen_r <= upd_frozen_nxt;
      upd_idx_r <= upd_idx_nxt;
      upd_bits_r <= upd_bits_nxt;
      upd_store_r <= upd_store_nxt;
      upd_last_r <= upd_last_nxt;
      sort_due_r <= leaf_now && !leaf_frozen && !end_now;
      last_sent_r <= upd_fire && upd_last_r;
      last_status_r <= last_sent_r && !starting;
      final_expected_r <= final_expected_nxt;
    end
  end

  // LEAF CODEWORD BYPASS
  always_comb begin
    for (int l = 0; l < L_MAX; l++) leaf_codewords[l] = leaf_codeword(i_surv_pattern[l]);
  end

  always_comb begin
    o_tree_beta = i_list_beta;
    if (op_leaf_beta_r) begin
      for (int l = 0; l < L_MAX; l++) o_tree_beta[l][LEAF_BITS-1:0] = leaf_beta_r[l];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      resume_leaf_beta_r <= 1'b0;
      op_leaf_beta_r <= 1'b0;
      leaf_beta_r <= '0;
    end else begin
      resume_leaf_beta_r <= leaf_now ? resume_leaf_beta : resume_leaf_beta_r;
      op_leaf_beta_r <= pre_valid && pre_leaf_beta && !end_now;
      leaf_beta_r <= (upd_fire && !upd_frozen_r) ? leaf_codewords : leaf_beta_r;
    end
  end

  // OUTPUTS
  assign o_idle = (state_r == ST_IDLE);
  assign o_done = done_r;
  assign o_result = result_r;
  assign o_pre_op = pre_op;
  assign o_op_valid = op_valid_r;
  assign o_op_wr = op_valid_r;
  assign o_op_wr_stage = op_r.stage - STAGE_W'(1);
  assign o_list_init = init_r;
  assign o_att = att_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [4:0] abort_age_r;
  logic       busy_r;
  logic [1:0] abort_end_r;  // an abort ended the attempt one or two cycles ago

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort_age_r <= '0;
      busy_r <= 1'b0;
      abort_end_r <= '0;
    end else begin
      abort_end_r <= {abort_end_r[0], running && abort_r};
      if (o_done) busy_r <= 1'b0;
      if (i_start && o_idle) busy_r <= 1'b1;
      if (!running) abort_age_r <= '0;
      else if (abort_age_r != '0 || i_abort) abort_age_r <= abort_age_r + 5'd1;
    end
  end

  initial begin
    assert (SORT_LATENCY + 2 < (1 << PHASE_W) - 1)
    else $fatal(1, "kal_dec: leaf phase counter too narrow");
    assert (WATCHDOG_N512 == CYCLE_W'(WATCHDOG_MAX))
    else $fatal(1, "kal_dec: watchdog bound at N=512");
  end

  // ATTEMPT HANDSHAKE
  assert property (@(posedge clk) disable iff (!rst_n) i_start |-> o_idle)
  else $error("start while an attempt runs");

  assert property (@(posedge clk) disable iff (!rst_n) o_done |-> busy_r)
  else $error("done without an attempt");

  assert property (@(posedge clk) disable iff (!rst_n) o_done |=> !o_done)
  else $error("done held for two cycles");

  assert property (@(posedge clk) disable iff (!rst_n)
      i_start && o_idle |-> i_att.log2_n >= LOG_N_W'(LOG_N_MIN) && i_att.log2_n <= LOG_N_W'(LOG_N_MAX))
  else $error("attempt with log2 N of %0d", i_att.log2_n);

  assert property (@(posedge clk) disable iff (!rst_n) !(running && watchdog_now))
  else $error("attempt reached its cycle bound");

  assert property (@(posedge clk) disable iff (!rst_n) abort_age_r <= 5'd16)
  else $error("abort not honoured within 16 cycles");

  // ATTEMPT END
  // kal_list reports every leaf it has taken, so a report is dropped only when an abort ended the attempt before it
  // arrived. The stop of an earlier leaf blocks the next leaf update, and no leaf follows the last one.
  assert property (@(posedge clk) disable iff (!rst_n) i_status_valid |-> $past(o_leaf_valid, 2))
  else $error("leaf status without a leaf update two cycles before");

  assert property (@(posedge clk) disable iff (!rst_n) i_status_valid && !running |-> abort_end_r[0])
  else $error("leaf status dropped after an end other than an abort");

  assert property (@(posedge clk) disable iff (!rst_n) i_final_valid |-> $past(o_leaf_valid && o_leaf_last, 3))
  else $error("final result without a last leaf update three cycles before");

  assert property (@(posedge clk) disable iff (!rst_n) i_final_valid && !final_expected_r |-> abort_end_r != '0)
  else $error("final result dropped without an abort");

  // OP ISSUE
  assert property (@(posedge clk) disable iff (!rst_n)
      o_op_valid |-> op_r.stage > STAGE_W'(STAGE_LEAF) && op_r.stage <= att_r.log2_n)
  else $error("op at stage %0d", op_r.stage);

  assert property (@(posedge clk) disable iff (!rst_n) o_op_valid |-> op_r.chunk <= last_chunk(op_r.stage))
  else $error("op chunk %0d beyond stage %0d", op_r.chunk, op_r.stage);

  assert property (@(posedge clk) disable iff (!rst_n) o_op_valid |-> op_r.from_chan == (op_r.stage == att_r.log2_n))
  else $error("channel flag differs from the root stage");

  assert property (@(posedge clk) disable iff (!rst_n) o_op_valid && op_r.beta_zero |-> op_r.is_g)
  else $error("zero partial sums on an f op");

  assert property (@(posedge clk) disable iff (!rst_n)
      o_op_valid && o_leaf_valid |-> o_leaf_frozen && op_r.beta_zero && o_op_wr_stage == o_leaf_store_stage)
  else $error("op beside a leaf update other than the g of a frozen leaf");

  // LEAF LOOP
  assert property (@(posedge clk) disable iff (!rst_n)
      op_leaf_beta_r |-> o_op_valid && op_r.is_g && !op_r.beta_zero && op_r.stage == STAGE_LAST_OP)
  else $error("leaf codewords bypassed into an op other than g at stage 3");

  assert property (@(posedge clk) disable iff (!rst_n) leaf_now |-> i_tree_leaf_valid)
  else $error("leaf phase without leaf LLRs");

  assert property (@(posedge clk) disable iff (!rst_n) o_sort_valid |-> i_eval_valid)
  else $error("sort strobe without leaf metrics");

  assert property (@(posedge clk) disable iff (!rst_n) o_leaf_valid && !o_leaf_frozen |-> i_sort_valid)
  else $error("leaf update without survivors");

  // Survivors that arrive in the flush cycle belong to a leaf that the end of the attempt dropped.
  assert property (@(posedge clk) disable iff (!rst_n)
      i_sort_valid |-> running && upd_pending_r && !upd_frozen_r && upd_timer_r == '0 || o_sort_flush)
  else $error("survivors with no pending leaf update");

  assert property (@(posedge clk) disable iff (!rst_n) leaf_now |-> !upd_pending_r)
  else $error("leaf LLRs while the previous leaf update is pending");

  assert property (@(posedge clk) disable iff (!rst_n)
      running && wait_r && phase_r != PHASE_PRE_OP |-> phase_r <= RESUME_LIST)
  else $error("leaf phase %0d past the resume point", phase_r);

  assert property (@(posedge clk) disable iff (!rst_n) leaf_now |-> tbl_frozen_r == (tbl_bits_r == '1))
  else $error("leaf class disagrees with the frozen bits of leaf %0d", leaf_r);
`endif

endmodule
