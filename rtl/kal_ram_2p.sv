// Two-port 256x32 SRAM with one write port, one read port and bit mask.
module kal_ram_2p #(
    parameter int unsigned ADDR_W = 8,
    parameter int unsigned DATA_W = 32
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [DATA_W-1:0] i_wr_data,
    input  logic [DATA_W-1:0] i_wr_mask,  // bit i set: bit i is written
    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [DATA_W-1:0] o_rd_data,
    output logic              o_rd_valid
);

  logic              read_done_r;
  logic [DATA_W-1:0] unused_write_dout;

  // MACRO
  // Port A only writes and port B only reads. The read data comes straight from the macro (about 5.3 ns
  // clock-to-output at the slow corner), so it is valid in the cycle after the request and held until the next read.
  RM_IHPSG13_2P_256x32_c2_bm_bist u_macro (
      .A_CLK      (clk),
      .A_MEN      (i_wr_en),
      .A_WEN      (i_wr_en),
      .A_REN      (1'b0),
      .A_ADDR     (i_wr_addr),
      .A_DIN      (i_wr_data),
      .A_DLY      (1'b1),
      .A_DOUT     (unused_write_dout),
      .A_BM       (i_wr_mask),
      .A_BIST_CLK (1'b0),
      .A_BIST_EN  (1'b0),
      .A_BIST_MEN (1'b0),
      .A_BIST_WEN (1'b0),
      .A_BIST_REN (1'b0),
      .A_BIST_ADDR('0),
      .A_BIST_DIN ('0),
      .A_BIST_BM  ('0),
      .B_CLK      (clk),
      .B_MEN      (i_rd_en),
      .B_WEN      (1'b0),
      .B_REN      (i_rd_en),
      .B_ADDR     (i_rd_addr),
      .B_DIN      ('0),
      .B_DLY      (1'b1),
      .B_DOUT     (o_rd_data),
      .B_BM       ('0),
      .B_BIST_CLK (1'b0),
      .B_BIST_EN  (1'b0),
      .B_BIST_MEN (1'b0),
      .B_BIST_WEN (1'b0),
      .B_BIST_REN (1'b0),
      .B_BIST_ADDR('0),
      .B_BIST_DIN ('0),
      .B_BIST_BM  ('0)
  );

  // READ VALID
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_done_r <= 1'b0;
    end else begin
      read_done_r <= i_rd_en;
    end
  end

  assign o_rd_valid = read_done_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (ADDR_W == 8 && DATA_W == 32)
    else $fatal(1, "kal_ram_2p: the macro is 256x32");
  end

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({i_wr_en, i_rd_en}));
  assert property (@(posedge clk) disable iff (!rst_n) i_wr_en |-> !$isunknown({i_wr_addr, i_wr_mask}));
  assert property (@(posedge clk) disable iff (!rst_n) i_rd_en |-> !$isunknown(i_rd_addr));

  // The macro does not define a read of the word being written through the other port.
  assert property (@(posedge clk) disable iff (!rst_n) i_wr_en && i_rd_en |-> i_wr_addr != i_rd_addr);
`endif

endmodule
