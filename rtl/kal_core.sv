// CRC-aided successive-cancellation list decoder core.
module kal_core
  import kal_pkg::*;
#(
    parameter int unsigned L         = L_MAX,
    parameter int unsigned LOG_N_MAX = LOG_N_MAX_DL
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            i_start,
    input  core_att_t                       i_att,
    input  cons_tables_t                    i_tables,
    output logic                            o_idle,
    output logic                            o_chan_rd,
    output logic         [CHAN_BLOCK_W-1:0] o_chan_blk_lo,
    output logic         [CHAN_BLOCK_W-1:0] o_chan_blk_hi,
    input  llr_t         [       LANES-1:0] i_chan_lo,
    input  llr_t         [       LANES-1:0] i_chan_hi,
    input  logic                            i_abort,
    output logic                            o_done,
    output core_result_t                    o_result,
    output logic                            o_trace_valid,
    output core_trace_t                     o_trace
);

  // SCHEDULE
  core_att_t                                                     att;
  tree_op_t                                                      pre_op;
  logic                                                          op_valid;
  logic                                                          op_wr;
  logic         [    STAGE_W-1:0]                                op_wr_stage;
  logic                                                          beta_rd;
  logic         [    STAGE_W-1:0]                                beta_stage;
  logic         [    CHUNK_W-1:0]                                beta_chunk;
  logic         [  LEAF_BITS-1:0]                                eval_frozen_bits;
  logic                                                          sort_in_valid;
  logic                                                          sort_flush;
  logic         [LIST_LOG2_W-1:0]                                list_log2;
  logic                                                          list_init;
  logic                                                          leaf_update;
  logic                                                          leaf_frozen;
  logic         [ LEAF_IDX_W-1:0]                                leaf_idx;
  logic         [  LEAF_BITS-1:0]                                leaf_frozen_bits;
  logic         [    STAGE_W-1:0]                                leaf_store_stage;
  logic                                                          leaf_last;

  // TREE AND LEAF
  logic                                                          tree_leaf_valid;
  llr_t         [      L_MAX-1:0][    LEAF_BITS-1:0]             tree_leaf_llr;
  logic                                                          eval_valid;
  logic         [      L_MAX-1:0][LEAF_PATTERNS-1:0][  PM_W-1:0] ext_metric;
  logic         [      L_MAX-1:0][LEAF_PATTERNS-1:0]             ext_valid;
  logic         [      L_MAX-1:0][         PM_W-1:0]             frozen_metric;

  // SORT
  logic                                                          surv_out_valid;
  logic         [      L_MAX-1:0]                                surv_valid;
  logic         [      L_MAX-1:0][       PATH_W-1:0]             surv_parent;
  logic         [      L_MAX-1:0][    PATTERN_W-1:0]             surv_pattern;
  logic         [      L_MAX-1:0][         PM_W-1:0]             surv_metric;

  // LIST
  logic         [      L_MAX-1:0][        LANES-1:0]             beta;
  logic         [      L_MAX-1:0][        LANES-1:0]             tree_beta;
  logic         [      L_MAX-1:0][   ROW_STAGES-1:0][PATH_W-1:0] ptr;
  logic         [      L_MAX-1:0][         PM_W-1:0]             pm;
  logic         [      L_MAX-1:0]                                active;
  logic                                                          status_valid;
  logic                                                          all_failed;
  logic                                                          gate_exceeded;
  logic                                                          final_valid;
  core_result_t                                                  final_result;
  core_stop_t                                                    stop_result;
  logic                                                          trace_valid;
  core_trace_t                                                   trace;

  assign o_trace_valid = trace_valid;
  assign o_trace = trace;

  for (genvar l = 0; l < L_MAX; l++) begin : g_frozen_metric
    assign frozen_metric[l] = ext_metric[l][0];
  end

  kal_dec #(
      .LOG_N_MAX(LOG_N_MAX)
  ) u_dec (
      .clk               (clk),
      .rst_n             (rst_n),
      .i_start           (i_start),
      .i_att             (i_att),
      .i_tables          (i_tables),
      .i_abort           (i_abort),
      .o_idle            (o_idle),
      .o_done            (o_done),
      .o_result          (o_result),
      .o_chan_rd         (o_chan_rd),
      .o_chan_blk_lo     (o_chan_blk_lo),
      .o_chan_blk_hi     (o_chan_blk_hi),
      .o_pre_op          (pre_op),
      .o_op_valid        (op_valid),
      .i_tree_leaf_valid (tree_leaf_valid),
      .o_eval_frozen_bits(eval_frozen_bits),
      .i_eval_valid      (eval_valid),
      .o_sort_valid      (sort_in_valid),
      .o_sort_flush      (sort_flush),
      .o_list_log2       (list_log2),
      .i_sort_valid      (surv_out_valid),
      .i_surv_pattern    (surv_pattern),
      .o_tree_beta       (tree_beta),
      .o_list_init       (list_init),
      .o_att             (att),
      .o_op_wr           (op_wr),
      .o_op_wr_stage     (op_wr_stage),
      .o_beta_rd         (beta_rd),
      .o_beta_stage      (beta_stage),
      .o_beta_chunk      (beta_chunk),
      .i_list_beta       (beta),
      .o_leaf_valid      (leaf_update),
      .o_leaf_frozen     (leaf_frozen),
      .o_leaf_idx        (leaf_idx),
      .o_leaf_frozen_bits(leaf_frozen_bits),
      .o_leaf_store_stage(leaf_store_stage),
      .o_leaf_last       (leaf_last),
      .i_status_valid    (status_valid),
      .i_all_failed      (all_failed),
      .i_gate_exceeded   (gate_exceeded),
      .i_final_valid     (final_valid),
      .i_stop            (stop_result),
      .i_final           (final_result)
  );

  kal_tree #(
      .L        (L),
      .LOG_N_MAX(LOG_N_MAX)
  ) u_tree (
      .clk         (clk),
      .rst_n       (rst_n),
      .i_pre_op    (pre_op),
      .i_op_valid  (op_valid),
      .i_ptr       (ptr),
      .i_beta      (tree_beta),
      .i_chan_lo   (i_chan_lo),
      .i_chan_hi   (i_chan_hi),
      .o_leaf_valid(tree_leaf_valid),
      .o_leaf_llr  (tree_leaf_llr)
  );

  kal_leaf #(
      .L(L)
  ) u_leaf (
      .clk          (clk),
      .rst_n        (rst_n),
      .i_valid      (tree_leaf_valid),
      .i_llr        (tree_leaf_llr),
      .i_pm         (pm),
      .i_active     (active),
      .i_frozen_bits(eval_frozen_bits),
      .o_valid      (eval_valid),
      .o_ext_metric (ext_metric),
      .o_ext_valid  (ext_valid)
  );

  kal_sort #(
      .L(L)
  ) u_sort (
      .clk           (clk),
      .rst_n         (rst_n),
      .i_valid       (sort_in_valid),
      .i_ext_metric  (ext_metric),
      .i_ext_valid   (ext_valid),
      .i_list_log2   (list_log2),
      .i_flush       (sort_flush),
      .o_valid       (surv_out_valid),
      .o_surv_valid  (surv_valid),
      .o_surv_parent (surv_parent),
      .o_surv_pattern(surv_pattern),
      .o_surv_metric (surv_metric)
  );

  kal_list #(
      .L        (L),
      .LOG_N_MAX(LOG_N_MAX)
  ) u_list (
      .clk               (clk),
      .rst_n             (rst_n),
      .i_init            (list_init),
      .i_att             (att),
      .i_crc_idx         (i_tables.crc_idx),
      .i_op_wr           (op_wr),
      .i_op_wr_stage     (op_wr_stage),
      .i_beta_rd         (beta_rd),
      .i_beta_stage      (beta_stage),
      .i_beta_chunk      (beta_chunk),
      .o_beta            (beta),
      .i_leaf_valid      (leaf_update),
      .i_leaf_frozen     (leaf_frozen),
      .i_leaf_idx        (leaf_idx),
      .i_leaf_frozen_bits(leaf_frozen_bits),
      .i_leaf_store_stage(leaf_store_stage),
      .i_leaf_last       (leaf_last),
      .i_frozen_metric   (frozen_metric),
      .i_surv_valid      (surv_valid),
      .i_surv_parent     (surv_parent),
      .i_surv_pattern    (surv_pattern),
      .i_surv_metric     (surv_metric),
      .o_ptr             (ptr),
      .o_pm              (pm),
      .o_active          (active),
      .o_status_valid    (status_valid),
      .o_all_failed      (all_failed),
      .o_gate_exceeded   (gate_exceeded),
      .o_stop            (stop_result),
      .o_final_valid     (final_valid),
      .o_final           (final_result),
      .o_trace_valid     (trace_valid),
      .o_trace           (trace)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) o_done |-> o_idle)
  else $error("done while an attempt runs");

  assert property (@(posedge clk) disable iff (!rst_n) o_chan_rd |-> !o_idle)
  else $error("channel read while idle");

  assert property (@(posedge clk) disable iff (!rst_n) o_trace_valid |-> !o_idle)
  else $error("trace while idle");

  assert property (@(posedge clk) disable iff (!rst_n) o_idle && !o_done && !i_start |=> $stable(o_result))
  else $error("result changed while idle");

  // Information bits of the attempt
  logic [K_W:0] info_seen_r;
  logic [K_W:0] info_total;

  always_comb begin
    info_total = info_seen_r;
    for (int i = 0; i < LEAF_BITS; i++) begin
      if (leaf_update && !leaf_frozen && !leaf_frozen_bits[i]) info_total += (K_W + 1)'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || list_init) info_seen_r <= '0;
    else info_seen_r <= info_total;
  end

  assert property (@(posedge clk) disable iff (!rst_n) leaf_update && leaf_last |-> info_total == (K_W + 1)'(att.k))
  else $error("%0d information bits in the tables of an attempt with K of %0d", info_total, att.k);
`endif

endmodule
