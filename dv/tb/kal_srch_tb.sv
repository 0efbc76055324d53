// Test harness of kal_srch with the real read-out, rate recovery, construction and decoder core.
module kal_srch_tb
  import kal_pkg::*;
  import kal_llr_pkg::*;
  import kal_srch_pkg::*;
#(
    parameter int unsigned ATTEMPTS = CAND_MAX
) (
    input logic clk,
    input logic rst_n,

    input  logic                                s_axis_llr_tvalid,
    output logic                                s_axis_llr_tready,
    input  logic [LLRS_PER_BEAT*PORT_LLR_W-1:0] s_axis_llr_tdata,
    input  logic [           LLRS_PER_BEAT-1:0] s_axis_llr_tkeep,
    input  logic                                s_axis_llr_tlast,
    input  logic [                  SLOT_W-1:0] s_axis_llr_tuser,
    input  logic [                   BANKS-1:0] i_expire,

    input  logic              i_lock_req,
    input  logic [SLOT_W-1:0] i_lock_slot,
    output logic              o_lock_valid,

    input logic                    i_cand_wr,
    input logic [   ATT_IDX_W-1:0] i_cand_wr_idx,
    input logic [CAND_ENTRY_W-1:0] i_cand_wr_data,

    input  logic                                       i_job_start,
    input  logic        [     $bits(decode_job_t)-1:0] i_job,
    input  logic                                       i_deadline,
    input  logic                                       i_abort,
    output logic                                       o_job_idle,
    output logic                                       o_job_done,
    output job_status_e                                o_job_status,
    output logic        [                 COUNT_W-1:0] o_att_count,
    output logic        [                 COUNT_W-1:0] o_hit_count,
    output logic        [ATT_STATUS_COUNT*COUNT_W-1:0] o_status_count,
    input  logic        [               ATT_IDX_W-1:0] i_rec_idx,
    output logic        [            ATT_RECORD_W-1:0] o_rec,
    input  logic        [               ATT_IDX_W-1:0] i_hit_idx,
    output logic        [             HIT_ENTRY_W-1:0] o_hit,

    output logic               o_attempt_end,
    output logic [CYCLE_W-1:0] o_attempt_cycles,
    output logic               o_attempt_watchdog,
    output logic               o_core_start,
    output logic               o_core_done,
    output logic               o_core_abort,
    output logic               o_rd_start,
    output logic               o_rrec_done
);

  // CANDIDATE BUFFER STAND-IN
  logic [    CAND_MAX-1:0][CAND_ENTRY_W-1:0] cand_mem_r;
  logic [   ATT_IDX_W-1:0]                   cand_idx;
  logic [CAND_ENTRY_W-1:0]                   cand_entry_r;

  always_ff @(posedge clk) begin
    if (i_cand_wr) cand_mem_r[i_cand_wr_idx] <= i_cand_wr_data;
    cand_entry_r <= cand_mem_r[cand_idx];
  end

  // READ-OUT
  logic                                        lock_bank;
  logic        [          CCE_W:0]             lock_cces;
  logic                                        lock_stale;
  logic        [    CCE_SUM_W-1:0]             erase_thr;
  logic        [NORM_TARGET_W-1:0]             norm_target;
  logic                                        rd_bank;
  logic        [        CCE_W-1:0]             rd_cce;
  logic        [       NCCE_W-1:0]             rd_ncce;
  logic        [          E_W-1:0]             rd_e;
  logic                                        rd_abort;
  logic                                        rd_idle;
  logic                                        rd_verdict_valid;
  logic                                        rd_all_zero;
  logic                                        rd_erased;
  logic                                        llr_valid;
  nllr_t       [LLRS_PER_BEAT-1:0]             llr;
  logic                                        llr_last;
  bank_state_e [        BANKS-1:0]             bank_state;
  logic        [        BANKS-1:0][SLOT_W-1:0] bank_slot;
  logic        [        BANKS-1:0][   CCE_W:0] bank_cces;
  logic        [        BANKS-1:0]             bank_in_use;
  logic        [        BANKS-1:0]             bank_fill;
  logic        [        BANKS-1:0]             bank_done;
  logic                                        llr_active;
  logic                                        beat_dropped;
  logic                                        overflow;

  kal_llr_in u_llr_in (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axis_llr_tvalid (s_axis_llr_tvalid),
      .s_axis_llr_tready (s_axis_llr_tready),
      .s_axis_llr_tdata  (s_axis_llr_tdata),
      .s_axis_llr_tkeep  (s_axis_llr_tkeep),
      .s_axis_llr_tlast  (s_axis_llr_tlast),
      .s_axis_llr_tuser  (s_axis_llr_tuser),
      .i_erase_thr       (erase_thr),
      .i_norm_target     (norm_target),
      .i_lock_req        (i_lock_req),
      .i_lock_slot       (i_lock_slot),
      .o_lock_valid      (o_lock_valid),
      .o_lock_bank       (lock_bank),
      .o_lock_cces       (lock_cces),
      .o_lock_stale      (lock_stale),
      .i_expire          (i_expire),
      .i_rd_start        (o_rd_start),
      .i_rd_bank         (rd_bank),
      .i_rd_cce          (rd_cce),
      .i_rd_ncce         (rd_ncce),
      .i_rd_e            (rd_e),
      .i_rd_abort        (rd_abort),
      .o_rd_idle         (rd_idle),
      .o_rd_verdict_valid(rd_verdict_valid),
      .o_rd_all_zero     (rd_all_zero),
      .o_rd_erased       (rd_erased),
      .o_llr_valid       (llr_valid),
      .o_llr             (llr),
      .o_llr_last        (llr_last),
      .o_bank_state      (bank_state),
      .o_bank_slot       (bank_slot),
      .o_bank_cces       (bank_cces),
      .o_bank_in_use     (bank_in_use),
      .o_bank_fill       (bank_fill),
      .o_bank_done       (bank_done),
      .o_llr_active      (llr_active),
      .o_beat_dropped    (beat_dropped),
      .o_overflow        (overflow)
  );

  // RATE RECOVERY
  logic                                  rrec_start;
  logic     [kal_tables_pkg::GOLD_W-1:0] rrec_c_init;
  logic     [            GOLD_SEL_W-1:0] rrec_gold_offset;
  logic     [                   E_W-1:0] rrec_e;
  logic     [                   K_W-1:0] rrec_k;
  logic     [               LOG_N_W-1:0] rrec_log2_n;
  rm_mode_e                              rrec_rm_mode;
  logic                                  rrec_abort;
  logic                                  rrec_idle;
  logic     [                  NZ_W-1:0] rrec_nz;
  logic                                  rrec_erased;
  logic                                  rrec_swap;
  logic                                  chan_rd;
  logic     [          CHAN_BLOCK_W-1:0] chan_blk_lo;
  logic     [          CHAN_BLOCK_W-1:0] chan_blk_hi;
  llr_t     [                 LANES-1:0] chan_lo;
  llr_t     [                 LANES-1:0] chan_hi;

  kal_rrec u_rrec (
      .clk          (clk),
      .rst_n        (rst_n),
      .i_start      (rrec_start),
      .i_c_init     (rrec_c_init),
      .i_gold_offset(rrec_gold_offset),
      .i_e          (rrec_e),
      .i_k          (rrec_k),
      .i_log2_n     (rrec_log2_n),
      .i_rm_mode    (rrec_rm_mode),
      .i_abort      (rrec_abort),
      .o_idle       (rrec_idle),
      .i_llr_valid  (llr_valid),
      .i_llr        (llr),
      .o_done       (o_rrec_done),
      .o_nz         (rrec_nz),
      .o_erased     (rrec_erased),
      .i_swap       (rrec_swap),
      .i_chan_rd    (chan_rd),
      .i_chan_blk_lo(chan_blk_lo),
      .i_chan_blk_hi(chan_blk_hi),
      .o_chan_lo    (chan_lo),
      .o_chan_hi    (chan_hi)
  );

  // CONSTRUCTION
  logic                       cons_build;
  logic         [    N_W-1:0] cons_k;
  logic         [    E_W-1:0] cons_e;
  logic         [LOG_N_W-1:0] cons_log2_n;
  logic         [        1:0] cons_n_pc;
  logic                       cons_n_pc_wm;
  logic                       cons_crc_il;
  logic                       cons_busy;
  logic                       cons_built;
  logic                       cons_swap;
  cons_tables_t               cons_tables;

  kal_cons u_cons (
      .clk           (clk),
      .rst_n         (rst_n),
      .i_srch_build  (cons_build),
      .i_srch_k      (cons_k),
      .i_srch_e      (cons_e),
      .i_srch_log2_n (cons_log2_n),
      .i_srch_n_pc   (cons_n_pc),
      .i_srch_n_pc_wm(cons_n_pc_wm),
      .i_srch_crc_il (cons_crc_il),
      .i_srch_swap   (cons_swap),
      .i_enc_build   (1'b0),
      .i_enc_k       ('0),
      .i_enc_e       ('0),
      .i_enc_log2_n  ('0),
      .i_enc_n_pc    ('0),
      .i_enc_n_pc_wm (1'b0),
      .i_enc_crc_il  (1'b0),
      .i_enc_swap    (1'b0),
      .o_busy        (cons_busy),
      .o_built       (cons_built),
      .o_tables      (cons_tables)
  );

  // DECODER CORE
  core_att_t    core_att;
  logic         core_idle;
  core_result_t core_result;
  logic         trace_valid;
  core_trace_t  trace;

  kal_core u_core (
      .clk          (clk),
      .rst_n        (rst_n),
      .i_start      (o_core_start),
      .i_att        (core_att),
      .i_tables     (cons_tables),
      .o_idle       (core_idle),
      .o_chan_rd    (chan_rd),
      .o_chan_blk_lo(chan_blk_lo),
      .o_chan_blk_hi(chan_blk_hi),
      .i_chan_lo    (chan_lo),
      .i_chan_hi    (chan_hi),
      .i_abort      (o_core_abort),
      .o_done       (o_core_done),
      .o_result     (core_result),
      .o_trace_valid(trace_valid),
      .o_trace      (trace)
  );

  // UNIT UNDER TEST
  logic [ATT_STATUS_COUNT-1:0][COUNT_W-1:0] status_count;

  kal_srch #(
      .ATTEMPTS(ATTEMPTS)
  ) u_srch (
      .clk               (clk),
      .rst_n             (rst_n),
      .i_job_start       (i_job_start),
      .i_job             (decode_job_t'(i_job)),
      .i_bank            (lock_bank),
      .i_bank_cces       (lock_cces),
      .o_cand_idx        (cand_idx),
      .i_cand_entry      (cand_entry_r),
      .i_deadline        (i_deadline),
      .i_abort           (i_abort),
      .o_job_idle        (o_job_idle),
      .o_job_done        (o_job_done),
      .o_job_status      (o_job_status),
      .o_att_count       (o_att_count),
      .o_hit_count       (o_hit_count),
      .o_status_count    (status_count),
      .i_rec_idx         (i_rec_idx),
      .o_rec             (o_rec),
      .i_hit_idx         (i_hit_idx),
      .o_hit             (o_hit),
      .o_erase_thr       (erase_thr),
      .o_norm_target     (norm_target),
      .o_rd_start        (o_rd_start),
      .o_rd_bank         (rd_bank),
      .o_rd_cce          (rd_cce),
      .o_rd_ncce         (rd_ncce),
      .o_rd_e            (rd_e),
      .o_rd_abort        (rd_abort),
      .i_rd_idle         (rd_idle),
      .i_rd_verdict_valid(rd_verdict_valid),
      .i_rd_all_zero     (rd_all_zero),
      .i_rd_erased       (rd_erased),
      .o_rrec_start      (rrec_start),
      .o_rrec_c_init     (rrec_c_init),
      .o_rrec_gold_offset(rrec_gold_offset),
      .o_rrec_e          (rrec_e),
      .o_rrec_k          (rrec_k),
      .o_rrec_log2_n     (rrec_log2_n),
      .o_rrec_rm_mode    (rrec_rm_mode),
      .o_rrec_abort      (rrec_abort),
      .i_rrec_idle       (rrec_idle),
      .i_rrec_done       (o_rrec_done),
      .i_rrec_erased     (rrec_erased),
      .o_rrec_swap       (rrec_swap),
      .o_cons_build      (cons_build),
      .o_cons_k          (cons_k),
      .o_cons_e          (cons_e),
      .o_cons_log2_n     (cons_log2_n),
      .o_cons_n_pc       (cons_n_pc),
      .o_cons_n_pc_wm    (cons_n_pc_wm),
      .o_cons_crc_il     (cons_crc_il),
      .i_cons_busy       (cons_busy),
      .i_cons_built      (cons_built),
      .o_cons_swap       (cons_swap),
      .o_core_start      (o_core_start),
      .o_core_att        (core_att),
      .i_core_idle       (core_idle),
      .o_core_abort      (o_core_abort),
      .i_core_done       (o_core_done),
      .i_core_result     (core_result),
      .o_attempt_end     (o_attempt_end),
      .o_attempt_cycles  (o_attempt_cycles),
      .o_attempt_watchdog(o_attempt_watchdog)
  );

  assign o_status_count = status_count;

  logic unused_signals;
  assign unused_signals = ^{lock_stale, llr_last, bank_state, bank_slot, bank_cces, bank_in_use, bank_fill, bank_done,
                            llr_active, beat_dropped, overflow, rrec_nz, trace_valid, trace};

endmodule
