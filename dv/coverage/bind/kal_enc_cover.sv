// Cover points of the UCI encoder.
module kal_enc_cover
  import kal_pkg::*;
  import kal_enc_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               o_uci_done,
    input logic               two_blocks_r,
    input logic [A_UCI_W-1:0] a_r,
    input logic [    E_W-1:0] e_r
);
  logic [E_W-1:0] e_block;

  assign e_block = e_r >> 1;

  // COVER POINTS
  enc_two_blocks :
  cover property (@(posedge clk) disable iff (!rst_n) o_uci_done && two_blocks_r);
  enc_two_blocks_odd_a :
  cover property (@(posedge clk) disable iff (!rst_n) o_uci_done && two_blocks_r && a_r[0]);
  enc_two_blocks_odd_e :
  cover property (@(posedge clk) disable iff (!rst_n) o_uci_done && two_blocks_r && e_r[0]);
  enc_block_inside_word :
  cover property (@(posedge clk) disable iff (!rst_n) o_uci_done && two_blocks_r && e_block[OUT_BIT_W-1:0] != '0);
endmodule

bind kal_enc kal_enc_cover u_kal_enc_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .o_uci_done  (o_uci_done),
    .two_blocks_r(two_blocks_r),
    .a_r         (a_r),
    .e_r         (e_r)
);
