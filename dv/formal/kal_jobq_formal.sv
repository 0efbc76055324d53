// Bounded proof harness of kal_jobq with two-entry rings and an abstract AXI4 memory.
module kal_jobq_formal
  import kal_pkg::*;
  import kal_jobq_pkg::*;
  import kal_regs_pkg::RINGS;
  import kal_regs_pkg::RING_HIGH;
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

    input logic                             i_enable,
    input logic                             i_abort,
    input logic [RINGS-1:0][RING_IDX_W-1:0] i_producer,
    input logic                             i_wait_expire,
    input logic [BANKS-1:0]                 i_bank_expire,
    input logic                             i_lock_grant,
    input logic                             i_lock_bank,
    input logic                             i_lock_stale,

    input logic                                                i_srch_done,
    input job_status_e                                         i_srch_status,
    input logic        [     ATT_COUNT_W-1:0]                  i_srch_att_count,
    input logic        [     ATT_COUNT_W-1:0]                  i_srch_hit_count,
    input logic        [ATT_STATUS_COUNT-1:0][ATT_COUNT_W-1:0] i_srch_status_count,
    input logic        [    ATT_RECORD_W-1:0]                  i_srch_rec,
    input logic        [     HIT_ENTRY_W-1:0]                  i_srch_hit,
    input logic                                                i_uci_done,
    input logic                                                i_drain_end
);

  localparam int unsigned SIZE_LOG2 = 1;  // two descriptors per ring
  localparam int unsigned COUNT_BITS = 8;
  localparam logic [AXI_ADDR_W-1:0] HIGH_BASE = 40'h80_0000_0000;
  localparam logic [AXI_ADDR_W-1:0] LOW_BASE = 40'hC0_0000_0000;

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
      .i_ring_base            (ring_base),
      .i_ring_size            (ring_size),
      .i_ring_producer        (i_producer),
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
      .i_srch_att_count       (i_srch_att_count),
      .i_srch_hit_count       (i_srch_hit_count),
      .i_srch_status_count    (i_srch_status_count),
      .o_srch_rec_idx         (srch_rec_idx),
      .i_srch_rec             (i_srch_rec),
      .o_srch_hit_idx         (srch_hit_idx),
      .i_srch_hit             (i_srch_hit),
      .o_uci_start            (uci_start),
      .o_uci_a                (uci_a),
      .o_uci_e                (uci_e),
      .o_uci_log2_n           (uci_log2_n),
      .o_uci_abort            (uci_abort),
      .i_uci_pay_idx          ('0),
      .o_uci_pay_word         (uci_pay_word),
      .i_uci_done             (i_uci_done),
      .i_uci_idle             (!enc_busy_r && !drain_r)
  );

  // ABSTRACT AXI4 MEMORY
  // Responses come with any delay and any error. Data never has address bits 39 and 38 set, so candidate lists,
  // payloads and results stay below the ring region even when they run past a 4 KB page.
  logic [COUNT_BITS-1:0] read_beats_r;
  logic [COUNT_BITS-1:0] aw_bursts_r;
  logic [COUNT_BITS-1:0] w_bursts_r;
  logic [COUNT_BITS-1:0] b_bursts_r;
  logic                  ar_fire;
  logic                  r_fire;
  logic                  aw_fire;
  logic                  w_fire;
  logic                  b_fire;

  assign ar_fire = arvalid && i_arready;
  assign r_fire  = i_rvalid && rready;
  assign aw_fire = awvalid && i_awready;
  assign w_fire  = wvalid && i_wready;
  assign b_fire  = i_bvalid && bready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_beats_r <= '0;
      aw_bursts_r  <= '0;
      w_bursts_r   <= '0;
      b_bursts_r   <= '0;
    end else begin
      read_beats_r <= read_beats_r + (ar_fire ? COUNT_BITS'(arlen) + 1'b1 : '0) - COUNT_BITS'(r_fire);
      aw_bursts_r  <= aw_bursts_r + COUNT_BITS'(aw_fire);
      w_bursts_r   <= w_bursts_r + COUNT_BITS'(w_fire && wlast);
      b_bursts_r   <= b_bursts_r + COUNT_BITS'(b_fire);
    end
  end

  always_comb begin
    assume (!i_rvalid || read_beats_r != '0);
    assume (!i_bvalid || (w_bursts_r != b_bursts_r && aw_bursts_r != b_bursts_r));
    assume (i_rdata[AXI_ADDR_W-1-:2] == '0);
  end

  // REGISTER FILE, LOCK PORT, KAL_SRCH AND KAL_ENC
  logic aborting_r;
  logic lock_req_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      consumer_r   <= '0;
      aborting_r   <= 1'b0;
      lock_req_r   <= 1'b0;
      lock_valid_r <= 1'b0;
      lock_stale_r <= 1'b0;
      srch_busy_r  <= 1'b0;
      enc_busy_r   <= 1'b0;
      drain_r      <= 1'b0;
    end else begin
      for (int ring = 0; ring < RINGS; ring++) begin
        if (consumer_step[ring]) consumer_r[ring] <= RING_IDX_W'((consumer_r[ring] + 1'b1) % (1 << SIZE_LOG2));
      end
      if (abort_done) aborting_r <= 1'b0;
      else if (i_abort) aborting_r <= 1'b1;
      lock_req_r   <= lock_req;
      lock_valid_r <= lock_req && (lock_valid_r || i_lock_grant);
      lock_stale_r <= lock_req && !lock_valid_r && !i_lock_grant && i_lock_stale;
      if (srch_start) srch_busy_r <= 1'b1;
      else if (i_srch_done) srch_busy_r <= 1'b0;
      if (uci_start) enc_busy_r <= 1'b1;
      else if (i_uci_done || uci_abort) enc_busy_r <= 1'b0;
      if (i_uci_done) drain_r <= 1'b1;
      else if (i_drain_end) drain_r <= 1'b0;
    end
  end

  always_comb begin
    assume (!i_abort || !aborting_r);
    assume ((i_producer[0] >> SIZE_LOG2) == '0 && (i_producer[1] >> SIZE_LOG2) == '0);
    assume (!i_srch_done || (srch_busy_r && !srch_start));
    assume (i_srch_att_count <= ATT_COUNT_W'(CAND_MAX) && i_srch_hit_count <= i_srch_att_count);
    assume (!i_uci_done || (enc_busy_r && !uci_abort));
  end

  // JOB BOOKKEEPING
  logic [RINGS-1:0][COUNT_BITS-1:0] fetched_r;
  logic [RINGS-1:0][COUNT_BITS-1:0] stepped_r;
  logic [RINGS-1:0][COUNT_BITS-1:0] reported_r;
  logic [RINGS-1:0]                 desc_read;
  logic [RINGS-1:0][AXI_ADDR_W-1:0] expected_addr;

  always_comb begin
    for (int ring = 0; ring < RINGS; ring++) begin
      desc_read[ring] = ar_fire && araddr[AXI_ADDR_W-1] && araddr[AXI_ADDR_W-2] == 1'(ring);
      expected_addr[ring] = ring_base[ring] + AXI_ADDR_W'(((consumer_r[ring] + RING_IDX_W'(fetched_r[ring] -
                                                                                       stepped_r[ring])) %
                                                           (1 << SIZE_LOG2)) << DESC_LSB);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetched_r  <= '0;
      stepped_r  <= '0;
      reported_r <= '0;
    end else begin
      for (int ring = 0; ring < RINGS; ring++) begin
        fetched_r[ring] <= fetched_r[ring] + COUNT_BITS'(desc_read[ring]);
        stepped_r[ring] <= stepped_r[ring] + COUNT_BITS'(consumer_step[ring]);
        reported_r[ring] <= reported_r[ring] + COUNT_BITS'(job_retire && job_ring == 1'(ring)) +
            COUNT_BITS'(fetch_error && fetch_error_ring == 1'(ring));
      end
    end
  end

  // AXI HANDSHAKE HISTORY
  logic                  ar_stall_r;
  logic [AXI_ADDR_W-1:0] ar_addr_r;
  logic [ AXI_LEN_W-1:0] ar_len_r;
  logic                  aw_stall_r;
  logic [AXI_ADDR_W-1:0] aw_addr_r;
  logic [ AXI_LEN_W-1:0] aw_len_r;
  logic                  w_stall_r;
  logic [AXI_DATA_W-1:0] w_data_r;
  logic                  w_last_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_stall_r <= 1'b0;
      aw_stall_r <= 1'b0;
      w_stall_r  <= 1'b0;
    end else begin
      ar_stall_r <= arvalid && !i_arready;
      aw_stall_r <= awvalid && !i_awready;
      w_stall_r  <= wvalid && !i_wready;
    end
    ar_addr_r <= araddr;
    ar_len_r  <= arlen;
    aw_addr_r <= awaddr;
    aw_len_r  <= awlen;
    w_data_r  <= wdata;
    w_last_r  <= wlast;
  end

  // PROPERTIES
  always_comb begin
    if (rst_n) begin
      for (int ring = 0; ring < RINGS; ring++) begin
        // Every consumer step reports exactly one result or one fetch error of its ring
        assert (stepped_r[ring] == reported_r[ring]);
        assert (consumer_step[ring] == ((job_retire && job_ring == 1'(ring)) ||
                                        (fetch_error && fetch_error_ring == 1'(ring))));
        // No step without a fetch, and at most the slot and the writer hold jobs
        assert (fetched_r[ring] - stepped_r[ring] <= COUNT_BITS'(2));
        // Descriptors are fetched in ring order, each once
        assert (!desc_read[ring] || (araddr == expected_addr[ring] && arlen == AXI_LEN_W'(DESC_BEATS - 1)));
      end
      assert (!(job_retire && fetch_error));
      assert (!(srch_busy_r && enc_busy_r));
      assert (!awvalid || !awaddr[AXI_ADDR_W-1]);
      assert (!arvalid || arlen < AXI_LEN_W'(BURST_MAX));
      assert (!awvalid || awlen < AXI_LEN_W'(BURST_MAX));
      assert (!arvalid || 13'(araddr[PAGE_LSB-1:0]) + ((13'(arlen) + 13'd1) << BEAT_LSB) <= 13'(1 << PAGE_LSB));
      assert (!awvalid || 13'(awaddr[PAGE_LSB-1:0]) + ((13'(awlen) + 13'd1) << BEAT_LSB) <= 13'(1 << PAGE_LSB));
      assert (!ar_stall_r || (arvalid && araddr == ar_addr_r && arlen == ar_len_r));
      assert (!aw_stall_r || (awvalid && awaddr == aw_addr_r && awlen == aw_len_r));
      assert (!w_stall_r || (wvalid && wdata == w_data_r && wlast == w_last_r));
    end else begin
      assert (!arvalid && !rready && !awvalid && !wvalid && !bready);
    end
  end

  logic unused_outputs;
  assign unused_outputs = ^{awid, awsize, awburst, awlock, awcache, awprot, awqos, wstrb, arid, arsize, arburst,
                            arlock, arcache, arprot, arqos, busy, running, waiting, job_status, job_deadline,
                            job_cycles, job_result_error, job_result_error_addr, fetch_error_index, fetch_error_addr,
                            wait_start, wait_stop, lock_slot, srch_job, srch_bank, srch_bank_cces, srch_cand_entry,
                            srch_deadline, srch_abort, srch_rec_idx, srch_hit_idx, uci_a, uci_e, uci_log2_n,
                            uci_pay_word, lock_req_r};

endmodule
