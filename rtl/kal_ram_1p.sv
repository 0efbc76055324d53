// Single-port 2048x64 SRAM with bit mask and a registered read.
module kal_ram_1p #(
    parameter int unsigned ADDR_W = 11,
    parameter int unsigned DATA_W = 64
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              i_req,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [DATA_W-1:0] i_wdata,
    input  logic [DATA_W-1:0] i_wmask,  // bit i set: bit i is written
    output logic [DATA_W-1:0] o_rdata,
    output logic              o_rvalid
);

  logic              macro_read;
  logic              macro_write;
  logic [DATA_W-1:0] macro_dout;
  logic              read_issued_r;
  logic              read_done_r;
  logic [DATA_W-1:0] rdata_r;

  assign macro_read  = i_req && !i_we;
  assign macro_write = i_req && i_we;

  // MACRO
  // The macro's slow-corner clock-to-output is about 9 ns, so its output is registered here before any logic.
  RM_IHPSG13_1P_2048x64_c2_bm_bist u_macro (
      .A_CLK      (clk),
      .A_MEN      (i_req),
      .A_WEN      (macro_write),
      .A_REN      (macro_read),
      .A_ADDR     (i_addr),
      .A_DIN      (i_wdata),
      .A_DLY      (1'b1),
      .A_DOUT     (macro_dout),
      .A_BM       (i_wmask),
      .A_BIST_CLK (1'b0),
      .A_BIST_EN  (1'b0),
      .A_BIST_MEN (1'b0),
      .A_BIST_WEN (1'b0),
      .A_BIST_REN (1'b0),
      .A_BIST_ADDR('0),
      .A_BIST_DIN ('0),
      .A_BIST_BM  ('0)
  );

  // READ PIPELINE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_issued_r <= 1'b0;
      read_done_r   <= 1'b0;
    end else begin
      read_issued_r <= macro_read;
      read_done_r   <= read_issued_r;
    end
  end

  always_ff @(posedge clk) begin
    if (read_issued_r) rdata_r <= macro_dout;
  end

  assign o_rdata  = rdata_r;
  assign o_rvalid = read_done_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (ADDR_W == 11 && DATA_W == 64)
    else $fatal(1, "kal_ram_1p: the macro is 2048x64");
  end

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(i_req));
  assert property (@(posedge clk) disable iff (!rst_n) i_req |-> !$isunknown({i_we, i_addr}));
  assert property (@(posedge clk) disable iff (!rst_n) macro_write |-> !$isunknown(i_wmask));
  assert property (@(posedge clk) disable iff (!rst_n) macro_read |=> ##1 o_rvalid);
  assert property (@(posedge clk) disable iff (!rst_n) o_rvalid |-> !$isunknown(o_rdata));
`endif

endmodule
