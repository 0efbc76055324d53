// One sign-magnitude f/g element of the tree array.
module kal_fg
  import kal_pkg::*;
(
    input  llr_t i_a,
    input  llr_t i_b,
    input  logic i_is_g,
    input  logic i_beta,
    output llr_t o_llr
);

  logic             a_sign;  // sign of a after the partial-sum flip
  logic [  MAG_W:0] sum;
  logic [  MAG_W:0] diff;  // b - a, top bit is the borrow
  logic [MAG_W-1:0] diff_rev;  // a - b
  logic             a_larger;
  logic             a_zero;
  logic             b_zero;
  logic             mag_equal;
  logic             zero;
  logic             sign;
  logic [MAG_W-1:0] mag;

  // MAGNITUDE ARITHMETIC
  assign a_sign = i_a.sign ^ (i_is_g & i_beta);
  assign sum = {1'b0, i_b.mag} + {1'b0, i_a.mag};
  assign diff = {1'b0, i_b.mag} - {1'b0, i_a.mag};
  assign diff_rev = i_a.mag - i_b.mag;
  assign a_larger = diff[MAG_W];

  // Zero is detected on the inputs rather than on the result, to keep the
  // sign off the adder's carry path.
  assign a_zero = i_a.mag == '0;
  assign b_zero = i_b.mag == '0;
  assign mag_equal = i_a.mag == i_b.mag;

  // RESULT SELECT
  always_comb begin
    if (!i_is_g) begin
      sign = i_a.sign ^ i_b.sign;
      mag  = a_larger ? i_b.mag : i_a.mag;
      zero = a_zero | b_zero;
    end else if (a_sign == i_b.sign) begin
      sign = i_b.sign;
      mag  = sum[MAG_W] ? MAG_W'(MAG_MAX) : sum[MAG_W-1:0];
      zero = a_zero & b_zero;
    end else begin
      sign = a_larger ? a_sign : i_b.sign;
      mag  = a_larger ? diff_rev : diff[MAG_W-1:0];
      zero = mag_equal;
    end
  end

  assign o_llr.sign = sign & ~zero;
  assign o_llr.mag  = mag;

endmodule
