// Cover points of the UCI output buffer.
module kal_enc_out_cover (
    input logic clk,
    input logic rst_n,
    input logic m_axis_uci_tvalid,
    input logic m_axis_uci_tready
);
  localparam int unsigned LONG_STALL = 64;

  logic [6:0] stall_r;

  always_ff @(posedge clk) begin
    if (!rst_n || !m_axis_uci_tvalid || m_axis_uci_tready) stall_r <= '0;
    else if (stall_r != 7'(LONG_STALL)) stall_r <= stall_r + 1'b1;
  end

  // COVER POINTS
  enc_out_long_stall :
  cover property (@(posedge clk) disable iff (!rst_n) stall_r == 7'(LONG_STALL));
endmodule

bind kal_enc_out kal_enc_out_cover u_kal_enc_out_cover (
    .clk              (clk),
    .rst_n            (rst_n),
    .m_axis_uci_tvalid(m_axis_uci_tvalid),
    .m_axis_uci_tready(m_axis_uci_tready)
);
