// Cover points of rate recovery.
module kal_rrec_cover
  import kal_pkg::*;
  import kal_llr_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         i_start,
    input logic     [          E_W-1:0] i_e,
    input logic     [      LOG_N_W-1:0] i_log2_n,
    input rm_mode_e                     i_rm_mode,
    input logic                         o_idle,
    input logic                         i_llr_valid,
    input nllr_t    [LLRS_PER_BEAT-1:0] i_llr,
    input logic                         o_done,
    input logic                         o_erased
);
  localparam int unsigned ZERO_W = E_W + 1;

  rm_mode_e mode_r;
  logic [E_W-1:0] e_r;
  logic two_copies_r;
  logic [ZERO_W-1:0] zeros_r;
  logic [3:0] beat_zeros;

  always_comb begin
    beat_zeros = '0;
    for (int i = 0; i < LLRS_PER_BEAT; i++) beat_zeros += 4'(i_llr[i].mag == '0);
  end

  // ATTEMPT SHAPE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mode_r <= RM_REPEAT;
      e_r <= '0;
      two_copies_r <= 1'b0;
      zeros_r <= '0;
    end else if (i_start && o_idle) begin
      mode_r <= i_rm_mode;
      e_r <= i_e;
      two_copies_r <= (ZERO_W'(i_e) >> i_log2_n) >= ZERO_W'(2);
      zeros_r <= '0;
    end else if (i_llr_valid) begin
      zeros_r <= zeros_r + ZERO_W'(beat_zeros);
    end
  end

  // COVER POINTS
  rrec_repeat :
  cover property (@(posedge clk) disable iff (!rst_n) o_done && mode_r == RM_REPEAT);
  rrec_puncture :
  cover property (@(posedge clk) disable iff (!rst_n) o_done && mode_r == RM_PUNCTURE);
  rrec_shorten :
  cover property (@(posedge clk) disable iff (!rst_n) o_done && mode_r == RM_SHORTEN);
  rrec_repeat_half_erased :
  cover property (@(posedge clk) disable iff (!rst_n)
    o_done && !o_erased && mode_r == RM_REPEAT && two_copies_r && (zeros_r << 1) >= ZERO_W'(e_r));
  rrec_sparse_erased :
  cover property (@(posedge clk) disable iff (!rst_n) o_done && o_erased);
endmodule

bind kal_rrec kal_rrec_cover u_kal_rrec_cover (
    .clk        (clk),
    .rst_n      (rst_n),
    .i_start    (i_start),
    .i_e        (i_e),
    .i_log2_n   (i_log2_n),
    .i_rm_mode  (i_rm_mode),
    .o_idle     (o_idle),
    .i_llr_valid(i_llr_valid),
    .i_llr      (i_llr),
    .o_done     (o_done),
    .o_erased   (o_erased)
);
