// Cover points of the decoder schedule.
module kal_dec_cover
  import kal_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic i_abort,
    input logic o_idle,
    input logic o_done,
    input logic o_sort_valid,
    input logic i_sort_valid,
    input logic o_sort_flush
);
  logic leaf_in_flight_r;

  // Set from the sort request to its survivors, so an abort in between lands inside a leaf.
  always_ff @(posedge clk) begin
    if (!rst_n || o_done || o_sort_flush || i_sort_valid) leaf_in_flight_r <= 1'b0;
    else if (o_sort_valid) leaf_in_flight_r <= 1'b1;
  end

  // COVER POINTS
  dec_abort_mid_leaf :
  cover property (@(posedge clk) disable iff (!rst_n) i_abort && !o_idle && leaf_in_flight_r);
endmodule

bind kal_dec kal_dec_cover u_kal_dec_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .i_abort     (i_abort),
    .o_idle      (o_idle),
    .o_done      (o_done),
    .o_sort_valid(o_sort_valid),
    .i_sort_valid(i_sort_valid),
    .o_sort_flush(o_sort_flush)
);
