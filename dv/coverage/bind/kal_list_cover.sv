// Cover points of the list manager state after a leaf.
module kal_list_cover
  import kal_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         i_init,
    input core_att_t    i_att,
    input logic         o_trace_valid,
    input core_trace_t  o_trace,
    input logic         o_status_valid,
    input logic         o_all_failed,
    input logic         o_gate_exceeded,
    input core_stop_t   o_stop,
    input logic         o_final_valid,
    input core_result_t o_final
);
  logic [LOG_N_W-1:0] log2_n_r;
  logic last_leaf;
  logic pm_saturated;
  logic two_rntis;
  logic [PATH_W-1:0] lowest_unfailed;
  logic [PATH_W-1:0] lowest_passed;

  always_ff @(posedge clk) begin
    if (!rst_n) log2_n_r <= '0;
    else if (i_init) log2_n_r <= i_att.log2_n;
  end

  // TRACE CONDITIONS
  always_comb begin
    last_leaf = o_trace.leaf == LEAF_IDX_W'((1 << (log2_n_r - LOG_N_W'(STAGE_LEAF))) - 1);
    pm_saturated = 1'b0;
    two_rntis = 1'b0;
    lowest_unfailed = '0;
    lowest_passed = '0;
    for (int i = L_MAX - 1; i >= 0; i--) begin
      if (o_trace.active[i] && !o_trace.failed[i]) lowest_unfailed = PATH_W'(i);
      if (o_trace.active[i] && !o_trace.failed[i] && o_trace.alive[i] != '0) lowest_passed = PATH_W'(i);
    end
    for (int i = 0; i < L_MAX; i++) begin
      if (o_trace.active[i] && o_trace.pm[i] == PM_W'(PM_MAX)) pm_saturated = 1'b1;
      for (int j = i + 1; j < L_MAX; j++) begin
        if (o_trace.active[i] && o_trace.active[j] && !o_trace.failed[i] && !o_trace.failed[j] &&
            o_trace.alive[i] != '0 && o_trace.alive[j] != '0 && (o_trace.alive[i] & o_trace.alive[j]) == '0) begin
          two_rntis = 1'b1;
        end
      end
    end
  end

  // COVER POINTS
  list_pm_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) o_trace_valid && pm_saturated);
  list_offset_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) o_trace_valid && o_trace.offset == OFFSET_W'(ABS_MAX));
  list_two_rntis_two_paths :
  cover property (@(posedge clk) disable iff (!rst_n) o_trace_valid && last_leaf && two_rntis);

  // The metric order differs from the path order at the end or at a gated stop
  list_winner_not_lowest :
  cover property (@(posedge clk) disable iff (!rst_n)
    o_final_valid && o_final.status inside {ATT_HIT, ATT_GATED} && o_final.path != lowest_passed);
  list_winner_saturated :
  cover property (@(posedge clk) disable iff (!rst_n)
    o_final_valid && o_final.status == ATT_GATED && o_trace.pm[o_final.path] == PM_W'(PM_MAX));
  list_gated_stop_not_lowest :
  cover property (@(posedge clk) disable iff (!rst_n)
    o_status_valid && o_gate_exceeded && !o_all_failed && o_stop.path != lowest_unfailed);
endmodule

bind kal_list kal_list_cover u_kal_list_cover (
    .clk            (clk),
    .rst_n          (rst_n),
    .i_init         (i_init),
    .i_att          (i_att),
    .o_trace_valid  (o_trace_valid),
    .o_trace        (o_trace),
    .o_status_valid (o_status_valid),
    .o_all_failed   (o_all_failed),
    .o_gate_exceeded(o_gate_exceeded),
    .o_stop         (o_stop),
    .o_final_valid  (o_final_valid),
    .o_final        (o_final)
);
