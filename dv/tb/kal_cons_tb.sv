// Test harness of kal_cons that holds its reset from time 0 until the testbench's own reset.
module kal_cons_tb
  import kal_pkg::*;
#(
    parameter int unsigned LOG_N_MAX = LOG_N_MAX_UL
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       i_srch_build,
    input  logic         [    N_W-1:0] i_srch_k,
    input  logic         [    E_W-1:0] i_srch_e,
    input  logic         [LOG_N_W-1:0] i_srch_log2_n,
    input  logic         [        1:0] i_srch_n_pc,
    input  logic                       i_srch_n_pc_wm,
    input  logic                       i_srch_crc_il,
    input  logic                       i_srch_swap,
    input  logic                       i_enc_build,
    input  logic         [    N_W-1:0] i_enc_k,
    input  logic         [    E_W-1:0] i_enc_e,
    input  logic         [LOG_N_W-1:0] i_enc_log2_n,
    input  logic         [        1:0] i_enc_n_pc,
    input  logic                       i_enc_n_pc_wm,
    input  logic                       i_enc_crc_il,
    input  logic                       i_enc_swap,
    output logic                       o_busy,
    output logic                       o_built,
    output cons_tables_t               o_tables
);

  // RESET HOLD
  // The simulator evaluates the clocked assertions once at time 0 on the random initial state, before cocotb
  // drives rst_n. The unit therefore sees reset from time 0 until the first clock edge with rst_n low.
  logic reset_seen;
  logic cons_rst_n;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen = 1'b1;
  end

  assign cons_rst_n = rst_n && reset_seen;

  // DEVICE UNDER TEST
  kal_cons #(
      .LOG_N_MAX(LOG_N_MAX)
  ) u_cons (
      .clk           (clk),
      .rst_n         (cons_rst_n),
      .i_srch_build  (i_srch_build),
      .i_srch_k      (i_srch_k),
      .i_srch_e      (i_srch_e),
      .i_srch_log2_n (i_srch_log2_n),
      .i_srch_n_pc   (i_srch_n_pc),
      .i_srch_n_pc_wm(i_srch_n_pc_wm),
      .i_srch_crc_il (i_srch_crc_il),
      .i_srch_swap   (i_srch_swap),
      .i_enc_build   (i_enc_build),
      .i_enc_k       (i_enc_k),
      .i_enc_e       (i_enc_e),
      .i_enc_log2_n  (i_enc_log2_n),
      .i_enc_n_pc    (i_enc_n_pc),
      .i_enc_n_pc_wm (i_enc_n_pc_wm),
      .i_enc_crc_il  (i_enc_crc_il),
      .i_enc_swap    (i_enc_swap),
      .o_busy        (o_busy),
      .o_built       (o_built),
      .o_tables      (o_tables)
  );

endmodule
