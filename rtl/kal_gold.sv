// Gold sequence of TS 38.211 clause 5.2.1, eight bits per step, started by a jump-ahead from constants.
module kal_gold
  import kal_pkg::*;
  import kal_tables_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            i_load,
    input  logic [              GOLD_W-1:0] i_c_init,
    input  logic [$clog2(GOLD_OFFSETS)-1:0] i_offset,
    input  logic                            i_step,
    output logic [       LLRS_PER_BEAT-1:0] o_bits
);

  logic [GOLD_W-1:0] x1_r;
  logic [GOLD_W-1:0] x2_r;
  logic [GOLD_W-1:0] x2_start;
  logic [GOLD_W+LLRS_PER_BEAT-1:0] x1_ext;
  logic [GOLD_W+LLRS_PER_BEAT-1:0] x2_ext;

  // JUMP AHEAD
  // Bit i of a state is x(n + i), so the first eight outputs of a state are its low bits.
  always_comb begin
    for (int i = 0; i < GOLD_W; i++) x2_start[i] = ^(GOLD_X2_JUMP[i_offset][i] & i_c_init);
  end

  // EIGHT STEPS
  always_comb begin
    x1_ext = {{LLRS_PER_BEAT{1'b0}}, x1_r};
    x2_ext = {{LLRS_PER_BEAT{1'b0}}, x2_r};
    for (int j = 0; j < LLRS_PER_BEAT; j++) begin
      x1_ext[GOLD_W+j] = x1_ext[j+3] ^ x1_ext[j];
      x2_ext[GOLD_W+j] = x2_ext[j+3] ^ x2_ext[j+2] ^ x2_ext[j+1] ^ x2_ext[j];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      x1_r <= '0;
      x2_r <= '0;
    end else if (i_load) begin
      x1_r <= GOLD_X1_STATE[i_offset];
      x2_r <= x2_start;
    end else if (i_step) begin
      x1_r <= x1_ext[GOLD_W+LLRS_PER_BEAT-1:LLRS_PER_BEAT];
      x2_r <= x2_ext[GOLD_W+LLRS_PER_BEAT-1:LLRS_PER_BEAT];
    end
  end

  assign o_bits = x1_r[LLRS_PER_BEAT-1:0] ^ x2_r[LLRS_PER_BEAT-1:0];

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) !(i_load && i_step));
  assert property (@(posedge clk) disable iff (!rst_n) $past(i_load) |-> x1_r != '0);
`endif

endmodule
