// Test harness of kal_list that holds its reset from time 0 until the testbench's own reset.
module kal_list_tb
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
    output logic                                                      o_final_valid,
    output core_result_t                                              o_final,
    output logic                                                      o_trace_valid,
    output core_trace_t                                               o_trace
);

  // RESET HOLD
  // The simulator evaluates the clocked assertions once at time 0 on the random initial state, before cocotb
  // drives rst_n. The list manager therefore sees reset from time 0 until the first clock edge with rst_n low.
  logic reset_seen;
  logic list_rst_n;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen = 1'b1;
  end

  assign list_rst_n = rst_n && reset_seen;

  // DEVICE UNDER TEST
  kal_list #(
      .L        (L),
      .LOG_N_MAX(LOG_N_MAX)
  ) u_list (
      .clk               (clk),
      .rst_n             (list_rst_n),
      .i_init            (i_init),
      .i_att             (i_att),
      .i_crc_idx         (i_crc_idx),
      .i_op_wr           (i_op_wr),
      .i_op_wr_stage     (i_op_wr_stage),
      .i_beta_rd         (i_beta_rd),
      .i_beta_stage      (i_beta_stage),
      .i_beta_chunk      (i_beta_chunk),
      .o_beta            (o_beta),
      .i_leaf_valid      (i_leaf_valid),
      .i_leaf_frozen     (i_leaf_frozen),
      .i_leaf_idx        (i_leaf_idx),
      .i_leaf_frozen_bits(i_leaf_frozen_bits),
      .i_leaf_store_stage(i_leaf_store_stage),
      .i_leaf_last       (i_leaf_last),
      .i_frozen_metric   (i_frozen_metric),
      .i_surv_valid      (i_surv_valid),
      .i_surv_parent     (i_surv_parent),
      .i_surv_pattern    (i_surv_pattern),
      .i_surv_metric     (i_surv_metric),
      .o_ptr             (o_ptr),
      .o_pm              (o_pm),
      .o_active          (o_active),
      .o_status_valid    (o_status_valid),
      .o_all_failed      (o_all_failed),
      .o_gate_exceeded   (o_gate_exceeded),
      .o_final_valid     (o_final_valid),
      .o_final           (o_final),
      .o_trace_valid     (o_trace_valid),
      .o_trace           (o_trace)
  );

endmodule
