// Cover points of the candidate read-out.
module kal_llr_norm_cover (
    input logic clk,
    input logic rst_n,
    input logic i_abort,
    input logic o_idle,
    input logic o_verdict_valid,
    input logic o_all_zero,
    input logic o_erased
);
  // COVER POINTS
  norm_all_zero :
  cover property (@(posedge clk) disable iff (!rst_n) o_verdict_valid && o_all_zero);
  norm_erased :
  cover property (@(posedge clk) disable iff (!rst_n) o_verdict_valid && o_erased && !o_all_zero);
  norm_abort_reading :
  cover property (@(posedge clk) disable iff (!rst_n) i_abort && !o_idle);
endmodule

bind kal_llr_norm kal_llr_norm_cover u_kal_llr_norm_cover (
    .clk            (clk),
    .rst_n          (rst_n),
    .i_abort        (i_abort),
    .o_idle         (o_idle),
    .o_verdict_valid(o_verdict_valid),
    .o_all_zero     (o_all_zero),
    .o_erased       (o_erased)
);
