// Extension metrics of every leaf pattern of every path.
module kal_leaf
  import kal_pkg::*;
#(
    parameter int unsigned L = L_MAX
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic                                              i_valid,
    input  llr_t [    L_MAX-1:0][    LEAF_BITS-1:0]           i_llr,
    input  logic [    L_MAX-1:0][         PM_W-1:0]           i_pm,
    input  logic [    L_MAX-1:0]                              i_active,
    input  logic [LEAF_BITS-1:0]                              i_frozen_bits,
    output logic                                              o_valid,
    output logic [    L_MAX-1:0][LEAF_PATTERNS-1:0][PM_W-1:0] o_ext_metric,
    output logic [    L_MAX-1:0][LEAF_PATTERNS-1:0]           o_ext_valid
);

  localparam int unsigned SUM_W = PM_W + 1;  // PM_MAX + 4 * MAG_MAX fits

  typedef logic [SUM_W-1:0] sum_t;

  typedef struct packed {
    sum_t sum;
    sum_t carry;
  } csa_t;

  // 3:2 CARRY-SAVE ROW
  function automatic csa_t carry_save(input sum_t a, input sum_t b, input sum_t c);
    csa_t result;
    result.sum = a ^ b ^ c;
    result.carry = {
      (a[SUM_W-2:0] & b[SUM_W-2:0]) | (a[SUM_W-2:0] & c[SUM_W-2:0]) | (b[SUM_W-2:0] & c[SUM_W-2:0]), 1'b0
    };
    return result;
  endfunction

  // CODEWORD OF A PATTERN
  // Bit i of the result is x_i, and pattern bit 3 - i is u_i.
  function automatic logic [LEAF_BITS-1:0] leaf_codeword(input logic [PATTERN_W-1:0] pattern);
    logic [LEAF_BITS-1:0] u;
    logic [LEAF_BITS-1:0] x;
    for (int i = 0; i < LEAF_BITS; i++) u[i] = pattern[LEAF_BITS-1-i];
    x[0] = u[0] ^ u[1] ^ u[2] ^ u[3];
    x[1] = u[1] ^ u[3];
    x[2] = u[2] ^ u[3];
    x[3] = u[3];
    return x;
  endfunction

  // PATTERN VALIDITY
  logic [LEAF_PATTERNS-1:0] pattern_free;

  always_comb begin
    for (int p = 0; p < LEAF_PATTERNS; p++) begin
      pattern_free[p] = 1'b1;
      for (int i = 0; i < LEAF_BITS; i++) begin
        if (i_frozen_bits[i] && p[LEAF_BITS-1-i]) pattern_free[p] = 1'b0;
      end
    end
  end

  // EXTENSION METRICS
  logic [L_MAX-1:0][LEAF_PATTERNS-1:0][PM_W-1:0] ext_metric_nxt;
  logic [L_MAX-1:0][LEAF_PATTERNS-1:0]           ext_valid_nxt;

  for (genvar l = 0; l < L_MAX; l++) begin : g_path
    if (l < L) begin : g_live
      for (genvar p = 0; p < LEAF_PATTERNS; p++) begin : g_pattern
        localparam logic [LEAF_BITS-1:0] CODEWORD = leaf_codeword(PATTERN_W'(p));

        sum_t [LEAF_BITS-1:0] addend;
        csa_t                 row1;
        csa_t                 row2;
        csa_t                 row3;
        sum_t                 total;

        // Penalty addends
        always_comb begin
          for (int i = 0; i < LEAF_BITS; i++) begin
            if (i_llr[l][i].sign != CODEWORD[i]) addend[i] = sum_t'(i_llr[l][i].mag);
            else addend[i] = '0;
          end
        end

        // Balanced tree of three carry-save rows and one adder
        assign row1 = carry_save(addend[0], addend[1], addend[2]);
        assign row2 = carry_save(row1.sum, row1.carry, addend[3]);
        assign row3 = carry_save(row2.sum, row2.carry, sum_t'(i_pm[l]));
        assign total = row3.sum + row3.carry;

        assign ext_metric_nxt[l][p] = total[SUM_W-1] ? PM_W'(PM_MAX) : total[PM_W-1:0];
        assign ext_valid_nxt[l][p] = i_active[l] && pattern_free[p];
      end
    end else begin : g_idle
      assign ext_metric_nxt[l] = '0;
      assign ext_valid_nxt[l]  = '0;
    end
  end

  // OUTPUT REGISTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      o_valid     <= 1'b0;
      o_ext_valid <= '0;
    end else begin
      o_valid     <= i_valid;
      o_ext_valid <= ext_valid_nxt;
    end
  end

  always_ff @(posedge clk) begin
    o_ext_metric <= ext_metric_nxt;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [L-1:0][PM_W-1:0] seen_pm_r;
  logic [L-1:0]           seen_active_r;
  logic                   seen_valid_r;

  always_ff @(posedge clk) begin
    seen_pm_r     <= i_pm[L-1:0];
    seen_active_r <= i_active[L-1:0];
    seen_valid_r  <= i_valid;
  end

  for (genvar l = 0; l < L; l++) begin : g_check_path
    for (genvar p = 0; p < LEAF_PATTERNS; p++) begin : g_check_pattern
      assert property (@(posedge clk) disable iff (!rst_n)
          o_valid |-> o_ext_metric[l][p] >= seen_pm_r[l] &&
          o_ext_metric[l][p] - seen_pm_r[l] <= PM_W'(LEAF_BITS * MAG_MAX))
      else $error("extension metric of path %0d, pattern %0d outside its leaf window", l, p);

      assert property (@(posedge clk) disable iff (!rst_n) o_ext_valid[l][p] |-> seen_active_r[l])
      else $error("extension of inactive path %0d is valid", l);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) o_valid |-> seen_valid_r)
  else $error("leaf output without input");
`endif

endmodule
