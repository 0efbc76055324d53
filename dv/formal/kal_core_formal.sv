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

  kal_core #(
      .L        (L),
      .LOG_N_MAX(LOG_N)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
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
  logic [      3:0] gap_r;  // cycles since the start or the last leaf
  logic [      3:0] leaves_r;  // leaves decoded in this attempt

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_r    <= 1'b0;
      age_r        <= '0;
      gap_r        <= '0;
      leaves_r     <= '0;
      abort_seen_r <= 1'b0;
      abort_age_r  <= '0;
    end else begin
      if (starting) begin
        gap_r    <= 4'd1;
        leaves_r <= '0;
      end else if (dut.u_dec.leaf_now) begin
        gap_r    <= 4'd1;
        leaves_r <= leaves_r + 4'd1;
      end else if (pending_r && gap_r != '1) begin
        gap_r <= gap_r + 4'd1;
      end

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

`ifdef KAL_CORE_PROVE
  // INDUCTION LEMMAS
  // Each leaf follows the previous one or the start within GAP_MAX cycles, and the outcome follows the last leaf
  // within GAP_MAX cycles. So an attempt lasts at most 9 x GAP_MAX + 1 = 82 cycles, well inside the watchdog bound.
  // The ranking terms count the cycles to the next leaf in the walk and to the final outcome after the last leaf.
  localparam int unsigned GAP_MAX = 9;

  logic       run;
  logic       walk;
  logic       waiting;
  logic       tail;
  logic [3:0] stage;
  logic [3:0] phase;
  logic [3:0] resume_at;
  logic [3:0] to_leaf;
  logic [3:0] to_final;

  assign run       = dut.u_dec.running;
  assign walk      = dut.u_dec.walk_r;
  assign waiting   = dut.u_dec.wait_r;
  assign tail      = run && !walk && !waiting;
  assign stage     = dut.u_dec.seq_op_r.stage;
  assign phase     = dut.u_dec.phase_r;
  assign resume_at = dut.u_dec.resume_at_r;

  always_comb begin
    to_leaf = '0;
    if (walk) to_leaf = stage - 4'd1;
    else if (phase == 4'd15) to_leaf = 4'd1;
    else if (phase != 4'd0) to_leaf = resume_at - phase + stage - 4'd1;
    to_final = '0;
    if (dut.u_dec.upd_pending_r) to_final = dut.u_dec.upd_timer_r + 4'd3;
    else if (dut.u_list.last_d1_r) to_final = 4'd2;
    else if (dut.u_list.final_d2_r) to_final = 4'd1;
  end

  always_ff @(posedge clk) begin
    if (!first_r && rst_n) begin
      // Ghost state against the sequencer
      assert (pending_r == (run || done));
      assert (!run || ({7'd0, age_r} == dut.u_dec.cycle_count_r && dut.u_dec.bound_r == CYCLE_W'(WATCHDOG)));
      assert (!run || (dut.u_dec.leaf_max_r == 7'd7 && dut.u_dec.leaf_r <= 7'd7));
      assert (run || !(walk || waiting || dut.u_dec.resume_r || dut.u_dec.upd_pending_r ||
                       dut.u_dec.final_expected_r || dut.u_dec.abort_r || dut.u_dec.init_r));
      assert (!dut.u_dec.init_r || (walk && stage == 4'd5 && leaves_r == '0));

      // Walk and wait
      assert (!(walk && waiting));
      assert (!(run && walk) || (stage >= 4'd3 && stage <= 4'd5 && dut.u_dec.seq_op_r.chunk == '0));
      assert (!(run && waiting) || phase == 4'd15 || phase <= 4'd5);
      assert (!(run && waiting && phase != 4'd15 && phase != 4'd0) ||
              (dut.u_dec.resume_r && phase <= resume_at && resume_at inside {4'd2, 4'd4, 4'd5} &&
               stage >= 4'd3 && stage <= 4'd5 && dut.u_dec.seq_op_r.chunk == '0));
      assert (!dut.u_dec.resume_r || (run && waiting && phase != 4'd15 && phase != 4'd0));
      assert (!(run && waiting && phase == 4'd0) ||
              (dut.u_dec.tbl_last_r == (dut.u_dec.leaf_r == 7'd7) &&
               (dut.u_dec.tbl_last_r || dut.u_dec.tbl_trail_r <= 3'd2)));
      assert (!(run && (walk || waiting)) ||
              ({3'd0, leaves_r} == dut.u_dec.leaf_r + 7'(dut.u_dec.resume_r) && leaves_r <= 4'd7 &&
               !dut.u_dec.final_expected_r && !(dut.u_dec.upd_pending_r && dut.u_dec.upd_last_r)));
      assert (!(run && dut.u_dec.upd_pending_r) || dut.u_dec.upd_timer_r <= 4'd3);

      // After the last leaf
      assert (!tail || (leaves_r == 4'd8 && ((dut.u_dec.upd_pending_r && dut.u_dec.upd_last_r) ||
                                             (dut.u_dec.final_expected_r &&
                                              (dut.u_list.last_d1_r || dut.u_list.final_d2_r ||
                                               dut.u_list.o_final_valid)))));

      // Ranking: the gap plus the cycles to the next leaf or outcome stays within GAP_MAX
      assert (!(run && (walk || waiting)) || {1'b0, gap_r} + {1'b0, to_leaf} <= 5'(GAP_MAX));
      assert (!tail || {1'b0, gap_r} + {1'b0, to_final} <= 5'(GAP_MAX));
      assert (!pending_r || (gap_r <= 4'(GAP_MAX + 1) && leaves_r <= 4'd8));
      assert (!pending_r || {1'b0, age_r} <= {6'd0, gap_r} + 10'(GAP_MAX) * {6'd0, leaves_r});

      // Abort
      assert (!abort_seen_r || pending_r);
      assert (!(abort_seen_r && abort_age_r == 2'd1) || done || (run && dut.u_dec.abort_r));
      assert (!(abort_seen_r && abort_age_r >= 2'd2) || done);
    end
  end
`endif

  // PROPERTIES
  always_ff @(posedge clk) begin
    if (!first_r && rst_n) begin
      // The attempt ends before the watchdog bound, so its outcome is never WATCHDOG
      assert (!(pending_r && age_r > AGE_W'(WATCHDOG)));
      assert (!(done && result.status == ATT_WATCHDOG));

`ifndef KAL_CORE_PROVE
      // The design's own longest attempt
      assert (!(pending_r && age_r > AGE_W'(LONGEST)));
`endif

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
  assume property (@(posedge clk) disable iff (!rst_n) starting |-> legal_att && legal_tables);
  assume property (@(posedge clk) disable iff (!rst_n) dut.u_list.o_final_valid |-> final_legal);

  // PROPERTIES
  assert property (@(posedge clk) disable iff (!rst_n) pending_r |-> age_r <= AGE_W'(WATCHDOG));
  assert property (@(posedge clk) disable iff (!rst_n) done |-> result.status != ATT_WATCHDOG);
  assert property (@(posedge clk) disable iff (!rst_n) pending_r |-> age_r <= AGE_W'(LONGEST));
  assert property (@(posedge clk) disable iff (!rst_n) abort_seen_r |-> abort_age_r <= 2'(ABORT_CYCLES));
  assert property (@(posedge clk) disable iff (!rst_n) done |-> pending_r && result.cycles == CYCLE_W'(age_r));
  assert property (@(posedge clk) disable iff (!rst_n) idle == !pending_r || done);
`endif

endmodule
