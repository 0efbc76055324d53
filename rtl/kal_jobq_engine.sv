// Job engine: work order, high-ring and low-ring slots with the bank wait, and the result writer's turn.
module kal_jobq_engine
  import kal_pkg::*;
  import kal_jobq_pkg::*;
  import kal_regs_pkg::RINGS;
  import kal_regs_pkg::RING_HIGH;
  import kal_regs_pkg::RING_LOW;
  import kal_regs_pkg::RING_IDX_W;
  import kal_regs_pkg::JOB_CYCLES_W;
(
    input logic clk,
    input logic rst_n,

    input  logic                    i_enable,
    input  logic                    i_abort,
    output logic                    o_abort_done,
    input  logic [METRIC_THR_W-1:0] i_metric_thr,
    input  logic [   CCE_SUM_W-1:0] i_erase_thr,
    input  logic [      NMAG_W-1:0] i_norm_target,
    input  logic [        PM_W-1:0] i_shadow_margin,
    output logic                    o_busy,
    output logic                    o_running,
    output logic                    o_waiting,
    input  logic [       BANKS-1:0] i_bank_expire,
    output logic                    o_wait_start,
    output logic                    o_wait_stop,
    input  logic                    i_wait_expire,

    input  logic [RINGS-1:0]                 i_pending,
    input  logic [RINGS-1:0][RING_IDX_W-1:0] i_fetch_index,
    input  logic [RINGS-1:0][AXI_ADDR_W-1:0] i_fetch_addr,
    output logic [RINGS-1:0]                 o_fetch,

    output logic                    o_rd_start,
    output logic [ BEAT_ADDR_W-1:0] o_rd_addr,
    output logic [READ_BEATS_W-1:0] o_rd_beats,
    input  logic                    i_rd_idle,
    input  logic                    i_rd_done,
    input  logic                    i_rd_error,
    output logic                    o_desc_load,
    output logic                    o_cand_load,
    output logic                    o_pay_load,

    output logic                          o_desc_ring,
    input  logic        [           31:0] i_desc_tag,
    input  logic        [            3:0] i_desc_mode,
    input  logic        [BEAT_ADDR_W-1:0] i_desc_result_addr,
    input  job_status_e                   i_desc_verdict,
    input  decode_job_t                   i_desc_job,
    input  logic        [     SLOT_W-1:0] i_desc_slot,
    input  logic        [BEAT_ADDR_W-1:0] i_desc_cand_addr,
    input  logic        [ATT_COUNT_W-1:0] i_desc_attempts,
    input  logic        [BEAT_ADDR_W-1:0] i_desc_pay_addr,
    input  logic        [  PAY_IDX_W-1:0] i_desc_pay_words,
    input  logic        [    A_UCI_W-1:0] i_desc_uci_a,
    input  logic        [        E_W-1:0] i_desc_uci_e,
    input  logic                          i_desc_uci_two_blocks,
    input  logic        [    A_UCI_W-1:0] i_desc_uci_k,
    input  logic        [    LOG_N_W-1:0] i_desc_uci_log2_n,

    output logic          o_wr_entry_valid,
    output result_entry_t o_wr_entry,
    input  logic          i_wr_entry_ready,
    input  logic          i_wr_busy,
    input  logic          i_wr_rec_busy,

    output logic              o_lock_req,
    output logic [SLOT_W-1:0] o_lock_slot,
    input  logic              i_lock_valid,
    input  logic              i_lock_bank,
    input  logic              i_lock_stale,

    output logic                                                o_srch_start,
    output decode_job_t                                         o_srch_job,
    output logic                                                o_srch_deadline,
    output logic                                                o_srch_abort,
    input  logic                                                i_srch_idle,
    input  logic                                                i_srch_done,
    input  job_status_e                                         i_srch_status,
    input  logic        [     ATT_COUNT_W-1:0]                  i_srch_att_count,
    input  logic        [     ATT_COUNT_W-1:0]                  i_srch_hit_count,
    input  logic        [ATT_STATUS_COUNT-1:0][ATT_COUNT_W-1:0] i_srch_status_count,

    output logic               o_uci_start,
    output logic [A_UCI_W-1:0] o_uci_a,
    output logic [    E_W-1:0] o_uci_e,
    output logic               o_uci_two_blocks,
    output logic [LOG_N_W-1:0] o_uci_log2_n,
    output logic               o_uci_abort,
    input  logic               i_uci_done,
    input  logic               i_uci_idle
);

  // ENGINE PHASE
  engine_state_e engine_r;
  logic          engine_ring_r;

  assign o_desc_ring = engine_ring_r;
  assign o_desc_load = engine_r == ENG_DESC;
  assign o_cand_load = engine_r == ENG_CAND;
  assign o_pay_load  = engine_r == ENG_PAY;

  // SLOT STATE
  slot_state_e                      high_r;
  slot_state_e                      low_r;
  result_entry_t                    high_entry_r;
  result_entry_t                    low_entry_r;
  logic                             high_abort_r;
  logic                             low_abort_r;
  logic                             aborting_r;
  decode_job_t                      high_job_r;
  logic          [      SLOT_W-1:0] high_slot_r;
  logic          [ BEAT_ADDR_W-1:0] high_cand_addr_r;
  logic          [ BEAT_ADDR_W-1:0] low_pay_addr_r;
  logic          [   PAY_IDX_W-1:0] low_pay_words_r;
  logic          [     A_UCI_W-1:0] low_a_r;
  logic          [         E_W-1:0] low_e_r;
  logic                             low_two_blocks_r;
  logic          [     A_UCI_W-1:0] low_k_r;  // K of one code block
  logic          [     LOG_N_W-1:0] low_log2_n_r;
  logic                             low_select_r;  // N selection of the job checked in the cycle before
  logic          [         E_W-1:0] low_block_e;  // E of one code block
  logic          [METRIC_THR_W-1:0] cfg_metric_thr_r;
  logic          [   CCE_SUM_W-1:0] cfg_erase_thr_r;
  logic          [      NMAG_W-1:0] cfg_norm_target_r;
  logic          [        PM_W-1:0] cfg_shadow_margin_r;
  logic          [JOB_CYCLES_W-1:0] cycles_r;
  logic                             deadline_early_r;
  logic                             deadline_seen_r;
  logic                             lock_drop_r;  // lock request held low after a refused grant

  logic                             high_abort;
  logic                             low_abort;
  logic                             fetch_open;
  logic                             srch_free;
  logic                             start_high_job;
  logic                             fetch_high;
  logic                             fetch_low;
  logic                             expire_locked;
  logic                             lock_grant;
  logic                             lock_refused;
  logic                             deadline_stop;
  logic                             high_accept;
  logic                             low_accept;
  logic                             wrote_high_r;  // the writer's last job came from the high ring
  logic                             low_first;
  logic                             high_turn;  // the writer's offer is the high-ring job

  assign high_abort = high_abort_r || i_abort;
  assign low_abort = low_abort_r || i_abort;
  assign fetch_open = i_enable && !aborting_r && !i_abort;
  assign srch_free = i_srch_idle && !i_wr_rec_busy;
  assign expire_locked = i_lock_valid && i_bank_expire[i_lock_bank];

  // A grant whose bank expires in the same cycle is refused, and the request drops for one cycle so that the bank
  // releases the lock. The bank is EXPIRED by the next request and takes no part in matching.
  assign lock_grant = i_lock_valid && !lock_drop_r && !i_bank_expire[i_lock_bank];
  assign lock_refused = i_lock_valid && !lock_drop_r && i_bank_expire[i_lock_bank];

  // A deadline counts only when it reaches kal_srch ahead of an abort
  assign deadline_stop = o_srch_deadline && !high_abort;

  // Work order at a job boundary: a locked high-ring job, then a new high-ring descriptor, then a new
  // low-ring descriptor. A high-ring job still handing its result to the writer holds back a low-ring fetch
  // while its ring has more work, because the next high-ring descriptor can only be fetched once that slot
  // is empty.
  logic high_next_held;
  logic high_granted;

  assign high_next_held = high_r == SLOT_FINAL && i_pending[RING_HIGH];
  assign high_granted   = high_r == SLOT_WAIT && lock_grant;

  always_comb begin
    start_high_job = 1'b0;
    fetch_high     = 1'b0;
    fetch_low      = 1'b0;
    if (engine_r == ENG_IDLE) begin
      if (high_r == SLOT_LOCKED) begin
        start_high_job = srch_free && !high_abort;
      end else if (high_r == SLOT_EMPTY && fetch_open && i_pending[RING_HIGH]) begin
        fetch_high = 1'b1;
      end else if (low_r == SLOT_EMPTY && fetch_open && i_pending[RING_LOW] && i_uci_idle && !high_next_held &&
                   !high_granted) begin
        fetch_low = 1'b1;
      end
    end
  end

  assign o_fetch[RING_HIGH] = fetch_high;
  assign o_fetch[RING_LOW]  = fetch_low;

  // Entries of jobs that end without kal_srch, with every attempt SKIPPED
  function automatic result_entry_t skipped_entry(input result_entry_t entry, input job_status_e status,
                                                  input logic [ATT_COUNT_W-1:0] attempts);
    result_entry_t result;
    result = entry;
    result.status = status;
    result.attempts = attempts;
    result.hits = '0;
    result.counts = '0;
    result.counts[ATT_SKIPPED] = attempts;
    result.cycles = '0;
    result.from_srch = 1'b0;
    result.deadline = 1'b0;
    return result;
  endfunction

  // ENGINE AND SLOTS
  engine_state_e engine_nxt;
  logic          engine_ring_nxt;
  slot_state_e   high_nxt;
  slot_state_e   low_nxt;
  result_entry_t high_entry_nxt;
  result_entry_t low_entry_nxt;
  logic          check_high;
  logic          check_low;
  logic          cycles_clear;
  logic          wait_start;
  logic          wait_stop;
  logic          uci_start;
  logic          uci_abort;

  always_comb begin
    engine_nxt      = engine_r;
    engine_ring_nxt = engine_ring_r;
    high_nxt        = high_r;
    low_nxt         = low_r;
    high_entry_nxt  = high_entry_r;
    low_entry_nxt   = low_entry_r;
    o_rd_start      = 1'b0;
    o_rd_addr       = '0;
    o_rd_beats      = '0;
    cycles_clear    = 1'b0;
    wait_start      = 1'b0;
    wait_stop       = 1'b0;
    uci_start       = 1'b0;
    uci_abort       = 1'b0;
    check_high      = 1'b0;
    check_low       = 1'b0;

    // Job boundary
    if (start_high_job) begin
      engine_nxt      = ENG_SRCH;
      engine_ring_nxt = 1'(RING_HIGH);
      high_nxt        = SLOT_ENGINE;
      cycles_clear    = 1'b1;
    end

    if (fetch_high || fetch_low) begin
      engine_nxt      = ENG_DESC;
      engine_ring_nxt = fetch_high ? 1'(RING_HIGH) : 1'(RING_LOW);
      o_rd_start      = 1'b1;
      o_rd_addr       = i_fetch_addr[engine_ring_nxt][AXI_ADDR_W-1:BEAT_LSB];
      o_rd_beats      = READ_BEATS_W'(DESC_BEATS);
    end

    if (fetch_high) begin
      high_nxt                 = SLOT_ENGINE;
      high_entry_nxt           = '0;
      high_entry_nxt.ring      = 1'(RING_HIGH);
      high_entry_nxt.index     = i_fetch_index[RING_HIGH];
      high_entry_nxt.desc_addr = i_fetch_addr[RING_HIGH];
    end

    if (fetch_low) begin
      low_nxt                 = SLOT_ENGINE;
      low_entry_nxt           = '0;
      low_entry_nxt.ring      = 1'(RING_LOW);
      low_entry_nxt.index     = i_fetch_index[RING_LOW];
      low_entry_nxt.desc_addr = i_fetch_addr[RING_LOW];
    end

    // Engine phases
    case (engine_r)
      ENG_DESC: begin
        if (i_rd_done) begin
          engine_nxt = i_rd_error ? ENG_IDLE : ENG_CHECK;
          if (i_rd_error && engine_ring_r == 1'(RING_HIGH)) begin
            high_nxt            = SLOT_FINAL;
            high_entry_nxt.kind = ENTRY_FETCH_ERROR;
          end
          if (i_rd_error && engine_ring_r == 1'(RING_LOW)) begin
            low_nxt            = SLOT_FINAL;
            low_entry_nxt.kind = ENTRY_FETCH_ERROR;
          end
        end
      end

      ENG_CHECK: begin
        if (engine_ring_r == 1'(RING_HIGH)) begin
          check_high                 = 1'b1;
          high_entry_nxt.tag         = i_desc_tag;
          high_entry_nxt.mode        = i_desc_mode;
          high_entry_nxt.result_addr = i_desc_result_addr;
          high_entry_nxt.attempts    = i_desc_attempts;
          engine_nxt                 = ENG_IDLE;
          high_nxt                   = SLOT_FINAL;
          if (i_desc_verdict != JOB_OK) begin
            high_entry_nxt = skipped_entry(high_entry_nxt, JOB_MALFORMED, '0);
          end else if (high_abort) begin
            high_entry_nxt = skipped_entry(high_entry_nxt, JOB_ABORTED, i_desc_attempts);
          end else if (i_desc_attempts == '0) begin
            high_entry_nxt = skipped_entry(high_entry_nxt, JOB_OK, '0);
          end else if (i_desc_job.mode == MODE_PDCCH) begin
            engine_nxt = ENG_CAND;
            high_nxt   = SLOT_ENGINE;
            o_rd_start = 1'b1;
            o_rd_addr  = i_desc_cand_addr;
            o_rd_beats = READ_BEATS_W'(i_desc_attempts);
          end else begin
            engine_nxt = ENG_MATCH;
            high_nxt   = SLOT_ENGINE;
          end
        end else begin
          check_low                 = 1'b1;
          low_entry_nxt.tag         = i_desc_tag;
          low_entry_nxt.mode        = i_desc_mode;
          low_entry_nxt.result_addr = i_desc_result_addr;
          engine_nxt                = ENG_IDLE;
          low_nxt                   = SLOT_FINAL;
          if (i_desc_verdict != JOB_OK) begin
            low_entry_nxt.status = JOB_MALFORMED;
          end else if (low_abort) begin
            low_entry_nxt.status = JOB_ABORTED;
          end else begin
            engine_nxt   = ENG_PAY;
            low_nxt      = SLOT_ENGINE;
            cycles_clear = 1'b1;
            o_rd_start   = 1'b1;
            o_rd_addr    = i_desc_pay_addr;
            o_rd_beats   = READ_BEATS_W'(i_desc_pay_words);
          end
        end
      end

      ENG_CAND: begin
        if (i_rd_done) begin
          engine_nxt = ENG_MATCH;
          if (i_rd_error) begin
            engine_nxt     = ENG_IDLE;
            high_nxt       = SLOT_FINAL;
            high_entry_nxt = skipped_entry(high_entry_r, JOB_AXI_ERROR, high_entry_r.attempts);
          end else if (high_abort) begin
            engine_nxt     = ENG_IDLE;
            high_nxt       = SLOT_FINAL;
            high_entry_nxt = skipped_entry(high_entry_r, JOB_ABORTED, high_entry_r.attempts);
          end
        end
      end

      ENG_MATCH: begin
        engine_nxt = ENG_DECIDE;
      end

      // The lock answer of the request made in ENG_MATCH is visible here
      ENG_DECIDE: begin
        engine_nxt = ENG_IDLE;
        if (high_abort) begin
          high_nxt       = SLOT_FINAL;
          high_entry_nxt = skipped_entry(high_entry_r, JOB_ABORTED, high_entry_r.attempts);
        end else if (lock_grant) begin
          high_nxt = SLOT_LOCKED;
        end else if (i_lock_stale) begin
          high_nxt       = SLOT_FINAL;
          high_entry_nxt = skipped_entry(high_entry_r, JOB_STALE_SLOT, high_entry_r.attempts);
        end else begin
          high_nxt   = SLOT_WAIT;
          wait_start = 1'b1;
        end
      end

      ENG_SRCH: begin
        if (i_srch_done) begin
          engine_nxt = ENG_IDLE;
          high_nxt = SLOT_FINAL;
          high_entry_nxt.status = i_srch_status;
          high_entry_nxt.attempts = i_srch_att_count;
          high_entry_nxt.hits = i_srch_hit_count;
          high_entry_nxt.counts = i_srch_status_count;
          high_entry_nxt.cycles = cycles_r;
          high_entry_nxt.from_srch = 1'b1;
          high_entry_nxt.deadline  = (deadline_seen_r || deadline_stop) &&
              (i_srch_status_count[ATT_SKIPPED] != '0 || i_srch_status_count[ATT_ABORTED] != '0);
        end
      end

      ENG_PAY: begin
        if (i_rd_done) begin
          engine_nxt = ENG_IDLE;
          low_nxt    = SLOT_FINAL;
          low_entry_nxt.cycles = cycles_r;
          if (i_rd_error) begin
            low_entry_nxt.status = JOB_AXI_ERROR;
          end else if (low_abort) begin
            low_entry_nxt.status = JOB_ABORTED;
          end else begin
            engine_nxt = ENG_ENC;
            low_nxt    = SLOT_ENGINE;
            uci_start  = 1'b1;
          end
        end
      end

      // A packet that is buffered in the cycle of the abort keeps its OK status
      ENG_ENC: begin
        if (i_uci_done || low_abort) begin
          engine_nxt           = ENG_IDLE;
          low_nxt              = SLOT_FINAL;
          low_entry_nxt.cycles = cycles_r;
          if (i_uci_done) begin
            low_entry_nxt.status = JOB_OK;
            low_entry_nxt.e      = low_block_e;
            low_entry_nxt.n      = N_W'(1) << low_log2_n_r;
            low_entry_nxt.blocks = low_two_blocks_r ? 2'd2 : 2'd1;
            low_entry_nxt.k      = low_k_r;
          end else begin
            low_entry_nxt.status = JOB_ABORTED;
            uci_abort            = 1'b1;
          end
        end
      end

      default: ;
    endcase

    // Waiting job, off the engine. An expiring wait wins over a grant, and a grant over a later slot, in the
    // order of ENG_DECIDE.
    if (high_r == SLOT_WAIT) begin
      if (high_abort || i_wait_expire) begin
        high_nxt = SLOT_FINAL;
        wait_stop = 1'b1;
        high_entry_nxt = skipped_entry(high_entry_r, high_abort ? JOB_ABORTED : JOB_STALE_SLOT, high_entry_r.attempts);
      end else if (lock_grant) begin
        high_nxt  = SLOT_LOCKED;
        wait_stop = 1'b1;
      end else if (i_lock_stale) begin
        high_nxt = SLOT_FINAL;
        wait_stop = 1'b1;
        high_entry_nxt = skipped_entry(high_entry_r, JOB_STALE_SLOT, high_entry_r.attempts);
      end
    end

    if (high_r == SLOT_LOCKED && high_abort) begin
      high_nxt       = SLOT_FINAL;
      high_entry_nxt = skipped_entry(high_entry_r, JOB_ABORTED, high_entry_r.attempts);
    end

    // Hand-over to the result writer
    high_accept = high_turn && i_wr_entry_ready;
    low_accept  = low_r == SLOT_FINAL && i_wr_entry_ready && !high_accept;
    if (high_accept) high_nxt = SLOT_EMPTY;
    if (low_accept) low_nxt = SLOT_EMPTY;
  end

  // The high ring takes the writer first, but a final low-ring job goes next once the writer has taken a high-ring
  // job. A steady stream of high-ring results would otherwise hold back a UCI result and its CONSUMER step for good.
  logic          wr_entry_valid;
  result_entry_t wr_entry;

  assign low_first      = low_r == SLOT_FINAL && wrote_high_r;
  assign high_turn      = high_r == SLOT_FINAL && !low_first;
  assign wr_entry_valid = high_r == SLOT_FINAL || low_r == SLOT_FINAL;
  assign wr_entry       = high_turn ? high_entry_r : low_entry_r;

  // STATE UPDATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      engine_r         <= ENG_IDLE;
      engine_ring_r    <= 1'b0;
      high_r           <= SLOT_EMPTY;
      low_r            <= SLOT_EMPTY;
      high_entry_r     <= '0;
      low_entry_r      <= '0;
      high_abort_r     <= 1'b0;
      low_abort_r      <= 1'b0;
      aborting_r       <= 1'b0;
      wrote_high_r     <= 1'b0;
      cycles_r         <= '0;
      deadline_early_r <= 1'b0;
      deadline_seen_r  <= 1'b0;
      lock_drop_r      <= 1'b0;
    end else begin
      engine_r      <= engine_nxt;
      engine_ring_r <= engine_ring_nxt;
      high_r        <= high_nxt;
      low_r         <= low_nxt;
      high_entry_r  <= high_entry_nxt;
      low_entry_r   <= low_entry_nxt;

      high_abort_r  <= high_abort && high_nxt inside {SLOT_ENGINE, SLOT_WAIT, SLOT_LOCKED};
      low_abort_r   <= low_abort && low_nxt == SLOT_ENGINE;

      if (o_abort_done) aborting_r <= 1'b0;
      else if (i_abort) aborting_r <= 1'b1;

      if (high_accept) wrote_high_r <= 1'b1;
      else if (low_accept) wrote_high_r <= 1'b0;

      if (cycles_clear) cycles_r <= JOB_CYCLES_W'(1);
      else if (cycles_r != '1) cycles_r <= cycles_r + 1'b1;

      if (engine_r == ENG_SRCH || high_nxt == SLOT_EMPTY || high_nxt == SLOT_FINAL) deadline_early_r <= 1'b0;
      else if (expire_locked && high_r == SLOT_LOCKED) deadline_early_r <= 1'b1;

      if (start_high_job) deadline_seen_r <= 1'b0;
      else if (deadline_stop) deadline_seen_r <= 1'b1;

      lock_drop_r <= lock_refused && (high_r == SLOT_WAIT || engine_r == ENG_DECIDE);
    end
  end

  // JOB PARAMETERS
  // A UCI job without an explicit N has log2 N 0 until the cycle after its check, when N is selected from the
  // registered fields. This keeps the selection off the descriptor decode, and the payload read takes longer.
  assign low_block_e = low_two_blocks_r ? low_e_r >> 1 : low_e_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      high_job_r          <= '0;
      high_slot_r         <= '0;
      high_cand_addr_r    <= '0;
      low_pay_addr_r      <= '0;
      low_pay_words_r     <= '0;
      low_a_r             <= '0;
      low_e_r             <= '0;
      low_two_blocks_r    <= 1'b0;
      low_k_r             <= '0;
      low_log2_n_r        <= '0;
      low_select_r        <= 1'b0;
      cfg_metric_thr_r    <= '0;
      cfg_erase_thr_r     <= '0;
      cfg_norm_target_r   <= '0;
      cfg_shadow_margin_r <= '0;
    end else begin
      if (check_high) begin
        high_job_r       <= i_desc_job;
        high_slot_r      <= i_desc_slot;
        high_cand_addr_r <= i_desc_cand_addr;
      end
      if (check_low) begin
        low_pay_addr_r   <= i_desc_pay_addr;
        low_pay_words_r  <= i_desc_pay_words;
        low_a_r          <= i_desc_uci_a;
        low_e_r          <= i_desc_uci_e;
        low_two_blocks_r <= i_desc_uci_two_blocks;
        low_k_r          <= i_desc_uci_k;
        low_log2_n_r     <= i_desc_uci_log2_n;
      end else if (low_select_r && low_log2_n_r == '0) begin
        low_log2_n_r <= select_log2_n(low_block_e, low_k_r, LOG_N_W'(LOG_N_MAX_UL));
      end
      low_select_r <= check_low;
      if (start_high_job) begin
        cfg_metric_thr_r    <= i_metric_thr;
        cfg_erase_thr_r     <= i_erase_thr;
        cfg_norm_target_r   <= i_norm_target;
        cfg_shadow_margin_r <= i_shadow_margin;
      end
    end
  end

  // The configuration is sampled in the start cycle, so kal_srch sees the live registers in that cycle and the
  // sampled copy afterwards.
  always_comb begin
    o_srch_job = high_job_r;
    if (engine_r == ENG_SRCH) begin
      o_srch_job.metric_thr    = cfg_metric_thr_r;
      o_srch_job.erase_thr     = cfg_erase_thr_r;
      o_srch_job.norm_target   = cfg_norm_target_r;
      o_srch_job.shadow_margin = cfg_shadow_margin_r;
    end else begin
      o_srch_job.metric_thr    = i_metric_thr;
      o_srch_job.erase_thr     = i_erase_thr;
      o_srch_job.norm_target   = i_norm_target;
      o_srch_job.shadow_margin = i_shadow_margin;
    end
  end

  // UNIT OUTPUTS
  logic abort_done;

  assign abort_done = aborting_r && high_r == SLOT_EMPTY && low_r == SLOT_EMPTY && !i_wr_busy;

  assign o_abort_done = abort_done;
  assign o_busy = high_r != SLOT_EMPTY || low_r != SLOT_EMPTY || i_wr_busy;
  assign o_running = engine_r != ENG_IDLE;
  assign o_waiting = high_r == SLOT_WAIT;
  assign o_wait_start = wait_start;
  assign o_wait_stop = wait_stop;

  assign o_lock_req = !lock_drop_r && (high_r inside {SLOT_WAIT, SLOT_LOCKED} ||
      (engine_ring_r == 1'(RING_HIGH) && engine_r inside {ENG_MATCH, ENG_DECIDE, ENG_SRCH}));
  assign o_lock_slot = high_slot_r;

  assign o_wr_entry_valid = wr_entry_valid;
  assign o_wr_entry = wr_entry;

  assign o_srch_start = start_high_job;
  assign o_srch_deadline = engine_r == ENG_SRCH && (expire_locked || deadline_early_r);
  assign o_srch_abort = engine_r == ENG_SRCH && high_abort;

  assign o_uci_start = uci_start;
  assign o_uci_abort = uci_abort;
  assign o_uci_a = low_a_r;
  assign o_uci_e = low_e_r;
  assign o_uci_two_blocks = low_two_blocks_r;
  assign o_uci_log2_n = low_log2_n_r;

  logic unused_signals;
  assign unused_signals = ^{high_cand_addr_r, low_pay_addr_r, low_pay_words_r, i_rd_idle};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_engine_job :
  assert property (@(posedge clk) disable iff (!rst_n) !(high_r == SLOT_ENGINE && low_r == SLOT_ENGINE));

  a_engine_owner :
  assert property (@(posedge clk) disable iff (!rst_n) engine_r != ENG_IDLE |->
      (engine_ring_r == 1'(RING_HIGH) ? high_r : low_r) == SLOT_ENGINE);

  a_engine_free :
  assert property (@(posedge clk) disable iff (!rst_n) engine_r == ENG_IDLE |->
      high_r != SLOT_ENGINE && low_r != SLOT_ENGINE);

  a_read_owner :
  assert property (@(posedge clk) disable iff (!rst_n) !i_rd_idle |-> engine_r inside {ENG_DESC, ENG_CAND, ENG_PAY});

  a_read_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) o_rd_start |-> i_rd_idle);

  a_srch_start :
  assert property (@(posedge clk) disable iff (!rst_n) o_srch_start |-> i_srch_idle && i_lock_valid && !i_wr_rec_busy);

  a_srch_locked :
  assert property (@(posedge clk) disable iff (!rst_n) engine_r == ENG_SRCH |-> i_lock_valid);

  a_srch_counts :
  assert property (@(posedge clk) disable iff (!rst_n) i_srch_done |->
      i_srch_att_count <= ATT_COUNT_W'(CAND_MAX) && i_srch_hit_count <= i_srch_att_count);

  a_uci_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) o_uci_start |-> i_uci_idle);

  a_uci_n_selected :
  assert property (@(posedge clk) disable iff (!rst_n) o_uci_start |->
      !low_select_r && low_log2_n_r >= LOG_N_W'(LOG_N_MIN) && low_log2_n_r <= LOG_N_W'(LOG_N_MAX_UL));

  a_wait_pairs :
  assert property (@(posedge clk) disable iff (!rst_n) !(o_wait_start && o_wait_stop));
`endif

endmodule
