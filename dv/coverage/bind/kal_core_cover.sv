// Cover points of the decoder core outcomes.
module kal_core_cover
  import kal_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         i_start,
    input core_att_t    i_att,
    input logic         i_abort,
    input logic         o_idle,
    input logic         o_done,
    input core_result_t o_result,
    input logic         o_trace_valid,
    input core_trace_t  o_trace
);
  logic [ LOG_N_W-1:0] log2_n_r;
  logic [LEAF_IDX_W:0] info_leaves_r;

  // ATTEMPT SHAPE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      log2_n_r <= '0;
      info_leaves_r <= '0;
    end else if (i_start && o_idle) begin
      log2_n_r <= i_att.log2_n;
      info_leaves_r <= '0;
    end else if (o_trace_valid && !o_trace.frozen) begin
      info_leaves_r <= info_leaves_r + 1'b1;
    end
  end

  // COVER POINTS
  core_hit :
  cover property (@(posedge clk) disable iff (!rst_n) o_done && o_result.status == ATT_HIT);
  core_early_stop :
  cover property (@(posedge clk) disable iff (!rst_n) o_done && o_result.status == ATT_EARLY_STOP);
  core_gated :
  cover property (@(posedge clk) disable iff (!rst_n) o_done && o_result.status == ATT_GATED);
  core_shadowed :
  cover property (@(posedge clk) disable iff (!rst_n) o_done && o_result.status == ATT_NO_HIT && o_result.shadowed);
  core_multi_hit :
  cover property (@(posedge clk) disable iff (!rst_n) o_done && o_result.status == ATT_HIT && o_result.multi);
  core_abort_running :
  cover property (@(posedge clk) disable iff (!rst_n) i_abort && !o_idle);
  core_n32_one_info_leaf :
  cover property (@(posedge clk) disable iff (!rst_n)
    o_done && o_result.status == ATT_HIT && log2_n_r == LOG_N_W'(LOG_N_MIN) && info_leaves_r == 1);
endmodule

bind kal_core kal_core_cover u_kal_core_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .i_start      (i_start),
    .i_att        (i_att),
    .i_abort      (i_abort),
    .o_idle       (o_idle),
    .o_done       (o_done),
    .o_result     (o_result),
    .o_trace_valid(o_trace_valid),
    .o_trace      (o_trace)
);
