// Behavioural model of the IHP SG13G2 256x32 two-port SRAM macro with bit mask and BIST ports.
module RM_IHPSG13_2P_256x32_c2_bm_bist (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [ 7:0] A_ADDR,
    input  logic [31:0] A_DIN,
    input  logic        A_DLY,
    output logic [31:0] A_DOUT,
    input  logic [31:0] A_BM,
    input  logic        A_BIST_CLK,
    input  logic        A_BIST_EN,
    input  logic        A_BIST_MEN,
    input  logic        A_BIST_WEN,
    input  logic        A_BIST_REN,
    input  logic [ 7:0] A_BIST_ADDR,
    input  logic [31:0] A_BIST_DIN,
    input  logic [31:0] A_BIST_BM,
    input  logic        B_CLK,
    input  logic        B_MEN,
    input  logic        B_WEN,
    input  logic        B_REN,
    input  logic [ 7:0] B_ADDR,
    input  logic [31:0] B_DIN,
    input  logic        B_DLY,
    output logic [31:0] B_DOUT,
    input  logic [31:0] B_BM,
    input  logic        B_BIST_CLK,
    input  logic        B_BIST_EN,
    input  logic        B_BIST_MEN,
    input  logic        B_BIST_WEN,
    input  logic        B_BIST_REN,
    input  logic [ 7:0] B_BIST_ADDR,
    input  logic [31:0] B_BIST_DIN,
    input  logic [31:0] B_BIST_BM
);

  localparam int unsigned WORDS = 256;

  logic [31:0] memory    [WORDS];
  logic [31:0] a_dout_r;
  logic [31:0] b_dout_r;
  logic        a_clock;
  logic        a_enable;
  logic        a_write;
  logic        a_read;
  logic [ 7:0] a_address;
  logic [31:0] a_merged;
  logic        b_clock;
  logic        b_enable;
  logic        b_write;
  logic        b_read;
  logic [ 7:0] b_address;
  logic [31:0] b_merged;

  // BIST SELECT
  assign a_clock = A_BIST_EN ? A_BIST_CLK : A_CLK;
  assign a_enable = A_BIST_EN ? A_BIST_MEN : A_MEN;
  assign a_write = A_BIST_EN ? A_BIST_WEN : A_WEN;
  assign a_read = A_BIST_EN ? A_BIST_REN : A_REN;
  assign a_address = A_BIST_EN ? A_BIST_ADDR : A_ADDR;
  assign a_merged  = A_BIST_EN ? (memory[a_address] & ~A_BIST_BM) | (A_BIST_DIN & A_BIST_BM)
                               : (memory[a_address] & ~A_BM) | (A_DIN & A_BM);

  assign b_clock = B_BIST_EN ? B_BIST_CLK : B_CLK;
  assign b_enable = B_BIST_EN ? B_BIST_MEN : B_MEN;
  assign b_write = B_BIST_EN ? B_BIST_WEN : B_WEN;
  assign b_read = B_BIST_EN ? B_BIST_REN : B_REN;
  assign b_address = B_BIST_EN ? B_BIST_ADDR : B_ADDR;
  assign b_merged  = B_BIST_EN ? (memory[b_address] & ~B_BIST_BM) | (B_BIST_DIN & B_BIST_BM)
                               : (memory[b_address] & ~B_BM) | (B_DIN & B_BM);

  // PORT A
  // Both ports write one array, so the port processes are plain always blocks.
  always @(posedge a_clock) begin
    if (a_enable && a_write) begin
      memory[a_address] <= a_merged;
      if (a_read) a_dout_r <= a_merged;
    end else if (a_enable && a_read) begin
      a_dout_r <= memory[a_address];
    end
  end

  // PORT B
  always @(posedge b_clock) begin
    if (b_enable && b_write) begin
      memory[b_address] <= b_merged;
      if (b_read) b_dout_r <= b_merged;
    end else if (b_enable && b_read) begin
      b_dout_r <= memory[b_address];
    end
  end

  assign A_DOUT = a_dout_r;
  assign B_DOUT = b_dout_r;

  // ASSERTIONS
  assert property (@(posedge a_clock) A_DLY);
  assert property (@(posedge b_clock) B_DLY);
  assert property (@(posedge a_clock) a_enable && (a_write || a_read) |-> !$isunknown(a_address));
  assert property (@(posedge b_clock) b_enable && (b_write || b_read) |-> !$isunknown(b_address));

endmodule
