// Behavioural model of the IHP SG13G2 2048x64 single-port SRAM macro with bit mask and BIST port.
module RM_IHPSG13_1P_2048x64_c2_bm_bist (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [10:0] A_ADDR,
    input  logic [63:0] A_DIN,
    input  logic        A_DLY,
    output logic [63:0] A_DOUT,
    input  logic [63:0] A_BM,
    input  logic        A_BIST_CLK,
    input  logic        A_BIST_EN,
    input  logic        A_BIST_MEN,
    input  logic        A_BIST_WEN,
    input  logic        A_BIST_REN,
    input  logic [10:0] A_BIST_ADDR,
    input  logic [63:0] A_BIST_DIN,
    input  logic [63:0] A_BIST_BM
);

  localparam int unsigned WORDS = 2048;

  logic [63:0] memory  [WORDS];
  logic [63:0] dout_r;
  logic        clock;
  logic        enable;
  logic        write;
  logic        read;
  logic [10:0] address;
  logic [63:0] data;
  logic [63:0] mask;
  logic [63:0] merged;

  // BIST SELECT
  assign clock   = A_BIST_EN ? A_BIST_CLK : A_CLK;
  assign enable  = A_BIST_EN ? A_BIST_MEN : A_MEN;
  assign write   = A_BIST_EN ? A_BIST_WEN : A_WEN;
  assign read    = A_BIST_EN ? A_BIST_REN : A_REN;
  assign address = A_BIST_EN ? A_BIST_ADDR : A_ADDR;
  assign data    = A_BIST_EN ? A_BIST_DIN : A_DIN;
  assign mask    = A_BIST_EN ? A_BIST_BM : A_BM;

  // ARRAY
  // A write with read enabled also returns the merged word, as the macro does.
  assign merged  = (memory[address] & ~mask) | (data & mask);

  always_ff @(posedge clock) begin
    if (enable && write) begin
      memory[address] <= merged;
      if (read) dout_r <= merged;
    end else if (enable && read) begin
      dout_r <= memory[address];
    end
  end

  assign A_DOUT = dout_r;

  // ASSERTIONS
  assert property (@(posedge clock) A_DLY);
  assert property (@(posedge clock) enable && (write || read) |-> !$isunknown(address));

endmodule
