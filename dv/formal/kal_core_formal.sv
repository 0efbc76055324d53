// Attempt cycle bound harness of kal_core at N = 32 and four paths.
module kal_core_formal
  import kal_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     i_start,
    input core_att_t                i_att,
    input cons_tables_t             i_tables,
    input llr_t         [LANES-1:0] i_chan_lo,
    input llr_t         [LANES-1:0] i_chan_hi,
    input logic                     i_abort
);

  localparam int unsigned L = 4;
  localparam int unsigned LOG_N = 5;
  localparam int unsigned LEAVES = 1 << (LOG_N - STAGE_LEAF);
  localparam int unsigned WATCHDOG = 142;  // watchdog bound at N = 32
  localparam int unsigned LONGEST = 62;  // longest attempt at N = 32, every leaf non-frozen
  localparam int unsigned ABORT_CYCLES = 2;  // abort to done
  localparam int unsigned AGE_W = 9;

  // DEVICE UNDER TEST
  cons_tables_t                    tables_r;
  logic                            starting;
  logic                            idle;
  logic                            chan_rd;
  logic         [CHAN_BLOCK_W-1:0] chan_blk_lo;
  logic         [CHAN_BLOCK_W-1:0] chan_blk_hi;
  logic                            done;
  core_result_t                    result;
  logic                            trace_valid;
  core_trace_t                     trace;

  assign starting = i_start && idle;

  // RESET
  // In simulation the core is held in reset from time 0 until the first clock edge with rst_n low, because the
  // clocked assertions are evaluated once at time 0 on the random initial state.
  logic core_rst_n;

`ifdef SYNTHESIS
  assign core_rst_n = rst_n;
`else
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen = 1'b1;
  end

  assign core_rst_n = rst_n && reset_seen;
`endif

  kal_core #(
      .L        (L),
      .LOG_N_MAX(LOG_N)
  ) dut (
      .clk          (clk),
      .rst_n        (core_rst_n),
      .i_start      (i_start),
      .i_att        (i_att),
      .i_tables     (tables_r),
      .o_idle       (idle),
      .o_chan_rd    (chan_rd),
      .o_chan_blk_lo(chan_blk_lo),
      .o_chan_blk_hi(chan_blk_hi),
      .i_chan_lo    (i_chan_lo),
      .i_chan_hi    (i_chan_hi),
      .i_abort      (i_abort),
      .o_done       (done),
      .o_result     (result),
      .o_trace_valid(trace_valid),
      .o_trace      (trace)
  );

  // TABLES
  // The construction buffer swaps at the attempt start, so the tables are loaded there and held.
  always_ff @(posedge clk) begin
    if (starting) tables_r <= i_tables;
  end

  // ENVIRONMENT
  // Only the attempt parameters that the documented core interface fixes are constrained. The leaf classes
  // follow the frozen mask as kal_cons derives them.
  logic legal_att;
  logic legal_tables;
  logic final_legal;

  assign final_legal = dut.u_list.o_final.status inside {ATT_HIT, ATT_NO_HIT, ATT_GATED};

  always_comb begin
    legal_att = i_att.log2_n == LOG_N_W'(LOG_N) && i_att.mode != 2'd3 && i_att.k <= K_W'(1 << LOG_N) &&
        i_att.a <= i_att.k && (i_att.list_log2 == 2'd1 || i_att.list_log2 == 2'd2);
    legal_tables = 1'b1;
    for (int q = 0; q < LEAVES; q++) begin
      if (i_tables.leaf_class[q] != ((i_tables.frozen[4*q+:4] == '1) ? LEAF_FROZEN :
                                     (i_tables.frozen[4*q+:4] == '0) ? LEAF_INFO : LEAF_MIXED)) begin
        legal_tables = 1'b0;
      end
    end
  end

  // GHOST STATE
  // Age counts the cycles since the accepted start, as the result's cycle count does.
  logic             pending_r;
  logic [AGE_W-1:0] age_r;
  logic             abort_seen_r;
  logic [      1:0] abort_age_r;

  always_ff @(posedge clk) begin
    if (!core_rst_n) begin
      pending_r    <= 1'b0;
      age_r        <= '0;
      abort_seen_r <= 1'b0;
      abort_age_r  <= '0;
    end else begin
      if (starting) begin
        pending_r <= 1'b1;
        age_r     <= AGE_W'(1);
      end else if (done) begin
        pending_r <= 1'b0;
        age_r     <= '0;
      end else if (pending_r && age_r != '1) begin
        age_r <= age_r + AGE_W'(1);
      end

      if (i_abort && (starting || (pending_r && !done))) begin
        abort_seen_r <= 1'b1;
        abort_age_r  <= (abort_seen_r && !done) ? abort_age_r + 2'd1 : 2'd1;
      end else if (done) begin
        abort_seen_r <= 1'b0;
        abort_age_r  <= '0;
      end else if (abort_seen_r && abort_age_r != '1) begin
        abort_age_r <= abort_age_r + 2'd1;
      end
    end
  end

`ifdef SYNTHESIS
  // FORMAL ENVIRONMENT
  // Reset is low in the first cycle and free after it, so a reset in mid-attempt is covered.
  logic first_r = 1'b1;

  always_ff @(posedge clk) first_r <= 1'b0;

  always_comb begin
    if (first_r) assume (!rst_n);
    if (starting) assume (legal_att && legal_tables);

    // kal_list's final outcome is one of its three statuses
    if (dut.u_list.o_final_valid) assume (final_legal);
  end

  // PROPERTIES
  always_ff @(posedge clk) begin
    if (!first_r && rst_n) begin
      // The attempt ends before the watchdog bound, so its outcome is never WATCHDOG
      assert (!(pending_r && age_r > AGE_W'(WATCHDOG)));
      assert (!(done && result.status == ATT_WATCHDOG));

      // The design's own longest attempt
      assert (!(pending_r && age_r > AGE_W'(LONGEST)));

      // An abort ends the attempt within two cycles
      assert (!(abort_seen_r && abort_age_r > 2'(ABORT_CYCLES)));

      // Every end is one accepted start, and its cycle count is the age
      assert (!(done && !pending_r));
      assert (!(done && result.cycles != CYCLE_W'(age_r)));
      assert (idle == !pending_r || done);

      // Reachability of a final outcome after every leaf, of an early stop and of a late abort
      cover (done && result.status != ATT_ABORTED && result.leaves == 8'(LEAVES));
      cover (done && result.status == ATT_EARLY_STOP);
      cover (done && result.status == ATT_ABORTED && age_r > AGE_W'(LONGEST - 22));
    end
  end
`else
  // SIMULATION ENVIRONMENT
  assume property (@(posedge clk) disable iff (!core_rst_n) starting |-> legal_att && legal_tables);
  assume property (@(posedge clk) disable iff (!core_rst_n) dut.u_list.o_final_valid |-> final_legal);

  // PROPERTIES
  assert property (@(posedge clk) disable iff (!core_rst_n) pending_r |-> age_r <= AGE_W'(WATCHDOG));
  assert property (@(posedge clk) disable iff (!core_rst_n) done |-> result.status != ATT_WATCHDOG);
  assert property (@(posedge clk) disable iff (!core_rst_n) pending_r |-> age_r <= AGE_W'(LONGEST));
  assert property (@(posedge clk) disable iff (!core_rst_n) abort_seen_r |-> abort_age_r <= 2'(ABORT_CYCLES));
  assert property (@(posedge clk) disable iff (!core_rst_n) done |-> pending_r && result.cycles == CYCLE_W'(age_r));
  assert property (@(posedge clk) disable iff (!core_rst_n) idle == !pending_r || done);
`endif

endmodule
