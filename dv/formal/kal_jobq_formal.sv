// Whole-job proof harness of kal_jobq with four-entry rings, an abstract AXI4 memory and abstract engines.
module kal_jobq_formal
  import kal_pkg::*;
  import kal_jobq_pkg::*;
  import kal_regs_pkg::RINGS;
  import kal_regs_pkg::RING_HIGH;
  import kal_regs_pkg::RING_LOW;
  import kal_regs_pkg::RING_IDX_W;
  import kal_regs_pkg::JOB_CYCLES_W;
(
    input logic clk,

    input logic                  i_arready,
    input logic [AXI_DATA_W-1:0] i_rdata,
    input logic [           1:0] i_rresp,
    input logic                  i_rvalid,
    input logic                  i_awready,
    input logic                  i_wready,
    input logic [           1:0] i_bresp,
    input logic                  i_bvalid,

    input logic             i_enable,
    input logic             i_abort,
    input logic [RINGS-1:0] i_post,
    input logic             i_wait_expire,
    input logic [BANKS-1:0] i_bank_expire,
    input logic             i_lock_grant,
    input logic             i_lock_bank,
    input logic             i_lock_stale,

    input logic                                                i_srch_done,
    input job_status_e                                         i_srch_status,
    input logic        [     ATT_COUNT_W-1:0]                  i_srch_hit_count,
    input logic        [ATT_STATUS_COUNT-1:0][ATT_COUNT_W-1:0] i_srch_status_count,
    input logic        [    ATT_RECORD_W-1:0]                  i_srch_rec,
    input logic        [     HIT_ENTRY_W-1:0]                  i_srch_hit,
    input logic                                                i_uci_done,
    input logic                                                i_drain_end
);

  localparam int unsigned SIZE_LOG2 = 2;  // four descriptors, three jobs per ring
  localparam int unsigned RING_MASK = (1 << SIZE_LOG2) - 1;
  localparam int unsigned SEQ_W = 3;  // job sequence number of a ring, carried in the tag
  localparam int unsigned TIMER_W = 10;
  localparam int unsigned CAND_SMALL = 2;  // candidates of a PDCCH job
  localparam int unsigned UCI_A_SMALL = 128;  // payload bits of a UCI job
  localparam logic [AXI_ADDR_W-1:0] HIGH_BASE = 40'h80_0000_0000;
  localparam logic [AXI_ADDR_W-1:0] LOW_BASE = 40'hC0_0000_0000;

  // Delay bounds of the environment in cycles
  localparam int unsigned AXI_STALL = 2;
  localparam int unsigned SRCH_CYCLES = 6;
  localparam int unsigned ENC_CYCLES = 4;
  localparam int unsigned DRAIN_CYCLES = 4;
  localparam int unsigned WAIT_CYCLES = 4;

  // Cycles from an abort to the result of the waiting job it ends
  localparam int unsigned ABORT_BOUND = 128;

  // RESET
  logic [1:0] step_r = '0;
  logic       rst_n;

  always_ff @(posedge clk) begin
    if (step_r != 2'd3) step_r <= step_r + 2'd1;
  end

  assign rst_n = step_r != '0;

  // DESIGN
  logic        [    AXI_ID_W-1:0]                  awid;
  logic        [  AXI_ADDR_W-1:0]                  awaddr;
  logic        [   AXI_LEN_W-1:0]                  awlen;
  logic        [             2:0]                  awsize;
  logic        [             1:0]                  awburst;
  logic                                            awlock;
  logic        [             3:0]                  awcache;
  logic        [             2:0]                  awprot;
  logic        [             3:0]                  awqos;
  logic                                            awvalid;
  logic        [  AXI_DATA_W-1:0]                  wdata;
  logic        [  AXI_STRB_W-1:0]                  wstrb;
  logic                                            wlast;
  logic                                            wvalid;
  logic                                            bready;
  logic        [    AXI_ID_W-1:0]                  arid;
  logic        [  AXI_ADDR_W-1:0]                  araddr;
  logic        [   AXI_LEN_W-1:0]                  arlen;
  logic        [             2:0]                  arsize;
  logic        [             1:0]                  arburst;
  logic                                            arlock;
  logic        [             3:0]                  arcache;
  logic        [             2:0]                  arprot;
  logic        [             3:0]                  arqos;
  logic                                            arvalid;
  logic                                            rready;

  logic                                            abort_done;
  logic        [       RINGS-1:0][ AXI_ADDR_W-1:0] ring_base;
  logic        [       RINGS-1:0][RING_SIZE_W-1:0] ring_size;
  logic        [       RINGS-1:0][ RING_IDX_W-1:0] producer_r;
  logic        [       RINGS-1:0][ RING_IDX_W-1:0] consumer_r;
  logic        [       RINGS-1:0]                  consumer_step;
  logic                                            busy;
  logic                                            running;
  logic                                            waiting;
  logic                                            job_retire;
  logic                                            job_ring;
  job_status_e                                     job_status;
  logic                                            job_deadline;
  logic        [JOB_CYCLES_W-1:0]                  job_cycles;
  logic                                            job_result_error;
  logic        [  AXI_ADDR_W-1:0]                  job_result_error_addr;
  logic                                            fetch_error;
  logic                                            fetch_error_ring;
  logic        [  RING_IDX_W-1:0]                  fetch_error_index;
  logic        [  AXI_ADDR_W-1:0]                  fetch_error_addr;
  logic                                            wait_start;
  logic                                            wait_stop;
  logic                                            lock_req;
  logic        [      SLOT_W-1:0]                  lock_slot;
  logic                                            lock_valid_r;
  logic                                            lock_stale_r;
  logic                                            srch_start;
  decode_job_t                                     srch_job;
  logic                                            srch_bank;
  logic        [         CCE_W:0]                  srch_bank_cces;
  logic        [CAND_ENTRY_W-1:0]                  srch_cand_entry;
  logic                                            srch_deadline;
  logic                                            srch_abort;
  logic        [   ATT_IDX_W-1:0]                  srch_rec_idx;
  logic        [   ATT_IDX_W-1:0]                  srch_hit_idx;
  logic                                            srch_busy_r;
  logic                                            uci_start;
  logic        [     A_UCI_W-1:0]                  uci_a;
  logic        [         E_W-1:0]                  uci_e;
  logic                                            uci_two_blocks;
  logic        [     LOG_N_W-1:0]                  uci_log2_n;
  logic                                            uci_abort;
  logic        [  AXI_DATA_W-1:0]                  uci_pay_word;
  logic                                            enc_busy_r;
  logic                                            drain_r;

  assign ring_base = {LOW_BASE, HIGH_BASE};
  assign ring_size = {RING_SIZE_W'(SIZE_LOG2), RING_SIZE_W'(SIZE_LOG2)};

  kal_jobq u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .m_axi_awid             (awid),
      .m_axi_awaddr           (awaddr),
      .m_axi_awlen            (awlen),
      .m_axi_awsize           (awsize),
      .m_axi_awburst          (awburst),
      .m_axi_awlock           (awlock),
      .m_axi_awcache          (awcache),
      .m_axi_awprot           (awprot),
      .m_axi_awqos            (awqos),
      .m_axi_awvalid          (awvalid),
      .m_axi_awready          (i_awready),
      .m_axi_wdata            (wdata),
      .m_axi_wstrb            (wstrb),
      .m_axi_wlast            (wlast),
      .m_axi_wvalid           (wvalid),
      .m_axi_wready           (i_wready),
      .m_axi_bid              ('0),
      .m_axi_bresp            (i_bresp),
      .m_axi_bvalid           (i_bvalid),
      .m_axi_bready           (bready),
      .m_axi_arid             (arid),
      .m_axi_araddr           (araddr),
      .m_axi_arlen            (arlen),
      .m_axi_arsize           (arsize),
      .m_axi_arburst          (arburst),
      .m_axi_arlock           (arlock),
      .m_axi_arcache          (arcache),
      .m_axi_arprot           (arprot),
      .m_axi_arqos            (arqos),
      .m_axi_arvalid          (arvalid),
      .m_axi_arready          (i_arready),
      .m_axi_rid              ('0),
      .m_axi_rdata            (i_rdata),
      .m_axi_rresp            (i_rresp),
      .m_axi_rlast            (1'b0),
      .m_axi_rvalid           (i_rvalid),
      .m_axi_rready           (rready),
      .i_enable               (i_enable),
      .i_abort                (i_abort),
      .o_abort_done           (abort_done),
      .i_metric_thr           ('0),
      .i_erase_thr            ('0),
      .i_norm_target          ('0),
      .i_shadow_margin        ('0),
      .i_ring_base            (ring_base),
      .i_ring_size            (ring_size),
      .i_ring_producer        (producer_r),
      .i_ring_consumer        (consumer_r),
      .o_consumer_step        (consumer_step),
      .o_busy                 (busy),
      .o_running              (running),
      .o_waiting              (waiting),
      .o_job_retire           (job_retire),
      .o_job_ring             (job_ring),
      .o_job_status           (job_status),
      .o_job_deadline         (job_deadline),
      .o_job_cycles           (job_cycles),
      .o_job_result_error     (job_result_error),
      .o_job_result_error_addr(job_result_error_addr),
      .o_fetch_error          (fetch_error),
      .o_fetch_error_ring     (fetch_error_ring),
      .o_fetch_error_index    (fetch_error_index),
      .o_fetch_error_addr     (fetch_error_addr),
      .i_bank_expire          (i_bank_expire),
      .o_wait_start           (wait_start),
      .o_wait_stop            (wait_stop),
      .i_wait_expire          (i_wait_expire),
      .o_lock_req             (lock_req),
      .o_lock_slot            (lock_slot),
      .i_lock_valid           (lock_valid_r),
      .i_lock_bank            (i_lock_bank),
      .i_lock_cces            ('0),
      .i_lock_stale           (lock_stale_r),
      .o_srch_start           (srch_start),
      .o_srch_job             (srch_job),
      .o_srch_bank            (srch_bank),
      .o_srch_bank_cces       (srch_bank_cces),
      .i_srch_cand_idx        ('0),
      .o_srch_cand_entry      (srch_cand_entry),
      .o_srch_deadline        (srch_deadline),
      .o_srch_abort           (srch_abort),
      .i_srch_idle            (!srch_busy_r),
      .i_srch_done            (i_srch_done),
      .i_srch_status          (i_srch_status),
      .i_srch_att_count       (srch_job.cand_count),
      .i_srch_hit_count       (i_srch_hit_count),
      .i_srch_status_count    (i_srch_status_count),
      .o_srch_rec_idx         (srch_rec_idx),
      .i_srch_rec             (i_srch_rec),
      .o_srch_hit_idx         (srch_hit_idx),
      .i_srch_hit             (i_srch_hit),
      .o_uci_start            (uci_start),
      .o_uci_a                (uci_a),
      .o_uci_e                (uci_e),
      .o_uci_two_blocks       (uci_two_blocks),
      .o_uci_log2_n           (uci_log2_n),
      .o_uci_abort            (uci_abort),
      .i_uci_pay_idx          ('0),
      .o_uci_pay_word         (uci_pay_word),
      .i_uci_done             (i_uci_done),
      .i_uci_idle             (!enc_busy_r && !drain_r)
  );

  // HANDSHAKES
  logic ar_fire;
  logic r_fire;
  logic aw_fire;
  logic w_fire;
  logic b_fire;

  assign ar_fire = arvalid && i_arready;
  assign r_fire  = i_rvalid && rready;
  assign aw_fire = awvalid && i_awready;
  assign w_fire  = wvalid && i_wready;
  assign b_fire  = i_bvalid && bready;

  // RINGS AND REGISTER FILE
  // Software posts one descriptor at a time and never fills the last free entry.
  logic [RINGS-1:0][SEQ_W-1:0] fetched_r;
  logic [RINGS-1:0][SEQ_W-1:0] stepped_r;
  logic [RINGS-1:0][SEQ_W-1:0] held;
  logic [RINGS-1:0][SEQ_W-1:0] pending;
  logic [RINGS-1:0]            ring_full;
  logic                        aborting_r;

  always_comb begin
    for (int ring = 0; ring < RINGS; ring++) begin
      held[ring]      = fetched_r[ring] - stepped_r[ring];
      pending[ring]   = SEQ_W'((producer_r[ring] - consumer_r[ring]) & RING_MASK);
      ring_full[ring] = pending[ring] == SEQ_W'(RING_MASK);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      producer_r <= '0;
      consumer_r <= '0;
      aborting_r <= 1'b0;
    end else begin
      for (int ring = 0; ring < RINGS; ring++) begin
        if (i_post[ring] && !ring_full[ring]) producer_r[ring] <= (producer_r[ring] + 1'b1) & RING_MASK;
        if (consumer_step[ring]) consumer_r[ring] <= (consumer_r[ring] + 1'b1) & RING_MASK;
      end
      if (abort_done) aborting_r <= 1'b0;
      else if (i_abort) aborting_r <= 1'b1;
    end
  end

  always_comb begin
    assume (!i_abort || !aborting_r);
  end

  // ABSTRACT AXI4 MEMORY
  // Every handshake waits at most AXI_STALL cycles, with any response. Descriptors carry a candidate list or payload
  // below 128 GB, at most CAND_SMALL candidates and at most UCI_A_SMALL payload bits. Other data is free, so a result
  // can start anywhere and cross a 4 KB page. The tag and result address of each descriptor are kept by ring and by
  // the low bits of the sequence number, which tell apart the at most two jobs a ring holds.
  logic [        4:0] read_owed_r;  // beats of accepted bursts not yet returned
  logic [        1:0] aw_owed_r;  // write bursts accepted and not yet answered
  logic [        1:0] w_owed_r;  // last write beats sent and not yet answered
  logic               desc_read_r;
  logic               desc_ring_r;
  logic [  SEQ_W-1:0] desc_seq_r;
  logic [        3:0] desc_beat_r;
  logic [TIMER_W-1:0] ar_wait_r;
  logic [TIMER_W-1:0] r_wait_r;
  logic [TIMER_W-1:0] aw_wait_r;
  logic [TIMER_W-1:0] w_wait_r;
  logic [TIMER_W-1:0] b_wait_r;
  logic               b_owed;
  logic [  RINGS-1:0] desc_read;

  localparam int unsigned JOB_SLOTS = 4;
  localparam int unsigned JOB_IDX_W = 2;

  logic [RINGS-1:0][JOB_SLOTS-1:0][31:0] tag_r;
  logic [RINGS-1:0][JOB_SLOTS-1:0][BEAT_ADDR_W-1:0] result_r;

  function automatic logic [AXI_ADDR_W-1:0] result_addr(input logic ring, input logic [SEQ_W-1:0] seq);
    return {result_r[ring][seq[JOB_IDX_W-1:0]], BEAT_LSB'(0)};
  endfunction

  function automatic logic [31:0] job_tag(input logic ring, input logic [SEQ_W-1:0] seq);
    return tag_r[ring][seq[JOB_IDX_W-1:0]];
  endfunction

  always_comb begin
    for (int ring = 0; ring < RINGS; ring++) begin
      desc_read[ring] = ar_fire && araddr[AXI_ADDR_W-1] && araddr[AXI_ADDR_W-2] == 1'(ring);
    end
  end

  assign b_owed = aw_owed_r != '0 && w_owed_r != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_owed_r <= '0;
      aw_owed_r   <= '0;
      w_owed_r    <= '0;
      desc_read_r <= 1'b0;
      desc_ring_r <= 1'b0;
      desc_seq_r  <= '0;
      desc_beat_r <= '0;
      ar_wait_r   <= '0;
      r_wait_r    <= '0;
      aw_wait_r   <= '0;
      w_wait_r    <= '0;
      b_wait_r    <= '0;
    end else begin
      read_owed_r <= read_owed_r + (ar_fire ? 5'(arlen) + 5'd1 : 5'd0) - 5'(r_fire);
      aw_owed_r   <= aw_owed_r + 2'(aw_fire) - 2'(b_fire);
      w_owed_r    <= w_owed_r + 2'(w_fire && wlast) - 2'(b_fire);
      if (ar_fire) begin
        desc_read_r <= araddr[AXI_ADDR_W-1];
        desc_ring_r <= araddr[AXI_ADDR_W-2];
        desc_seq_r  <= fetched_r[araddr[AXI_ADDR_W-2]];
        desc_beat_r <= '0;
      end else if (r_fire) begin
        desc_beat_r <= desc_beat_r + 1'b1;
      end
      if (r_fire && desc_read_r && desc_beat_r == 4'd0) tag_r[desc_ring_r][desc_seq_r[JOB_IDX_W-1:0]] <= i_rdata[31:0];
      if (r_fire && desc_read_r && desc_beat_r == 4'd1) begin
        result_r[desc_ring_r][desc_seq_r[JOB_IDX_W-1:0]] <= i_rdata[AXI_ADDR_W-1:BEAT_LSB];
      end
      ar_wait_r <= (arvalid && !i_arready) ? ar_wait_r + 1'b1 : '0;
      r_wait_r  <= (read_owed_r != '0 && !i_rvalid) ? r_wait_r + 1'b1 : '0;
      aw_wait_r <= (awvalid && !i_awready) ? aw_wait_r + 1'b1 : '0;
      w_wait_r  <= (wvalid && !i_wready) ? w_wait_r + 1'b1 : '0;
      b_wait_r  <= (b_owed && !i_bvalid) ? b_wait_r + 1'b1 : '0;
    end
  end

  always_comb begin
    assume (!i_rvalid || read_owed_r != '0);
    assume (!i_bvalid || b_owed);
    assume (!arvalid || i_arready || ar_wait_r < TIMER_W'(AXI_STALL));
    assume (read_owed_r == '0 || i_rvalid || r_wait_r < TIMER_W'(AXI_STALL));
    assume (!awvalid || i_awready || aw_wait_r < TIMER_W'(AXI_STALL));
    assume (!wvalid || i_wready || w_wait_r < TIMER_W'(AXI_STALL));
    assume (!b_owed || i_bvalid || b_wait_r < TIMER_W'(AXI_STALL));
    if (desc_read_r && desc_beat_r == 4'd0) assume (i_rdata[63:56] <= 8'(CAND_SMALL));
    if (desc_read_r && desc_beat_r == 4'd2) assume (i_rdata[AXI_ADDR_W-1-:3] == '0);
    if (desc_read_r && desc_beat_r == 4'd3 && desc_ring_r == 1'(RING_LOW)) assume (i_rdata[15:0] <= 16'(UCI_A_SMALL));
  end

  // LOCK PORT, KAL_SRCH AND KAL_ENC
  // kal_srch ends a job within SRCH_CYCLES, kal_enc buffers a packet within ENC_CYCLES and the packet leaves the
  // port within DRAIN_CYCLES. A waiting job sees a grant it takes, a later slot or the wait limit within WAIT_CYCLES,
  // so a grant refused for its bank's expiry does not end the wait.
  logic [TIMER_W-1:0] srch_time_r;
  logic [TIMER_W-1:0] enc_time_r;
  logic [TIMER_W-1:0] drain_time_r;
  logic [TIMER_W-1:0] wait_time_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lock_valid_r <= 1'b0;
      lock_stale_r <= 1'b0;
      srch_busy_r  <= 1'b0;
      enc_busy_r   <= 1'b0;
      drain_r      <= 1'b0;
      srch_time_r  <= '0;
      enc_time_r   <= '0;
      drain_time_r <= '0;
      wait_time_r  <= '0;
    end else begin
      lock_valid_r <= lock_req && (lock_valid_r || i_lock_grant);
      lock_stale_r <= lock_req && !lock_valid_r && !i_lock_grant && i_lock_stale;
      if (srch_start) srch_busy_r <= 1'b1;
      else if (i_srch_done) srch_busy_r <= 1'b0;
      if (uci_start) enc_busy_r <= 1'b1;
      else if (i_uci_done || uci_abort) enc_busy_r <= 1'b0;
      if (i_uci_done) drain_r <= 1'b1;
      else if (i_drain_end) drain_r <= 1'b0;
      srch_time_r  <= srch_busy_r && !i_srch_done ? srch_time_r + 1'b1 : '0;
      enc_time_r   <= enc_busy_r && !i_uci_done && !uci_abort ? enc_time_r + 1'b1 : '0;
      drain_time_r <= drain_r && !i_drain_end ? drain_time_r + 1'b1 : '0;
      wait_time_r  <= waiting ? wait_time_r + 1'b1 : '0;
    end
  end

  always_comb begin
    assume (!i_srch_done || (srch_busy_r && !srch_start));
    assume (i_srch_hit_count <= srch_job.cand_count && i_srch_hit_count == i_srch_status_count[ATT_HIT]);
    assume (i_srch_status inside {JOB_OK, JOB_ABORTED});
    assume (!i_uci_done || (enc_busy_r && !uci_abort));
    assume (!i_drain_end || drain_r);
    assume (!srch_busy_r || i_srch_done || srch_time_r < TIMER_W'(SRCH_CYCLES));
    assume (!enc_busy_r || i_uci_done || uci_abort || enc_time_r < TIMER_W'(ENC_CYCLES));
    assume (!drain_r || i_drain_end || drain_time_r < TIMER_W'(DRAIN_CYCLES));
    assume (!waiting || u_dut.u_engine.lock_grant || lock_stale_r || i_wait_expire || wait_time_r < TIMER_W'(WAIT_CYCLES));
  end

  // JOB BOOKKEEPING
  logic [RINGS-1:0][AXI_ADDR_W-1:0] expected_addr;

  always_comb begin
    for (int ring = 0; ring < RINGS; ring++) begin
      expected_addr[ring] = ring_base[ring] + (AXI_ADDR_W'((consumer_r[ring] + held[ring]) & RING_MASK) << DESC_LSB);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetched_r <= '0;
      stepped_r <= '0;
    end else begin
      for (int ring = 0; ring < RINGS; ring++) begin
        fetched_r[ring] <= fetched_r[ring] + SEQ_W'(desc_read[ring]);
        stepped_r[ring] <= stepped_r[ring] + SEQ_W'(consumer_step[ring]);
      end
    end
  end

  // RESULT RECORDS
  // The writes between two retire events form one record, whose header names the job.
  logic [               4:0] rec_w_beats_r;
  logic [               4:0] rec_aw_beats_r;
  logic [    AXI_ADDR_W-1:0] rec_addr_r;
  logic [    AXI_DATA_W-1:0] rec_header_r;
  logic [               4:0] rec_aw_first_r;  // beats of the first write burst on each channel
  logic [               4:0] rec_w_first_r;
  logic [               1:0] rec_aw_bursts_r;
  logic [               1:0] rec_w_bursts_r;
  logic [    AXI_DATA_W-1:0] header;
  logic [RESULT_BEATS_W-1:0] rec_beats;
  logic [              31:0] head_tag;

  assign header = (rec_w_beats_r == '0) ? wdata : rec_header_r;
  assign rec_beats = RESULT_BEATS_W'(HEADER_BEATS) + RESULT_BEATS_W'(RECORD_BEATS) * RESULT_BEATS_W'(header[55:48]) +
      RESULT_BEATS_W'(HIT_BEATS) * RESULT_BEATS_W'(header[63:56]);
  assign head_tag = job_tag(job_ring, stepped_r[job_ring]);

  always_ff @(posedge clk) begin
    if (!rst_n || job_retire || fetch_error) begin
      rec_w_beats_r   <= '0;
      rec_aw_beats_r  <= '0;
      rec_addr_r      <= '0;
      rec_header_r    <= '0;
      rec_aw_first_r  <= '0;
      rec_w_first_r   <= '0;
      rec_aw_bursts_r <= '0;
      rec_w_bursts_r  <= '0;
    end else begin
      if (w_fire) rec_w_beats_r <= rec_w_beats_r + 1'b1;
      if (w_fire && rec_w_beats_r == '0) rec_header_r <= wdata;
      if (aw_fire) rec_aw_beats_r <= rec_aw_beats_r + 5'(awlen) + 5'd1;
      if (aw_fire && rec_aw_beats_r == '0) rec_addr_r <= awaddr;
      if (aw_fire && rec_aw_bursts_r == '0) rec_aw_first_r <= 5'(awlen) + 5'd1;
      if (w_fire && wlast && rec_w_bursts_r == '0) rec_w_first_r <= rec_w_beats_r + 5'd1;
      if (aw_fire && rec_aw_bursts_r != '1) rec_aw_bursts_r <= rec_aw_bursts_r + 1'b1;
      if (w_fire && wlast && rec_w_bursts_r != '1) rec_w_bursts_r <= rec_w_bursts_r + 1'b1;
    end
  end

  // ABORT OF A WAITING JOB
  logic               abort_wait_r;
  logic [  SEQ_W-1:0] abort_seq_r;
  logic [TIMER_W-1:0] abort_time_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort_wait_r <= 1'b0;
      abort_seq_r  <= '0;
      abort_time_r <= '0;
    end else begin
      if (i_abort && waiting) begin
        abort_wait_r <= 1'b1;
        abort_seq_r  <= fetched_r[RING_HIGH] - 1'b1;
      end else if (job_retire && job_ring == 1'(RING_HIGH) && stepped_r[RING_HIGH] == abort_seq_r) begin
        abort_wait_r <= 1'b0;
      end
      abort_time_r <= abort_wait_r ? abort_time_r + 1'b1 : '0;
    end
  end

  // PROGRESS
  // A ring's head job is timed from the cycle it became the head, whatever the other ring does.
  logic [RINGS-1:0][TIMER_W-1:0] head_time_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_time_r <= '0;
    end else begin
      for (int ring = 0; ring < RINGS; ring++) begin
        head_time_r[ring] <= (held[ring] == '0 || consumer_step[ring]) ? '0 : head_time_r[ring] + 1'b1;
      end
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_n) begin
      for (int ring = 0; ring < RINGS; ring++) begin
        // One result or one logged fetch error per consumer step
        assert (
            consumer_step[ring] == ((job_retire && job_ring == 1'(ring)) ||
                                        (fetch_error && fetch_error_ring == 1'(ring))));
        // Descriptors are fetched in ring order up to PRODUCER, each once
        assert (held[ring] <= pending[ring] && held[ring] <= SEQ_W'(2));
        assert (
            !desc_read[ring] || (held[ring] < pending[ring] && araddr == expected_addr[ring] &&
                                     arlen == AXI_LEN_W'(DESC_BEATS - 1)));
      end
      assert (!(job_retire && fetch_error));

      // A UCI job reaches kal_enc with its N selected
      assert (!uci_start || (!u_dut.u_engine.low_select_r && uci_log2_n >= LOG_N_W'(LOG_N_MIN) &&
                             uci_log2_n <= LOG_N_W'(LOG_N_MAX_UL)));

      // A retired job is its ring's head, and its record is written once and whole
      assert (
          !job_retire || (header[31:0] == head_tag && header[34:32] == job_status &&
                              9'(rec_w_beats_r) == rec_beats && 9'(rec_aw_beats_r) == rec_beats &&
                              rec_addr_r == result_addr(
          job_ring, stepped_r[job_ring]
      ) && rec_w_bursts_r == rec_aw_bursts_r && rec_w_first_r == rec_aw_first_r && !b_owed));
      assert (
          !fetch_error || (rec_w_beats_r == '0 && rec_aw_beats_r == '0 && !w_fire &&
                               fetch_error_index == consumer_r[fetch_error_ring]));
      assert (!aw_fire || awaddr == rec_addr_r + AXI_ADDR_W'(rec_aw_beats_r << BEAT_LSB) || rec_aw_beats_r == '0);

      // Write bursts of at most 16 beats, none across a 4 KB page
      assert (
          !awvalid || (awlen < AXI_LEN_W'(BURST_MAX) && 13'(awaddr[PAGE_LSB-1:0]) +
                       ((13'(awlen) + 13'd1) << BEAT_LSB) <= 13'(1 << PAGE_LSB)));

      // A waiting job ended by an abort retires ABORTED before the abort completes
      assert (!abort_wait_r || !waiting);
      assert (!abort_wait_r || !abort_done);
      assert (
          !(abort_wait_r && job_retire && job_ring == 1'(RING_HIGH) && stepped_r[RING_HIGH] == abort_seq_r) ||
              job_status == JOB_ABORTED);

    end else begin
      assert (!arvalid && !rready && !awvalid && !wvalid && !bready);
    end
  end

  // INDUCTIVE INVARIANTS
  // Internal state of kal_jobq tied to the bookkeeping above, so that k-induction closes.
  localparam int unsigned HELD_W = 2;
  localparam logic [3:0] E_IDLE = 4'd0;
  localparam logic [3:0] E_DESC = 4'd1;
  localparam logic [3:0] E_CHECK = 4'd2;
  localparam logic [3:0] E_CAND = 4'd3;
  localparam logic [3:0] E_MATCH = 4'd4;
  localparam logic [3:0] E_DECIDE = 4'd5;
  localparam logic [3:0] E_SRCH = 4'd6;
  localparam logic [3:0] E_PAY = 4'd7;
  localparam logic [3:0] E_ENC = 4'd8;
  localparam logic [2:0] S_EMPTY = 3'd0;
  localparam logic [2:0] S_ENGINE = 3'd1;
  localparam logic [2:0] S_WAIT = 3'd2;
  localparam logic [2:0] S_LOCKED = 3'd3;
  localparam logic [2:0] S_FINAL = 3'd4;

  logic          [               3:0]                 engine;
  logic                                               engine_ring;
  logic          [               2:0]                 high_slot;
  logic          [               2:0]                 low_slot;
  result_entry_t                                      high_entry;
  result_entry_t                                      low_entry;
  result_entry_t                                      wr_entry;
  logic                                               wr_busy;
  logic          [         RINGS-1:0][    HELD_W-1:0] dut_held;
  logic          [  READ_BEATS_W-1:0]                 rd_ar_left;
  logic          [  READ_BEATS_W-1:0]                 rd_r_left;
  logic          [  READ_BEATS_W-1:0]                 rd_index;
  logic          [   BEAT_ADDR_W-1:0]                 rd_ar_addr;
  logic          [    DESC_BEATS-1:0][AXI_DATA_W-1:0] desc_words;
  logic          [RESULT_BEATS_W-1:0]                 wr_total;
  logic          [RESULT_BEATS_W-1:0]                 wr_aw_left;
  logic          [RESULT_BEATS_W-1:0]                 wr_issue_left;
  logic          [RESULT_BEATS_W-1:0]                 wr_issue_beat;
  logic          [RESULT_BEATS_W-1:0]                 wr_b_left;
  logic          [               2:0]                 wr_fifo_count;
  logic                                               wr_stage_valid;
  logic          [   BEAT_ADDR_W-1:0]                 wr_base;
  logic          [RESULT_BEATS_W-1:0]                 wr_first;  // beats of the first burst, short at a 4 KB page
  logic          [               1:0]                 wr_bursts;
  logic          [         SEQ_W-1:0]                 slot_seq;
  logic                                               desc_in_flight;
  logic          [   BEAT_ADDR_W-1:0]                 rd_start_addr;
  logic                                               high_past_check;
  logic                                               low_past_check;

  assign engine = u_dut.u_engine.engine_r;
  assign engine_ring = u_dut.u_engine.engine_ring_r;
  assign high_slot = u_dut.u_engine.high_r;
  assign low_slot = u_dut.u_engine.low_r;
  assign high_entry = u_dut.u_engine.high_entry_r;
  assign low_entry = u_dut.u_engine.low_entry_r;
  assign wr_entry = u_dut.u_wr.entry_r;
  assign wr_busy = u_dut.u_wr.busy_r;
  assign dut_held = u_dut.u_fetch.held_r;
  assign rd_ar_left = u_dut.u_rd.ar_left_r;
  assign rd_r_left = u_dut.u_rd.r_left_r;
  assign rd_index = u_dut.u_rd.r_index_r;
  assign rd_ar_addr = u_dut.u_rd.ar_addr_r;
  assign desc_words = u_dut.u_fetch.desc_words;
  assign wr_aw_left = u_dut.u_wr.aw_left_r;
  assign wr_issue_left = u_dut.u_wr.issue_left_r;
  assign wr_issue_beat = u_dut.u_wr.issue_beat_r;
  assign wr_b_left = u_dut.u_wr.b_left_r;
  assign wr_fifo_count = u_dut.u_wr.fifo_count_r;
  assign wr_stage_valid = u_dut.u_wr.stage_valid_r;
  assign wr_total = RESULT_BEATS_W'(HEADER_BEATS) + RESULT_BEATS_W'(RECORD_BEATS) * RESULT_BEATS_W'(wr_entry.attempts) +
      RESULT_BEATS_W'(HIT_BEATS) * RESULT_BEATS_W'(wr_entry.hits);
  assign wr_base = result_addr(wr_entry.ring, stepped_r[wr_entry.ring]) [AXI_ADDR_W-1:BEAT_LSB];
  assign wr_first = RESULT_BEATS_W'(burst_beats(wr_base[PAGE_LSB-BEAT_LSB-1:0], wr_total));
  assign wr_bursts = (wr_first == wr_total) ? 2'd1 : 2'd2;
  assign rd_start_addr = rd_ar_addr - BEAT_ADDR_W'(rd_r_left + rd_index - rd_ar_left);
  assign desc_in_flight = engine == E_DESC && rd_ar_left != '0;
  assign slot_seq = fetched_r[engine_ring] - 1'b1;
  assign high_past_check = high_slot != S_EMPTY && high_entry.kind == ENTRY_RESULT &&
      !(engine_ring == 1'(RING_HIGH) && engine inside {E_DESC, E_CHECK});
  assign low_past_check = low_slot != S_EMPTY && low_entry.kind == ENTRY_RESULT &&
      !(engine_ring == 1'(RING_LOW) && engine inside {E_DESC, E_CHECK});

  function automatic logic desc_beat_ok(input int unsigned beat, input logic [AXI_DATA_W-1:0] word, input logic ring,
                                        input logic [SEQ_W-1:0] seq);
    logic ok;
    ok = 1'b1;
    if (beat == 0) ok = ok && word[31:0] == job_tag(ring, seq) && word[63:56] <= 8'(CAND_SMALL);
    if (beat == 1) ok = ok && {word[AXI_ADDR_W-1:BEAT_LSB], BEAT_LSB'(0)} == result_addr(ring, seq);
    if (beat == 2) ok = ok && word[AXI_ADDR_W-1-:3] == '0;
    if (beat == 3 && ring == 1'(RING_LOW)) ok = ok && word[15:0] <= 16'(UCI_A_SMALL);
    return ok;
  endfunction

  // Bursts of the writer's record that the first beats fill
  function automatic logic [1:0] wr_bursts_done(input logic [RESULT_BEATS_W-1:0] beats);
    return (beats >= wr_total) ? wr_bursts : (beats >= wr_first) ? 2'd1 : 2'd0;
  endfunction

  function automatic logic header_ok(input logic [AXI_DATA_W-1:0] word, input result_entry_t entry);
    return word[31:0] == entry.tag && word[34:32] == entry.status && word[55:48] == 8'(entry.attempts) &&
        word[63:56] == 8'(entry.hits);
  endfunction

  always_comb begin
    if (rst_n) begin
      // Engine and slots
      assert (engine <= E_ENC && high_slot <= S_FINAL && low_slot inside {S_EMPTY, S_ENGINE, S_FINAL});
      assert (engine != E_IDLE || (high_slot != S_ENGINE && low_slot != S_ENGINE));
      assert (high_slot != S_ENGINE || engine_ring == 1'(RING_HIGH));
      assert (low_slot != S_ENGINE || engine_ring == 1'(RING_LOW));
      assert (engine == E_IDLE || (engine_ring == 1'(RING_HIGH) ? high_slot : low_slot) == S_ENGINE);
      assert (engine == E_IDLE || engine_ring == 1'(RING_HIGH) || engine inside {E_DESC, E_CHECK, E_PAY, E_ENC});
      assert (
          engine == E_IDLE || engine_ring == 1'(RING_LOW) || engine inside {E_DESC, E_CHECK, E_CAND, E_MATCH,
                                                                                   E_DECIDE, E_SRCH});
      assert (srch_busy_r == (engine == E_SRCH) && enc_busy_r == (engine == E_ENC) && !(drain_r && enc_busy_r));
      assert ((engine != E_SRCH && high_slot != S_LOCKED) || lock_valid_r);
      assert (!u_dut.u_engine.lock_drop_r || high_slot inside {S_WAIT, S_FINAL});
      assert (!(engine_ring == 1'(RING_LOW) && engine inside {E_DESC, E_CHECK, E_PAY}) || !drain_r);
      assert (
          aborting_r == u_dut.u_engine.aborting_r && (!u_dut.u_engine.high_abort_r || aborting_r) && (!u_dut.u_engine.low_abort_r || aborting_r));

      // N selection of a UCI job, in the cycle after its check and before any payload beat
      assert (!u_dut.u_engine.low_select_r || engine != E_PAY || rd_ar_left == rd_r_left);
      assert (
          !u_dut.u_engine.low_select_r || u_dut.u_engine.low_log2_n_r == '0 ||
              (u_dut.u_engine.low_log2_n_r >= LOG_N_W'(LOG_N_MIN) &&
               u_dut.u_engine.low_log2_n_r <= LOG_N_W'(LOG_N_MAX_UL)));
      assert (
          !(engine inside {E_PAY, E_ENC} && engine_ring == 1'(RING_LOW)) || u_dut.u_engine.low_select_r ||
              (u_dut.u_engine.low_log2_n_r >= LOG_N_W'(LOG_N_MIN) &&
               u_dut.u_engine.low_log2_n_r <= LOG_N_W'(LOG_N_MAX_UL)));

      // Read engine
      assert (rd_ar_left <= rd_r_left && 6'(read_owed_r) == rd_r_left - rd_ar_left);
      assert ((rd_r_left != '0) == (engine inside {E_DESC, E_CAND, E_PAY}));
      assert (
          engine != E_DESC || (rd_r_left + rd_index == 6'(DESC_BEATS) &&
                                   (rd_ar_left == '0 || (rd_ar_left == 6'(DESC_BEATS) && rd_index == '0))));
      assert (!desc_in_flight || {rd_ar_addr, BEAT_LSB'(0)} == expected_addr[engine_ring]);
      assert (
          engine != E_DESC || desc_in_flight || (desc_read_r && desc_ring_r == engine_ring &&
                                                     4'(rd_index) == desc_beat_r && desc_seq_r == slot_seq));
      assert (
          engine != E_CAND || (rd_r_left + rd_index == 6'(high_entry.attempts) && rd_start_addr[BEAT_ADDR_W-1-:3] == '0));
      assert (
          engine != E_PAY || (rd_r_left + rd_index == 6'(u_dut.u_engine.low_pay_words_r) &&
                                  u_dut.u_engine.low_pay_words_r <= 5'd2 && rd_start_addr[BEAT_ADDR_W-1-:3] == '0));
      assert (!(engine inside {E_CAND, E_PAY}) || rd_ar_left == rd_r_left + rd_index || !desc_read_r);
      assert (read_owed_r <= 5'd8 && rd_r_left <= 6'(DESC_BEATS) && rd_index <= 6'(DESC_BEATS));
      assert (!desc_read_r || (engine == E_DESC && !desc_in_flight) || (desc_beat_r == 4'd8 && read_owed_r == '0));

      // Descriptor words
      for (int beat = 0; beat < DESC_BEATS; beat++) begin
        assert (!(engine == E_DESC && 6'(beat) < rd_index) || desc_beat_ok(
            beat, desc_words[beat], engine_ring, slot_seq
        ));
        assert (engine != E_CHECK || desc_beat_ok(beat, desc_words[beat], engine_ring, slot_seq));
      end

      // Jobs held per ring
      for (int ring = 0; ring < RINGS; ring++) begin
        assert (producer_r[ring] <= RING_IDX_W'(RING_MASK) && consumer_r[ring] <= RING_IDX_W'(RING_MASK));
        assert (u_dut.u_fetch.fetch_index_r[ring] == ((consumer_r[ring] + RING_IDX_W'(dut_held[ring])) & RING_MASK));
        assert (u_dut.u_fetch.ring_base_r[ring] == ring_base[ring][AXI_ADDR_W-1:DESC_LSB]);
        assert (SEQ_W'(dut_held[ring]) == held[ring] + SEQ_W'(desc_in_flight && engine_ring == 1'(ring)));
        assert (SEQ_W'(dut_held[ring]) <= pending[ring]);
        assert (
            dut_held[ring] == HELD_W'(ring == RING_HIGH ? high_slot != S_EMPTY : low_slot != S_EMPTY) +
                HELD_W'(wr_busy && wr_entry.ring == 1'(ring)));
      end
      assert (
          high_slot == S_EMPTY || (high_entry.ring == 1'(RING_HIGH) &&
                                      high_entry.index == ((consumer_r[RING_HIGH] + RING_IDX_W'(dut_held[RING_HIGH]) -
                                                            1'b1) & RING_MASK)));
      assert (
          low_slot == S_EMPTY || (low_entry.ring == 1'(RING_LOW) &&
                                     low_entry.index == ((consumer_r[RING_LOW] + RING_IDX_W'(dut_held[RING_LOW]) -
                                                          1'b1) & RING_MASK)));
      assert (high_entry.kind == ENTRY_RESULT || high_slot == S_FINAL || high_slot == S_EMPTY);
      assert (low_entry.kind == ENTRY_RESULT || low_slot == S_FINAL || low_slot == S_EMPTY);
      assert (!high_past_check || (high_entry.tag == job_tag(
          RING_HIGH, fetched_r[RING_HIGH] - 1'b1
      ) && {high_entry.result_addr, BEAT_LSB'(0)} == result_addr(
          RING_HIGH, fetched_r[RING_HIGH] - 1'b1
      ) && high_entry.attempts <= ATT_COUNT_W'(CAND_SMALL) && high_entry.hits <= high_entry.attempts));
      assert (!low_past_check || (low_entry.tag == job_tag(
          RING_LOW, fetched_r[RING_LOW] - 1'b1
      ) && {low_entry.result_addr, BEAT_LSB'(0)} == result_addr(
          RING_LOW, fetched_r[RING_LOW] - 1'b1
      ) && low_entry.attempts == '0 && low_entry.hits == '0));
      assert (
          low_slot == S_EMPTY || !(engine_ring == 1'(RING_LOW) && engine inside {E_DESC, E_CHECK}) ||
              (low_entry.attempts == '0 && low_entry.hits == '0));
      assert (
          high_slot == S_EMPTY || !(engine_ring == 1'(RING_HIGH) && engine inside {E_DESC, E_CHECK}) ||
              (high_entry.hits == '0 && high_entry.kind == ENTRY_RESULT));
      assert (
          low_slot == S_EMPTY || !(engine_ring == 1'(RING_LOW) && engine inside {E_DESC, E_CHECK}) ||
              low_entry.kind == ENTRY_RESULT);
      assert (u_dut.u_engine.high_job_r.cand_count <= 7'(CAND_SMALL));
      assert (
          !(high_slot inside {S_WAIT, S_LOCKED} || (engine_ring == 1'(RING_HIGH) &&
                                                       engine inside {E_CAND, E_MATCH, E_DECIDE, E_SRCH})) ||
              high_entry.attempts == ATT_COUNT_W'(u_dut.u_engine.high_job_r.cand_count));

      // Result writer
      assert (!wr_busy || (wr_entry.index == consumer_r[wr_entry.ring]));
      assert (!wr_busy || u_dut.u_engine.wrote_high_r == (wr_entry.ring == 1'(RING_HIGH)));
      assert (
          wr_entry.kind inside {ENTRY_RESULT, ENTRY_FETCH_ERROR} &&
                      high_entry.kind inside {ENTRY_RESULT, ENTRY_FETCH_ERROR} &&
                      low_entry.kind inside {ENTRY_RESULT, ENTRY_FETCH_ERROR});
      assert (u_dut.u_wr.fifo_wr_ptr_r == u_dut.u_wr.fifo_rd_ptr_r + 2'(wr_fifo_count));
      if (!wr_busy || wr_entry.kind != ENTRY_RESULT) begin
        assert (wr_aw_left == '0 && wr_issue_left == '0 && wr_b_left == '0 && wr_fifo_count == '0 && !wr_stage_valid);
        assert (aw_owed_r == '0 && w_owed_r == '0 && rec_w_beats_r == '0 && rec_aw_beats_r == '0);
        assert (rec_aw_bursts_r == '0 && rec_w_bursts_r == '0);
      end else begin
        assert (wr_entry.tag == job_tag(
            wr_entry.ring, stepped_r[wr_entry.ring]
        ) && wr_entry.result_addr == wr_base && wr_entry.attempts <= ATT_COUNT_W'(CAND_SMALL) &&
            wr_entry.hits <= wr_entry.attempts);
        assert (wr_entry.ring == 1'(RING_HIGH) || (wr_entry.attempts == '0 && wr_entry.hits == '0));
        assert (
            u_dut.u_wr.record_end_r == RESULT_BEATS_W'(HEADER_BEATS) +
                RESULT_BEATS_W'(RECORD_BEATS) * RESULT_BEATS_W'(wr_entry.attempts));
        assert (
            (wr_aw_left == '0 || wr_aw_left == wr_total || wr_aw_left == wr_total - wr_first) &&
                9'(rec_aw_beats_r) == wr_total - wr_aw_left);
        assert (
            (wr_b_left == '0 || wr_b_left == wr_total || wr_b_left == wr_total - wr_first) &&
                wr_issue_left <= wr_b_left && wr_aw_left <= wr_b_left && 9'(rec_w_beats_r) >= wr_total - wr_b_left);
        assert (wr_issue_left + wr_issue_beat == wr_total && wr_issue_left <= wr_total);
        assert (9'(rec_w_beats_r) + 9'(wr_fifo_count) + 9'(wr_stage_valid) == wr_issue_beat);
        assert (4'(wr_fifo_count) + 4'(wr_stage_valid) <= 4'd3);
        assert (
            u_dut.u_wr.burst_left_r == ((wr_issue_beat == '0) ? '0 : (wr_issue_beat <= wr_first) ?
                                            BURST_W'(wr_first - wr_issue_beat) : BURST_W'(wr_issue_left)));
        assert (u_dut.u_wr.w_addr_r == wr_base + BEAT_ADDR_W'(wr_issue_beat));
        assert (u_dut.u_wr.aw_addr_r == wr_base + BEAT_ADDR_W'(wr_total - wr_aw_left));
        assert (u_dut.u_wr.b_addr_r == wr_base + BEAT_ADDR_W'(wr_total - wr_b_left));
        assert (aw_owed_r == wr_bursts_done(wr_total - wr_aw_left) - wr_bursts_done(wr_total - wr_b_left));
        assert (w_owed_r == wr_bursts_done(9'(rec_w_beats_r)) - wr_bursts_done(wr_total - wr_b_left));
        assert (wr_b_left != '0 || (9'(rec_w_beats_r) == wr_total && wr_aw_left == '0));
        assert (
            !wr_stage_valid || (u_dut.u_wr.stage_last_r == (wr_issue_beat == wr_total || wr_issue_beat == wr_first) &&
                                    (wr_issue_beat != 9'd1 || (u_dut.u_wr.stage_region_r == 2'd0 &&
                                                               u_dut.u_wr.stage_part_r == 2'd0))));
        for (int slot = 0; slot < 4; slot++) begin
          assert (
              !(3'(slot) < wr_fifo_count) ||
                  (u_dut.u_wr.fifo_words[2'(u_dut.u_wr.fifo_rd_ptr_r + 2'(slot))][AXI_DATA_W] ==
                   (9'(rec_w_beats_r) + 9'(slot) + 9'd1 == wr_total || 9'(rec_w_beats_r) + 9'(slot) + 9'd1 == wr_first) &&
                   (9'(rec_w_beats_r) + 9'(slot) != '0 ||
                    header_ok(u_dut.u_wr.fifo_words[2'(u_dut.u_wr.fifo_rd_ptr_r+2'(slot))][AXI_DATA_W-1:0], wr_entry))))
              ;
        end
        assert (rec_w_beats_r == '0 || header_ok(rec_header_r, wr_entry));
        assert (rec_aw_beats_r == '0 || rec_addr_r == {wr_base, BEAT_LSB'(0)});
        assert (rec_aw_bursts_r == wr_bursts_done(wr_total - wr_aw_left));
        assert (rec_w_bursts_r == wr_bursts_done(9'(rec_w_beats_r)));
        assert ((rec_aw_bursts_r == '0 || 9'(rec_aw_first_r) == wr_first) &&
                (rec_w_bursts_r == '0 || 9'(rec_w_first_r) == wr_first));
      end

      // Abort of a waiting job
      if (abort_wait_r) begin
        assert (aborting_r && SEQ_W'(abort_seq_r - stepped_r[RING_HIGH]) < held[RING_HIGH]);
        assert (
            (high_slot == S_FINAL && abort_seq_r == fetched_r[RING_HIGH] - 1'b1 &&
                 high_entry.kind == ENTRY_RESULT && high_entry.status == JOB_ABORTED) ||
                (high_slot == S_EMPTY && wr_busy && wr_entry.ring == 1'(RING_HIGH) &&
                 abort_seq_r == stepped_r[RING_HIGH] && wr_entry.kind == ENTRY_RESULT &&
                 wr_entry.status == JOB_ABORTED));
      end
    end
  end

  // PROGRESS BOUNDS
  // Each *_left value is an upper bound on the cycles still needed, which falls by at least one every cycle. A read of
  // n beats ends within read_bound(n) cycles of its start, a result of n beats in b bursts retires within
  // record_bound(n, b) + 1 cycles of its hand-over to the writer, a waiting job ended by an abort retires within
  // ABORT_BOUND cycles, a job at the head of its ring retires within HIGH_HEAD_BOUND or LOW_HEAD_BOUND cycles, and a
  // final low-ring job retires within LOW_FINAL_BOUND cycles. The head bounds take every result to cross a page.
  localparam int unsigned HANDSHAKE = AXI_STALL + 1;  // cycles of one handshake at most
  localparam int unsigned BOUND_W = TIMER_W + 2;

  function automatic int unsigned read_bound(input int unsigned beats);
    return ((beats > 1) ? 2 : 1) * HANDSHAKE + beats * HANDSHAKE;
  endfunction

  function automatic int unsigned record_bound(input int unsigned beats, input int unsigned bursts);
    return beats * HANDSHAKE + bursts * HANDSHAKE + 3;
  endfunction

  logic [       TIMER_W-1:0] read_time_r;
  logic [       TIMER_W-1:0] record_time_r;
  logic [       BOUND_W-1:0] read_left;  // cycles the read engine may still take
  logic [       BOUND_W-1:0] w_left;  // cycles until the last write beat
  logic [       BOUND_W-1:0] aw_left;
  logic [       BOUND_W-1:0] b_left;  // cycles of the write responses still owed
  logic [       BOUND_W-1:0] record_left;  // cycles until the writer finishes its job
  logic [       BOUND_W-1:0] abort_left;
  logic [               2:0] read_bursts;
  logic [RESULT_BEATS_W-1:0] w_beats_left;
  logic [RESULT_BEATS_W-1:0] slot_total;
  logic                      wrote_high;
  logic [       BOUND_W-1:0] low_turn;  // the low slot job may take the writer before the high slot job

  assign wrote_high = u_dut.u_engine.wrote_high_r;

  assign read_bursts = (rd_ar_left == '0) ? 3'd0 : (rd_ar_left > 6'(u_dut.u_rd.ar_beats)) ? 3'd2 : 3'd1;
  assign read_left = (rd_r_left == '0) ? '0 : BOUND_W'(read_bursts) * BOUND_W'(HANDSHAKE) - BOUND_W'(ar_wait_r) +
      BOUND_W'(rd_r_left) * BOUND_W'(HANDSHAKE) - BOUND_W'(r_wait_r);

  assign w_beats_left = wr_total - 9'(rec_w_beats_r);
  assign w_left = (w_beats_left == '0) ? '0 : BOUND_W'(w_beats_left) * BOUND_W'(HANDSHAKE) - BOUND_W'(w_wait_r) +
      ((wr_issue_beat == '0) ? BOUND_W'(2) : (wr_fifo_count == '0) ? BOUND_W'(1) : BOUND_W'(0));
  assign aw_left = (wr_aw_left == '0) ? '0 : BOUND_W'(2'(wr_aw_left == wr_total) + wr_bursts - 2'd1) *
      BOUND_W'(HANDSHAKE) - BOUND_W'(aw_wait_r);
  assign b_left = BOUND_W'(wr_bursts - wr_bursts_done(
      wr_total - wr_b_left
  )) * BOUND_W'(HANDSHAKE) - (b_owed ? BOUND_W'(b_wait_r) : '0);

  always_comb begin
    if (!wr_busy) record_left = '0;
    else if (wr_b_left == '0 || wr_entry.kind != ENTRY_RESULT) record_left = BOUND_W'(1);
    else record_left = BOUND_W'(1) + b_left + ((w_left > aw_left) ? w_left : aw_left);
  end

  assign slot_total = RESULT_BEATS_W'(HEADER_BEATS) + RESULT_BEATS_W'(RECORD_BEATS) *
      RESULT_BEATS_W'(high_entry.attempts) + RESULT_BEATS_W'(HIT_BEATS) * RESULT_BEATS_W'(high_entry.hits);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_time_r   <= '0;
      record_time_r <= '0;
    end else begin
      read_time_r   <= u_dut.rd_start ? '0 : read_time_r + TIMER_W'(rd_r_left != '0);
      record_time_r <= u_dut.u_wr.accept ? '0 : record_time_r + TIMER_W'(wr_busy);
    end
  end

  // Work left of the head jobs. A high-ring job in its slot may still wait for the writer's current result, for the
  // low-ring job in the slot and for one more low-ring job fetched while it waits for its bank. A low-ring job in its
  // slot may wait for the writer's current result and for one high-ring result, and for none once it is final and the
  // writer's last job came from the high ring.
  localparam int unsigned SRCH_LEFT_MAX = SRCH_CYCLES + 1;
  localparam int unsigned ENC_LEFT_MAX = ENC_CYCLES + 1;
  localparam int unsigned WAIT_LEFT_MAX = WAIT_CYCLES + 2;
  localparam int unsigned PAY_READ_MAX = read_bound(2);
  localparam int unsigned DESC_READ_MAX = read_bound(DESC_BEATS);
  localparam int unsigned LOW_ENGINE_MAX = DESC_READ_MAX + 1 + PAY_READ_MAX + ENC_LEFT_MAX;
  localparam int unsigned AFTER_LOCK = 1 + SRCH_LEFT_MAX;
  localparam int unsigned WAIT_PHASE_MAX = WAIT_LEFT_MAX + LOW_ENGINE_MAX + AFTER_LOCK;
  localparam int unsigned DECIDE_LEFT = 1 + WAIT_PHASE_MAX;
  localparam int unsigned MATCH_LEFT = 1 + DECIDE_LEFT;
  localparam int unsigned CHECK_LEFT = 1 + PAY_READ_MAX + MATCH_LEFT;
  localparam int unsigned LOW_RECORD = 1 + record_bound(HEADER_BEATS, 2);
  localparam int unsigned HIGH_RECORD = 1 + record_bound(HEADER_BEATS + (RECORD_BEATS + HIT_BEATS) * CAND_SMALL, 2);
  localparam int unsigned HIGH_HEAD_BOUND = DESC_READ_MAX + CHECK_LEFT + LOW_ENGINE_MAX + 3 * LOW_RECORD + HIGH_RECORD;
  localparam int unsigned LOW_HEAD_BOUND = LOW_ENGINE_MAX + 2 * HIGH_RECORD + LOW_RECORD;
  localparam int unsigned LOW_FINAL_BOUND = HIGH_RECORD + 2 * LOW_RECORD;

  assign low_turn = (wrote_high && low_slot != S_EMPTY) ? BOUND_W'(LOW_RECORD) : '0;
  assign abort_left = (high_slot == S_FINAL) ? record_left + low_turn + BOUND_W'(1) + BOUND_W'(record_bound(
      32'(slot_total), 2
  )) : record_left;

  logic               low_in_wait_r;  // a low-ring job was fetched during the current bank wait
  logic [BOUND_W-1:0] low_engine_left;
  logic [BOUND_W-1:0] high_engine_left;
  logic [BOUND_W-1:0] high_slot_left;  // the high slot job up to its retire, other jobs aside
  logic [BOUND_W-1:0] high_turn_left;  // the high slot job's record ahead of the low slot job
  logic [BOUND_W-1:0] low_slot_left;
  logic [BOUND_W-1:0] high_head_left;
  logic [BOUND_W-1:0] low_head_left;
  logic               low_on_engine;
  logic               high_before_wait;
  logic [BOUND_W-1:0] wait_left;

  assign low_on_engine = engine != E_IDLE && engine_ring == 1'(RING_LOW);
  assign high_before_wait = high_slot == S_WAIT ||
      (high_slot == S_ENGINE && engine inside {E_DESC, E_CHECK, E_CAND, E_MATCH, E_DECIDE});
  assign wait_left = (u_dut.u_engine.lock_grant || lock_stale_r) ? BOUND_W'(1) : BOUND_W'(WAIT_LEFT_MAX) - BOUND_W'(wait_time_r);

  // Final low-ring job, timed from its first final cycle, in the slot and then in the writer
  logic [TIMER_W-1:0] low_final_time_r;
  logic [TIMER_W-1:0] low_write_time_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      low_final_time_r <= '0;
      low_write_time_r <= '0;
    end else begin
      low_final_time_r <= (low_slot == S_FINAL && !u_dut.u_engine.low_accept) ? low_final_time_r + 1'b1 : '0;
      if (u_dut.u_engine.low_accept) low_write_time_r <= low_final_time_r + 1'b1;
      else if (wr_busy && wr_entry.ring == 1'(RING_LOW)) low_write_time_r <= low_write_time_r + 1'b1;
      else low_write_time_r <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || high_slot != S_WAIT) low_in_wait_r <= 1'b0;
    else if (u_dut.u_engine.fetch_low) low_in_wait_r <= 1'b1;
  end

  always_comb begin
    case (engine)
      E_DESC:  low_engine_left = read_left + BOUND_W'(1 + PAY_READ_MAX + ENC_LEFT_MAX);
      E_CHECK: low_engine_left = BOUND_W'(1 + PAY_READ_MAX + ENC_LEFT_MAX);
      E_PAY:   low_engine_left = read_left + BOUND_W'(ENC_LEFT_MAX);
      default: low_engine_left = BOUND_W'(ENC_LEFT_MAX) - BOUND_W'(enc_time_r);
    endcase
    if (!low_on_engine) low_engine_left = '0;

    high_engine_left = '0;
    if (high_slot == S_ENGINE) begin
      case (engine)
        E_DESC:   high_engine_left = read_left + BOUND_W'(CHECK_LEFT);
        E_CHECK:  high_engine_left = BOUND_W'(CHECK_LEFT);
        E_CAND:   high_engine_left = read_left + BOUND_W'(MATCH_LEFT);
        E_MATCH:  high_engine_left = BOUND_W'(MATCH_LEFT);
        E_DECIDE: high_engine_left = BOUND_W'(DECIDE_LEFT);
        default:  high_engine_left = BOUND_W'(SRCH_LEFT_MAX) - BOUND_W'(srch_time_r);
      endcase
    end else if (high_slot == S_WAIT) begin
      high_engine_left = wait_left + low_engine_left + (low_in_wait_r ? '0 : BOUND_W'(LOW_ENGINE_MAX)) +
          BOUND_W'(AFTER_LOCK);
    end else if (high_slot == S_LOCKED) begin
      high_engine_left = low_engine_left + BOUND_W'(AFTER_LOCK);
    end

    if (high_slot == S_EMPTY) high_slot_left = '0;
    else if (high_slot == S_FINAL && high_entry.kind != ENTRY_RESULT) high_slot_left = BOUND_W'(2);
    else if (high_slot == S_FINAL) high_slot_left = BOUND_W'(1 + record_bound(32'(slot_total), 2));
    else high_slot_left = high_engine_left + BOUND_W'(HIGH_RECORD);

    if (wr_busy && wr_entry.ring == 1'(RING_HIGH)) begin
      high_head_left = record_left;
    end else begin
      high_head_left = record_left + high_slot_left;
      if (low_slot != S_EMPTY && (high_slot != S_FINAL || wrote_high))
        high_head_left = high_head_left + BOUND_W'(LOW_RECORD);
      if (high_before_wait && !low_in_wait_r) high_head_left = high_head_left + BOUND_W'(LOW_RECORD);
    end

    if (low_slot == S_FINAL && (wrote_high || (!wr_busy && high_slot != S_FINAL))) high_turn_left = '0;
    else if (high_slot inside {S_ENGINE, S_WAIT, S_LOCKED} || (high_slot == S_EMPTY && low_slot == S_FINAL))
      high_turn_left = BOUND_W'(HIGH_RECORD);
    else high_turn_left = high_slot_left;
    low_slot_left = low_engine_left + record_left + high_turn_left + BOUND_W'(LOW_RECORD);

    if (wr_busy && wr_entry.ring == 1'(RING_LOW)) low_head_left = record_left;
    else low_head_left = low_slot_left;
  end

`ifdef KAL_JOBQ_PROGRESS
  // Only the assertions named progress_* are proven by the progress task, which assumes all others.
  always_comb begin
    if (rst_n) begin
      // Environment waits
      progress_ar_wait : assert (ar_wait_r <= TIMER_W'(AXI_STALL) && (ar_wait_r == '0 || arvalid));
      progress_r_wait : assert (r_wait_r <= TIMER_W'(AXI_STALL) && (r_wait_r == '0 || read_owed_r != '0));
      progress_aw_wait : assert (aw_wait_r <= TIMER_W'(AXI_STALL) && (aw_wait_r == '0 || awvalid));
      progress_w_wait : assert (w_wait_r <= TIMER_W'(AXI_STALL) && (w_wait_r == '0 || wvalid));
      progress_b_wait : assert (b_wait_r <= TIMER_W'(AXI_STALL) && (b_wait_r == '0 || b_owed));
      progress_srch_wait : assert (srch_time_r <= TIMER_W'(SRCH_CYCLES) && (srch_time_r == '0 || srch_busy_r));
      progress_enc_wait : assert (enc_time_r <= TIMER_W'(ENC_CYCLES) && (enc_time_r == '0 || enc_busy_r));
      progress_bank_wait : assert (!waiting || wait_time_r <= TIMER_W'(WAIT_CYCLES));

      // One low-ring job at most is fetched during a bank wait
      progress_low_in_wait : assert (!low_in_wait_r || high_slot inside {S_WAIT, S_LOCKED, S_FINAL});
      progress_low_in_wait_desc :
      assert (!low_in_wait_r || high_slot != S_WAIT || (engine == E_DESC && engine_ring == 1'(RING_LOW) &&
                                                        TIMER_W'(rd_index) <= wait_time_r));

      // Only high-ring results carry kal_srch records
      progress_low_records :
      assert ((!wr_busy || wr_entry.ring == 1'(RING_HIGH) || !wr_entry.from_srch) &&
              (low_slot == S_EMPTY || !low_entry.from_srch));
      progress_record_busy : assert (!u_dut.u_wr.o_rec_busy || (wr_busy && wr_entry.ring == 1'(RING_HIGH)));

      // Write pipeline stays full once started
      progress_issue_full :
      assert (!wr_busy || wr_entry.kind != ENTRY_RESULT || wr_issue_left == '0 || wr_issue_beat < 9'd2 ||
              4'(wr_fifo_count) + 4'(wr_stage_valid) >= 4'd2);
      progress_issue_start :
      assert (!wr_busy || wr_entry.kind != ENTRY_RESULT || wr_issue_beat != 9'd1 ||
              4'(wr_fifo_count) + 4'(wr_stage_valid) >= 4'd1);

      // Bounds
      progress_read :
      assert (rd_r_left == '0 || BOUND_W'(read_time_r) + read_left <= BOUND_W'(read_bound(32'(rd_r_left + rd_index))));
      progress_record :
      assert (!wr_busy || BOUND_W'(record_time_r) + record_left <= BOUND_W'(1 + record_bound(
          32'(wr_total), 32'(wr_bursts)
      )));
      progress_abort : assert (!abort_wait_r || BOUND_W'(abort_time_r) + abort_left <= BOUND_W'(ABORT_BOUND));
      progress_head_high :
      assert (held[RING_HIGH] == '0 || BOUND_W'(head_time_r[RING_HIGH]) + high_head_left <= BOUND_W'(HIGH_HEAD_BOUND));
      progress_head_low :
      assert (held[RING_LOW] == '0 || BOUND_W'(head_time_r[RING_LOW]) + low_head_left <= BOUND_W'(LOW_HEAD_BOUND));
      progress_low_final :
      assert (low_slot != S_FINAL || BOUND_W'(low_final_time_r) + low_slot_left <= BOUND_W'(LOW_FINAL_BOUND));
      progress_low_write :
      assert (!wr_busy || wr_entry.ring != 1'(RING_LOW) ||
              BOUND_W'(low_write_time_r) + record_left <= BOUND_W'(LOW_FINAL_BOUND));
    end
  end
`endif

  // REACHABILITY
  logic       abort_retired_r;
  logic       decode_retire;
  logic       low_final_r;
  logic [1:0] low_behind_r;  // high-ring records ahead of the final low slot job
  logic [1:0] low_behind;
  logic       low_next_r;  // the writer's low job came after one such record, passing a final high job

  assign decode_retire = job_retire && job_ring == 1'(RING_HIGH) && u_dut.u_wr.entry_r.from_srch;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort_retired_r <= 1'b0;
    end else begin
      if (abort_wait_r && job_retire && job_ring == 1'(RING_HIGH) && stepped_r[RING_HIGH] == abort_seq_r) begin
        abort_retired_r <= 1'b1;
      end
    end
  end

  // Writer turns ahead of a final low-ring job, with a high-ring record already in the writer counted as one
  assign low_behind = (low_final_r ? low_behind_r : 2'(wr_busy && wr_entry.ring == 1'(RING_HIGH))) +
      2'(u_dut.u_engine.high_accept);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      low_final_r  <= 1'b0;
      low_behind_r <= '0;
      low_next_r   <= 1'b0;
    end else begin
      low_final_r  <= low_slot == S_FINAL;
      low_behind_r <= (low_slot == S_FINAL && low_behind != '1) ? low_behind : low_behind_r;
      if (u_dut.u_engine.low_accept) low_next_r <= low_behind == 2'd1 && high_slot == S_FINAL;
      else if (job_retire || fetch_error) low_next_r <= 1'b0;
    end
  end

`ifdef KAL_JOBQ_REACH
  // Memory and engines answer at once, so that the search for the traces stays short. The fairness trace keeps the
  // W and B stalls, because without them a high-ring record ends before the next high-ring job can be final.
  always_comb begin
    assume (!arvalid || i_arready);
    assume (read_owed_r == '0 || i_rvalid);
    assume (!awvalid || i_awready);
`ifndef KAL_JOBQ_FAIR
    assume (!wvalid || i_wready);
    assume (!b_owed || i_bvalid);
`endif
    assume (!srch_busy_r || i_srch_done);
    assume (!enc_busy_r || i_uci_done || uci_abort);
    assume (!drain_r || i_drain_end);
    assume (i_rresp == '0 && i_bresp == '0 && i_enable);
  end
`endif

  always_comb begin
    if (rst_n) begin
`ifdef KAL_JOBQ_FAIR
      cover (job_retire && job_ring == 1'(RING_LOW) && low_next_r);
`else
      cover (decode_retire);
      cover (job_retire && job_ring == 1'(RING_LOW) && job_status == JOB_OK);
      cover (abort_retired_r);
`endif
    end
  end

  logic unused_outputs;
  assign unused_outputs = ^{awid, awsize, awburst, awlock, awcache, awprot, awqos, wstrb, arid, arsize, arburst,
                            arlock, arcache, arprot, arqos, busy, running, job_deadline, job_cycles,
                            job_result_error, job_result_error_addr, fetch_error_addr, wait_start, wait_stop,
                            lock_slot, srch_bank, srch_bank_cces, srch_cand_entry, srch_deadline, srch_abort,
                            srch_rec_idx, srch_hit_idx, uci_a, uci_e, uci_two_blocks, uci_pay_word, i_rresp};

endmodule
