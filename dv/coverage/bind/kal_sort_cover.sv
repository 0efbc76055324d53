// Cover points of the survivor sort.
module kal_sort_cover
  import kal_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             i_valid,
    input logic [LIST_LOG2_W-1:0]           i_list_log2,
    input logic                             i_flush,
    input logic                             o_valid,
    input logic [      L_MAX-1:0]           o_surv_valid,
    input logic [      L_MAX-1:0][PM_W-1:0] o_surv_metric
);
  logic [SORT_LATENCY-1:0] in_flight_r;
  logic tie;

  always_ff @(posedge clk) begin
    if (!rst_n) in_flight_r <= '0;
    else in_flight_r <= {in_flight_r[SORT_LATENCY-2:0], i_valid};
  end

  always_comb begin
    tie = 1'b0;
    for (int i = 0; i < L_MAX - 1; i++) begin
      if (o_surv_valid[i] && o_surv_valid[i+1] && o_surv_metric[i] == o_surv_metric[i+1]) tie = 1'b1;
    end
  end

  // COVER POINTS
  sort_list2 :
  cover property (@(posedge clk) disable iff (!rst_n) i_valid && i_list_log2 == LIST_LOG2_W'(1));
  sort_list4 :
  cover property (@(posedge clk) disable iff (!rst_n) i_valid && i_list_log2 == LIST_LOG2_W'(2));
  sort_list8 :
  cover property (@(posedge clk) disable iff (!rst_n) i_valid && i_list_log2 == LIST_LOG2_W'(3));
  sort_metric_tie :
  cover property (@(posedge clk) disable iff (!rst_n) o_valid && tie);
  sort_short_list :
  cover property (@(posedge clk) disable iff (!rst_n) o_valid && !o_surv_valid[1]);
  sort_flush_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) i_flush && in_flight_r != '0);
endmodule

bind kal_sort kal_sort_cover u_kal_sort_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .i_valid      (i_valid),
    .i_list_log2  (i_list_log2),
    .i_flush      (i_flush),
    .o_valid      (o_valid),
    .o_surv_valid (o_surv_valid),
    .o_surv_metric(o_surv_metric)
);
