// Job queue: descriptor rings, job scheduling, abort and result writes over the AXI4 manager port.
module kal_jobq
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

    output logic [  AXI_ID_W-1:0] m_axi_awid,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [ AXI_LEN_W-1:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic                  m_axi_awlock,
    output logic [           3:0] m_axi_awcache,
    output logic [           2:0] m_axi_awprot,
    output logic [           3:0] m_axi_awqos,
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    input  logic [  AXI_ID_W-1:0] m_axi_bid,
    input  logic [           1:0] m_axi_bresp,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,
    output logic [  AXI_ID_W-1:0] m_axi_arid,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [ AXI_LEN_W-1:0] m_axi_arlen,
    output logic [           2:0] m_axi_arsize,
    output logic [           1:0] m_axi_arburst,
    output logic                  m_axi_arlock,
    output logic [           3:0] m_axi_arcache,
    output logic [           2:0] m_axi_arprot,
    output logic [           3:0] m_axi_arqos,
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    input  logic [  AXI_ID_W-1:0] m_axi_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,

    input  logic                                            i_enable,
    input  logic                                            i_abort,
    output logic                                            o_abort_done,
    input  logic        [METRIC_THR_W-1:0]                  i_metric_thr,
    input  logic        [   CCE_SUM_W-1:0]                  i_erase_thr,
    input  logic        [      NMAG_W-1:0]                  i_norm_target,
    input  logic        [        PM_W-1:0]                  i_shadow_margin,
    input  logic        [       RINGS-1:0][ AXI_ADDR_W-1:0] i_ring_base,
    input  logic        [       RINGS-1:0][RING_SIZE_W-1:0] i_ring_size,
    input  logic        [       RINGS-1:0][ RING_IDX_W-1:0] i_ring_producer,
    input  logic        [       RINGS-1:0][ RING_IDX_W-1:0] i_ring_consumer,
    output logic        [       RINGS-1:0]                  o_consumer_step,
    output logic                                            o_busy,
    output logic                                            o_running,
    output logic                                            o_waiting,
    output logic                                            o_job_retire,
    output logic                                            o_job_ring,
    output job_status_e                                     o_job_status,
    output logic                                            o_job_deadline,
    output logic        [JOB_CYCLES_W-1:0]                  o_job_cycles,
    output logic                                            o_job_result_error,
    output logic        [  AXI_ADDR_W-1:0]                  o_job_result_error_addr,
    output logic                                            o_fetch_error,
    output logic                                            o_fetch_error_ring,
    output logic        [  RING_IDX_W-1:0]                  o_fetch_error_index,
    output logic        [  AXI_ADDR_W-1:0]                  o_fetch_error_addr,
    input  logic        [       BANKS-1:0]                  i_bank_expire,
    output logic                                            o_wait_start,
    output logic                                            o_wait_stop,
    input  logic                                            i_wait_expire,

    output logic              o_lock_req,
    output logic [SLOT_W-1:0] o_lock_slot,
    input  logic              i_lock_valid,
    input  logic              i_lock_bank,
    input  logic [   CCE_W:0] i_lock_cces,
    input  logic              i_lock_stale,

    output logic                                                o_srch_start,
    output decode_job_t                                         o_srch_job,
    output logic                                                o_srch_bank,
    output logic        [             CCE_W:0]                  o_srch_bank_cces,
    input  logic        [       ATT_IDX_W-1:0]                  i_srch_cand_idx,
    output logic        [    CAND_ENTRY_W-1:0]                  o_srch_cand_entry,
    output logic                                                o_srch_deadline,
    output logic                                                o_srch_abort,
    input  logic                                                i_srch_idle,
    input  logic                                                i_srch_done,
    input  job_status_e                                         i_srch_status,
    input  logic        [     ATT_COUNT_W-1:0]                  i_srch_att_count,
    input  logic        [     ATT_COUNT_W-1:0]                  i_srch_hit_count,
    input  logic        [ATT_STATUS_COUNT-1:0][ATT_COUNT_W-1:0] i_srch_status_count,
    output logic        [       ATT_IDX_W-1:0]                  o_srch_rec_idx,
    input  logic        [    ATT_RECORD_W-1:0]                  i_srch_rec,
    output logic        [       ATT_IDX_W-1:0]                  o_srch_hit_idx,
    input  logic        [     HIT_ENTRY_W-1:0]                  i_srch_hit,

    output logic                  o_uci_start,
    output logic [   A_UCI_W-1:0] o_uci_a,
    output logic [       E_W-1:0] o_uci_e,
    output logic [   LOG_N_W-1:0] o_uci_log2_n,
    output logic                  o_uci_abort,
    input  logic [ PAY_IDX_W-1:0] i_uci_pay_idx,
    output logic [AXI_DATA_W-1:0] o_uci_pay_word,
    input  logic                  i_uci_done,
    input  logic                  i_uci_idle
);

  localparam int unsigned HELD_W = 2;  // a ring has at most two jobs held: one in its slot, one being written

  typedef enum logic [3:0] {
    ENG_IDLE   = 4'd0,
    ENG_DESC   = 4'd1,
    ENG_CHECK  = 4'd2,
    ENG_CAND   = 4'd3,
    ENG_MATCH  = 4'd4,
    ENG_DECIDE = 4'd5,
    ENG_SRCH   = 4'd6,
    ENG_PAY    = 4'd7,
    ENG_ENC    = 4'd8
  } engine_state_e;

  typedef enum logic [2:0] {
    SLOT_EMPTY  = 3'd0,
    SLOT_ENGINE = 3'd1,  // on the engine, from descriptor fetch to final status
    SLOT_WAIT   = 3'd2,  // decode job waiting for its bank
    SLOT_LOCKED = 3'd3,  // bank locked, waiting for the engine
    SLOT_FINAL  = 3'd4   // final status, waiting for the result writer
  } slot_state_e;

  // READ ENGINE
  logic                    rd_start;
  logic [ BEAT_ADDR_W-1:0] rd_addr;
  logic [READ_BEATS_W-1:0] rd_beats;
  logic                    rd_idle;
  logic                    rd_beat_valid;
  logic [READ_BEATS_W-1:0] rd_beat_index;
  logic [  AXI_DATA_W-1:0] rd_beat_data;
  logic                    rd_done;
  logic                    rd_error;

  kal_axi_rd u_rd (
      .clk          (clk),
      .rst_n        (rst_n),
      .i_start      (rd_start),
      .i_addr       (rd_addr),
      .i_beats      (rd_beats),
      .o_idle       (rd_idle),
      .o_beat_valid (rd_beat_valid),
      .o_beat_index (rd_beat_index),
      .o_beat_data  (rd_beat_data),
      .o_done       (rd_done),
      .o_error      (rd_error),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock (m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arqos  (m_axi_arqos),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready)
  );

  // RESULT WRITER
  logic          wr_entry_valid;
  result_entry_t wr_entry;
  logic          wr_entry_ready;
  logic          wr_busy;
  logic          wr_rec_busy;

  kal_jobq_wr u_wr (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .i_entry_valid          (wr_entry_valid),
      .i_entry                (wr_entry),
      .o_entry_ready          (wr_entry_ready),
      .o_busy                 (wr_busy),
      .o_rec_busy             (wr_rec_busy),
      .o_rec_idx              (o_srch_rec_idx),
      .i_rec                  (i_srch_rec),
      .o_hit_idx              (o_srch_hit_idx),
      .i_hit                  (i_srch_hit),
      .o_job_retire           (o_job_retire),
      .o_job_ring             (o_job_ring),
      .o_job_status           (o_job_status),
      .o_job_deadline         (o_job_deadline),
      .o_job_cycles           (o_job_cycles),
      .o_job_result_error     (o_job_result_error),
      .o_job_result_error_addr(o_job_result_error_addr),
      .o_fetch_error          (o_fetch_error),
      .o_fetch_error_ring     (o_fetch_error_ring),
      .o_fetch_error_index    (o_fetch_error_index),
      .o_fetch_error_addr     (o_fetch_error_addr),
      .o_consumer_step        (o_consumer_step),
      .m_axi_awid             (m_axi_awid),
      .m_axi_awaddr           (m_axi_awaddr),
      .m_axi_awlen            (m_axi_awlen),
      .m_axi_awsize           (m_axi_awsize),
      .m_axi_awburst          (m_axi_awburst),
      .m_axi_awlock           (m_axi_awlock),
      .m_axi_awcache          (m_axi_awcache),
      .m_axi_awprot           (m_axi_awprot),
      .m_axi_awqos            (m_axi_awqos),
      .m_axi_awvalid          (m_axi_awvalid),
      .m_axi_awready          (m_axi_awready),
      .m_axi_wdata            (m_axi_wdata),
      .m_axi_wstrb            (m_axi_wstrb),
      .m_axi_wlast            (m_axi_wlast),
      .m_axi_wvalid           (m_axi_wvalid),
      .m_axi_wready           (m_axi_wready),
      .m_axi_bid              (m_axi_bid),
      .m_axi_bresp            (m_axi_bresp),
      .m_axi_bvalid           (m_axi_bvalid),
      .m_axi_bready           (m_axi_bready)
  );

  // DESCRIPTOR CAPTURE AND CHECKS
  logic          [ DESC_BEATS-1:0]                 desc_wr_en;
  logic          [ DESC_BEATS-1:0][AXI_DATA_W-1:0] desc_wr_data;
  logic          [ DESC_BEATS-1:0][AXI_DATA_W-1:0] desc_words;
  logic          [ AXI_DATA_W-1:0]                 desc_rd_unused;
  logic                                            engine_ring_r;
  logic          [           31:0]                 desc_tag;
  logic          [            3:0]                 desc_mode;
  logic          [BEAT_ADDR_W-1:0]                 desc_result_addr;
  job_status_e                                     desc_verdict;
  logic                                            desc_is_decode;
  decode_job_t                                     desc_job;
  logic          [     SLOT_W-1:0]                 desc_slot;
  logic          [BEAT_ADDR_W-1:0]                 desc_cand_addr;
  logic          [ATT_COUNT_W-1:0]                 desc_attempts;
  logic          [BEAT_ADDR_W-1:0]                 desc_pay_addr;
  logic          [  PAY_IDX_W-1:0]                 desc_pay_words;
  logic          [    A_UCI_W-1:0]                 desc_uci_a;
  logic          [        E_W-1:0]                 desc_uci_e;
  logic          [    LOG_N_W-1:0]                 desc_uci_log2_n;
  engine_state_e                                   engine_r;

  always_comb begin
    for (int w = 0; w < DESC_BEATS; w++) begin
      desc_wr_en[w]   = engine_r == ENG_DESC && rd_beat_valid && rd_beat_index == READ_BEATS_W'(w);
      desc_wr_data[w] = rd_beat_data;
    end
  end

  kal_regarray #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(DESC_BEATS)
  ) u_desc (
      .clk      (clk),
      .rst_n    (rst_n),
      .i_wr_en  (desc_wr_en),
      .i_wr_data(desc_wr_data),
      .i_rd_addr('0),
      .o_rd_data(desc_rd_unused),
      .o_words  (desc_words)
  );

  kal_jobq_desc u_check (
      .i_desc       (desc_words),
      .i_ring       (engine_ring_r),
      .o_tag        (desc_tag),
      .o_mode       (desc_mode),
      .o_result_addr(desc_result_addr),
      .o_verdict    (desc_verdict),
      .o_is_decode  (desc_is_decode),
      .o_job        (desc_job),
      .o_slot       (desc_slot),
      .o_cand_addr  (desc_cand_addr),
      .o_attempts   (desc_attempts),
      .o_pay_addr   (desc_pay_addr),
      .o_pay_words  (desc_pay_words),
      .o_uci_a      (desc_uci_a),
      .o_uci_e      (desc_uci_e),
      .o_uci_log2_n (desc_uci_log2_n)
  );

  // CANDIDATE LIST AND PAYLOAD BUFFERS
  logic [    CAND_MAX-1:0]                   cand_wr_en;
  logic [    CAND_MAX-1:0][CAND_ENTRY_W-1:0] cand_wr_data;
  logic [    CAND_MAX-1:0][CAND_ENTRY_W-1:0] cand_words_unused;
  logic [CAND_ENTRY_W-1:0]                   cand_rd_data;
  logic [CAND_ENTRY_W-1:0]                   cand_entry_r;
  logic [   PAY_WORDS-1:0]                   pay_wr_en;
  logic [   PAY_WORDS-1:0][  AXI_DATA_W-1:0] pay_wr_data;
  logic [   PAY_WORDS-1:0][  AXI_DATA_W-1:0] pay_words_unused;
  logic [  AXI_DATA_W-1:0]                   pay_rd_data;
  logic [  AXI_DATA_W-1:0]                   pay_word_r;

  always_comb begin
    for (int c = 0; c < CAND_MAX; c++) begin
      cand_wr_en[c]   = engine_r == ENG_CAND && rd_beat_valid && rd_beat_index == READ_BEATS_W'(c);
      cand_wr_data[c] = rd_beat_data;
    end
    for (int w = 0; w < PAY_WORDS; w++) begin
      pay_wr_en[w]   = engine_r == ENG_PAY && rd_beat_valid && rd_beat_index == READ_BEATS_W'(w);
      pay_wr_data[w] = rd_beat_data;
    end
  end

  kal_regarray #(
      .WIDTH(CAND_ENTRY_W),
      .DEPTH(CAND_MAX)
  ) u_cand (
      .clk      (clk),
      .rst_n    (rst_n),
      .i_wr_en  (cand_wr_en),
      .i_wr_data(cand_wr_data),
      .i_rd_addr(i_srch_cand_idx),
      .o_rd_data(cand_rd_data),
      .o_words  (cand_words_unused)
  );

  kal_regarray #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(PAY_WORDS)
  ) u_pay (
      .clk      (clk),
      .rst_n    (rst_n),
      .i_wr_en  (pay_wr_en),
      .i_wr_data(pay_wr_data),
      .i_rd_addr(i_uci_pay_idx),
      .o_rd_data(pay_rd_data),
      .o_words  (pay_words_unused)
  );

  always_ff @(posedge clk) begin
    cand_entry_r <= cand_rd_data;
    pay_word_r   <= pay_rd_data;
  end

  assign o_srch_cand_entry = cand_entry_r;
  assign o_uci_pay_word    = pay_word_r;

  // RING FETCH INDICES
  // The fetch index is the consumer index plus the jobs of the ring still held, so it restarts from CONSUMER
  // whenever the ring holds no job. Index and base are registered to keep the ring ports out of the address adder.
  // They lag a BASE or SIZE write by one cycle, which is safe because kal_regs takes those writes only while ENABLE
  // and BUSY are 0 and commits the next ENABLE write at least two cycles later.
  logic [RINGS-1:0][           HELD_W-1:0] held_r;
  logic [RINGS-1:0]                        ring_fetch;
  logic [RINGS-1:0][       RING_IDX_W-1:0] ring_mask;
  logic [RINGS-1:0][       RING_IDX_W-1:0] index_held;
  logic [RINGS-1:0][       RING_IDX_W-1:0] index_fetched;
  logic [RINGS-1:0][       RING_IDX_W-1:0] fetch_index_r;
  logic [RINGS-1:0][AXI_ADDR_W-1:DESC_LSB] ring_base_r;
  logic [RINGS-1:0]                        ring_pending;
  logic [RINGS-1:0][       AXI_ADDR_W-1:0] fetch_addr;

  always_comb begin
    for (int ring = 0; ring < RINGS; ring++) begin
      ring_mask[ring] = RING_IDX_W'(((RING_IDX_W + 1)'(1) << i_ring_size[ring]) - 1'b1);
      index_held[ring] = (i_ring_consumer[ring] + RING_IDX_W'(held_r[ring])) & ring_mask[ring];
      index_fetched[ring] = (i_ring_consumer[ring] + RING_IDX_W'(held_r[ring]) + 1'b1) & ring_mask[ring];
      ring_pending[ring] = fetch_index_r[ring] != i_ring_producer[ring];
      fetch_addr[ring] = {ring_base_r[ring] + (AXI_ADDR_W - DESC_LSB)'(fetch_index_r[ring]), DESC_LSB'(0)};
    end
  end

  // A consumer step and the drop of held_r land in the same cycle, so only a fetch moves the index. Both sums are
  // ready before the fetch decision, which keeps the PRODUCER compare out of the adder.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_index_r <= '0;
    end else begin
      for (int ring = 0; ring < RINGS; ring++) begin
        fetch_index_r[ring] <= ring_fetch[ring] ? index_fetched[ring] : index_held[ring];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int ring = 0; ring < RINGS; ring++) begin
      ring_base_r[ring] <= i_ring_base[ring][AXI_ADDR_W-1:DESC_LSB];
    end
  end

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
  logic          [     LOG_N_W-1:0] low_log2_n_r;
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
  assign srch_free = i_srch_idle && !wr_rec_busy;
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

  assign high_next_held = high_r == SLOT_FINAL && ring_pending[RING_HIGH];
  assign high_granted   = high_r == SLOT_WAIT && lock_grant;

  always_comb begin
    start_high_job = 1'b0;
    fetch_high     = 1'b0;
    fetch_low      = 1'b0;
    if (engine_r == ENG_IDLE) begin
      if (high_r == SLOT_LOCKED) begin
        start_high_job = srch_free && !high_abort;
      end else if (high_r == SLOT_EMPTY && fetch_open && ring_pending[RING_HIGH]) begin
        fetch_high = 1'b1;
      end else if (low_r == SLOT_EMPTY && fetch_open && ring_pending[RING_LOW] && i_uci_idle && !high_next_held &&
                   !high_granted) begin
        fetch_low = 1'b1;
      end
    end
  end

  assign ring_fetch[RING_HIGH] = fetch_high;
  assign ring_fetch[RING_LOW]  = fetch_low;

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
    rd_start        = 1'b0;
    rd_addr         = '0;
    rd_beats        = '0;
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
      rd_start        = 1'b1;
      rd_addr         = fetch_addr[engine_ring_nxt][AXI_ADDR_W-1:BEAT_LSB];
      rd_beats        = READ_BEATS_W'(DESC_BEATS);
    end

    if (fetch_high) begin
      high_nxt                 = SLOT_ENGINE;
      high_entry_nxt           = '0;
      high_entry_nxt.ring      = 1'(RING_HIGH);
      high_entry_nxt.index     = fetch_index_r[RING_HIGH];
      high_entry_nxt.desc_addr = fetch_addr[RING_HIGH];
    end

    if (fetch_low) begin
      low_nxt                 = SLOT_ENGINE;
      low_entry_nxt           = '0;
      low_entry_nxt.ring      = 1'(RING_LOW);
      low_entry_nxt.index     = fetch_index_r[RING_LOW];
      low_entry_nxt.desc_addr = fetch_addr[RING_LOW];
    end

    // Engine phases
    case (engine_r)
      ENG_DESC: begin
        if (rd_done) begin
          engine_nxt = rd_error ? ENG_IDLE : ENG_CHECK;
          if (rd_error && engine_ring_r == 1'(RING_HIGH)) begin
            high_nxt            = SLOT_FINAL;
            high_entry_nxt.kind = ENTRY_FETCH_ERROR;
          end
          if (rd_error && engine_ring_r == 1'(RING_LOW)) begin
            low_nxt            = SLOT_FINAL;
            low_entry_nxt.kind = ENTRY_FETCH_ERROR;
          end
        end
      end

      ENG_CHECK: begin
        if (engine_ring_r == 1'(RING_HIGH)) begin
          check_high                 = 1'b1;
          high_entry_nxt.tag         = desc_tag;
          high_entry_nxt.mode        = desc_mode;
          high_entry_nxt.result_addr = desc_result_addr;
          high_entry_nxt.attempts    = desc_attempts;
          engine_nxt                 = ENG_IDLE;
          high_nxt                   = SLOT_FINAL;
          if (desc_verdict != JOB_OK) begin
            high_entry_nxt = skipped_entry(high_entry_nxt, JOB_MALFORMED, '0);
          end else if (high_abort) begin
            high_entry_nxt = skipped_entry(high_entry_nxt, JOB_ABORTED, desc_attempts);
          end else if (desc_attempts == '0) begin
            high_entry_nxt = skipped_entry(high_entry_nxt, JOB_OK, '0);
          end else if (desc_job.mode == MODE_PDCCH) begin
            engine_nxt = ENG_CAND;
            high_nxt   = SLOT_ENGINE;
            rd_start   = 1'b1;
            rd_addr    = desc_cand_addr;
            rd_beats   = READ_BEATS_W'(desc_attempts);
          end else begin
            engine_nxt = ENG_MATCH;
            high_nxt   = SLOT_ENGINE;
          end
        end else begin
          check_low                 = 1'b1;
          low_entry_nxt.tag         = desc_tag;
          low_entry_nxt.mode        = desc_mode;
          low_entry_nxt.result_addr = desc_result_addr;
          engine_nxt                = ENG_IDLE;
          low_nxt                   = SLOT_FINAL;
          if (desc_verdict == JOB_MALFORMED) begin
            low_entry_nxt.status = JOB_MALFORMED;
          end else if (low_abort) begin
            low_entry_nxt.status = JOB_ABORTED;
          end else if (desc_verdict == JOB_UNSUPPORTED) begin
            low_entry_nxt.status = JOB_UNSUPPORTED;
          end else begin
            engine_nxt   = ENG_PAY;
            low_nxt      = SLOT_ENGINE;
            cycles_clear = 1'b1;
            rd_start     = 1'b1;
            rd_addr      = desc_pay_addr;
            rd_beats     = READ_BEATS_W'(desc_pay_words);
          end
        end
      end

      ENG_CAND: begin
        if (rd_done) begin
          engine_nxt = ENG_MATCH;
          if (rd_error) begin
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
        if (rd_done) begin
          engine_nxt = ENG_IDLE;
          low_nxt    = SLOT_FINAL;
          low_entry_nxt.cycles = cycles_r;
          if (rd_error) begin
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
            low_entry_nxt.e      = low_e_r;
            low_entry_nxt.n      = N_W'(1) << low_log2_n_r;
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
    high_accept = high_turn && wr_entry_ready;
    low_accept  = low_r == SLOT_FINAL && wr_entry_ready && !high_accept;
    if (high_accept) high_nxt = SLOT_EMPTY;
    if (low_accept) low_nxt = SLOT_EMPTY;
  end

  // The high ring takes the writer first, but a final low-ring job goes next once the writer has taken a high-ring
  // job. A steady stream of high-ring results would otherwise hold back a UCI result and its CONSUMER step for good.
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
      held_r           <= '0;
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

      for (int ring = 0; ring < RINGS; ring++) begin
        held_r[ring] <= held_r[ring] + HELD_W'(rd_start && engine_nxt == ENG_DESC && engine_ring_nxt == 1'(ring)) -
            HELD_W'(o_consumer_step[ring]);
      end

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
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      high_job_r          <= '0;
      high_slot_r         <= '0;
      high_cand_addr_r    <= '0;
      low_pay_addr_r      <= '0;
      low_pay_words_r     <= '0;
      low_a_r             <= '0;
      low_e_r             <= '0;
      low_log2_n_r        <= '0;
      cfg_metric_thr_r    <= '0;
      cfg_erase_thr_r     <= '0;
      cfg_norm_target_r   <= '0;
      cfg_shadow_margin_r <= '0;
    end else begin
      if (check_high) begin
        high_job_r       <= desc_job;
        high_slot_r      <= desc_slot;
        high_cand_addr_r <= desc_cand_addr;
      end
      if (check_low) begin
        low_pay_addr_r  <= desc_pay_addr;
        low_pay_words_r <= desc_pay_words;
        low_a_r         <= desc_uci_a;
        low_e_r         <= desc_uci_e;
        low_log2_n_r    <= desc_uci_log2_n;
      end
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

  assign abort_done = aborting_r && high_r == SLOT_EMPTY && low_r == SLOT_EMPTY && !wr_busy;

  assign o_abort_done = abort_done;
  assign o_busy = high_r != SLOT_EMPTY || low_r != SLOT_EMPTY || wr_busy;
  assign o_running = engine_r != ENG_IDLE;
  assign o_waiting = high_r == SLOT_WAIT;
  assign o_wait_start = wait_start;
  assign o_wait_stop = wait_stop;

  assign o_lock_req = !lock_drop_r && (high_r inside {SLOT_WAIT, SLOT_LOCKED} ||
      (engine_ring_r == 1'(RING_HIGH) && engine_r inside {ENG_MATCH, ENG_DECIDE, ENG_SRCH}));
  assign o_lock_slot = high_slot_r;

  assign o_srch_start = start_high_job;
  assign o_srch_bank = i_lock_bank;
  assign o_srch_bank_cces = i_lock_cces;
  assign o_srch_deadline = engine_r == ENG_SRCH && (expire_locked || deadline_early_r);
  assign o_srch_abort = engine_r == ENG_SRCH && high_abort;

  assign o_uci_start = uci_start;
  assign o_uci_abort = uci_abort;
  assign o_uci_a = low_a_r;
  assign o_uci_e = low_e_r;
  assign o_uci_log2_n = low_log2_n_r;

  logic unused_signals;
  assign unused_signals = ^{desc_rd_unused, cand_words_unused, pay_words_unused, desc_is_decode, high_cand_addr_r,
                            low_pay_addr_r, low_pay_words_r, rd_idle};

  // ASSERTIONS
`ifndef SYNTHESIS
  // Job bookkeeping: every descriptor fetch yields one consumer step, with exactly one retired result or one
  // logged fetch error, and the jobs in between are the ones the ring holds.
  logic [RINGS-1:0][31:0] fetched_r;
  logic [RINGS-1:0][31:0] stepped_r;
  logic [RINGS-1:0][31:0] reported_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetched_r  <= '0;
      stepped_r  <= '0;
      reported_r <= '0;
    end else begin
      for (int ring = 0; ring < RINGS; ring++) begin
        fetched_r[ring] <= fetched_r[ring] + 32'(rd_start && engine_nxt == ENG_DESC && engine_ring_nxt == 1'(ring));
        stepped_r[ring] <= stepped_r[ring] + 32'(o_consumer_step[ring]);
        reported_r[ring] <= reported_r[ring] + 32'(o_job_retire && o_job_ring == 1'(ring)) +
            32'(o_fetch_error && o_fetch_error_ring == 1'(ring));
      end
    end
  end

  for (genvar ring = 0; ring < RINGS; ring++) begin : g_ring_checks
    a_step_per_report :
    assert property (@(posedge clk) disable iff (!rst_n) stepped_r[ring] == reported_r[ring]);

    a_held_jobs :
    assert property (@(posedge clk) disable iff (!rst_n) fetched_r[ring] - stepped_r[ring] == 32'(held_r[ring]));

    a_held_bound :
    assert property (@(posedge clk) disable iff (!rst_n) held_r[ring] <= HELD_W'(2));
  end

  a_step_has_report :
  assert property (@(posedge clk) disable iff (!rst_n) o_consumer_step != '0 |-> o_job_retire ^ o_fetch_error);

  a_one_engine_job :
  assert property (@(posedge clk) disable iff (!rst_n) !(high_r == SLOT_ENGINE && low_r == SLOT_ENGINE));

  a_engine_owner :
  assert property (@(posedge clk) disable iff (!rst_n) engine_r != ENG_IDLE |->
      (engine_ring_r == 1'(RING_HIGH) ? high_r : low_r) == SLOT_ENGINE);

  a_engine_free :
  assert property (@(posedge clk) disable iff (!rst_n) engine_r == ENG_IDLE |->
      high_r != SLOT_ENGINE && low_r != SLOT_ENGINE);

  a_read_owner :
  assert property (@(posedge clk) disable iff (!rst_n) !rd_idle |-> engine_r inside {ENG_DESC, ENG_CAND, ENG_PAY});

  a_read_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) rd_start |-> rd_idle);

  a_srch_start :
  assert property (@(posedge clk) disable iff (!rst_n) o_srch_start |-> i_srch_idle && i_lock_valid && !wr_rec_busy);

  a_srch_locked :
  assert property (@(posedge clk) disable iff (!rst_n) engine_r == ENG_SRCH |-> i_lock_valid);

  a_srch_counts :
  assert property (@(posedge clk) disable iff (!rst_n) i_srch_done |->
      i_srch_att_count <= ATT_COUNT_W'(CAND_MAX) && i_srch_hit_count <= i_srch_att_count);

  a_uci_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) o_uci_start |-> i_uci_idle);

  a_wait_pairs :
  assert property (@(posedge clk) disable iff (!rst_n) !(o_wait_start && o_wait_stop));

  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_axi_arvalid && !m_axi_rready && !m_axi_awvalid && !m_axi_wvalid &&
                   !m_axi_bready);

  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arlen
  ));

  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ));

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wlast
  ));

  a_ar_len :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> m_axi_arlen < AXI_LEN_W'(BURST_MAX));

  a_aw_len :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> m_axi_awlen < AXI_LEN_W'(BURST_MAX));

  a_ar_page :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |->
      (13'(m_axi_araddr[PAGE_LSB-1:0]) + ((13'(m_axi_arlen) + 13'd1) << BEAT_LSB)) <= 13'(1 << PAGE_LSB));

  a_aw_page :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |->
      (13'(m_axi_awaddr[PAGE_LSB-1:0]) + ((13'(m_axi_awlen) + 13'd1) << BEAT_LSB)) <= 13'(1 << PAGE_LSB));
`endif

endmodule
