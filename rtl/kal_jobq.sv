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
    output logic                  o_uci_two_blocks,
    output logic [   LOG_N_W-1:0] o_uci_log2_n,
    output logic                  o_uci_abort,
    input  logic [ PAY_IDX_W-1:0] i_uci_pay_idx,
    output logic [AXI_DATA_W-1:0] o_uci_pay_word,
    input  logic                  i_uci_done,
    input  logic                  i_uci_idle
);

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

  // RING FETCH AND READ BUFFERS
  logic        [      RINGS-1:0]                 ring_pending;
  logic        [      RINGS-1:0][RING_IDX_W-1:0] fetch_index;
  logic        [      RINGS-1:0][AXI_ADDR_W-1:0] fetch_addr;
  logic        [      RINGS-1:0]                 ring_fetch;
  logic                                          desc_load;
  logic                                          cand_load;
  logic                                          pay_load;
  logic                                          desc_ring;
  logic        [           31:0]                 desc_tag;
  logic        [            3:0]                 desc_mode;
  logic        [BEAT_ADDR_W-1:0]                 desc_result_addr;
  job_status_e                                   desc_verdict;
  decode_job_t                                   desc_job;
  logic        [     SLOT_W-1:0]                 desc_slot;
  logic        [BEAT_ADDR_W-1:0]                 desc_cand_addr;
  logic        [ATT_COUNT_W-1:0]                 desc_attempts;
  logic        [BEAT_ADDR_W-1:0]                 desc_pay_addr;
  logic        [  PAY_IDX_W-1:0]                 desc_pay_words;
  logic        [    A_UCI_W-1:0]                 desc_uci_a;
  logic        [        E_W-1:0]                 desc_uci_e;
  logic                                          desc_uci_two_blocks;
  logic        [    A_UCI_W-1:0]                 desc_uci_k;
  logic        [    LOG_N_W-1:0]                 desc_uci_log2_n;

  kal_jobq_fetch u_fetch (
      .clk                  (clk),
      .rst_n                (rst_n),
      .i_ring_base          (i_ring_base),
      .i_ring_size          (i_ring_size),
      .i_ring_producer      (i_ring_producer),
      .i_ring_consumer      (i_ring_consumer),
      .i_consumer_step      (o_consumer_step),
      .i_fetch              (ring_fetch),
      .o_pending            (ring_pending),
      .o_fetch_index        (fetch_index),
      .o_fetch_addr         (fetch_addr),
      .i_beat_valid         (rd_beat_valid),
      .i_beat_index         (rd_beat_index),
      .i_beat_data          (rd_beat_data),
      .i_desc_load          (desc_load),
      .i_cand_load          (cand_load),
      .i_pay_load           (pay_load),
      .i_desc_ring          (desc_ring),
      .o_desc_tag           (desc_tag),
      .o_desc_mode          (desc_mode),
      .o_desc_result_addr   (desc_result_addr),
      .o_desc_verdict       (desc_verdict),
      .o_desc_job           (desc_job),
      .o_desc_slot          (desc_slot),
      .o_desc_cand_addr     (desc_cand_addr),
      .o_desc_attempts      (desc_attempts),
      .o_desc_pay_addr      (desc_pay_addr),
      .o_desc_pay_words     (desc_pay_words),
      .o_desc_uci_a         (desc_uci_a),
      .o_desc_uci_e         (desc_uci_e),
      .o_desc_uci_two_blocks(desc_uci_two_blocks),
      .o_desc_uci_k         (desc_uci_k),
      .o_desc_uci_log2_n    (desc_uci_log2_n),
      .i_cand_idx           (i_srch_cand_idx),
      .o_cand_entry         (o_srch_cand_entry),
      .i_pay_idx            (i_uci_pay_idx),
      .o_pay_word           (o_uci_pay_word)
  );

  // ENGINE AND SLOTS
  kal_jobq_engine u_engine (
      .clk                  (clk),
      .rst_n                (rst_n),
      .i_enable             (i_enable),
      .i_abort              (i_abort),
      .o_abort_done         (o_abort_done),
      .i_metric_thr         (i_metric_thr),
      .i_erase_thr          (i_erase_thr),
      .i_norm_target        (i_norm_target),
      .i_shadow_margin      (i_shadow_margin),
      .o_busy               (o_busy),
      .o_running            (o_running),
      .o_waiting            (o_waiting),
      .i_bank_expire        (i_bank_expire),
      .o_wait_start         (o_wait_start),
      .o_wait_stop          (o_wait_stop),
      .i_wait_expire        (i_wait_expire),
      .i_pending            (ring_pending),
      .i_fetch_index        (fetch_index),
      .i_fetch_addr         (fetch_addr),
      .o_fetch              (ring_fetch),
      .o_rd_start           (rd_start),
      .o_rd_addr            (rd_addr),
      .o_rd_beats           (rd_beats),
      .i_rd_idle            (rd_idle),
      .i_rd_done            (rd_done),
      .i_rd_error           (rd_error),
      .o_desc_load          (desc_load),
      .o_cand_load          (cand_load),
      .o_pay_load           (pay_load),
      .o_desc_ring          (desc_ring),
      .i_desc_tag           (desc_tag),
      .i_desc_mode          (desc_mode),
      .i_desc_result_addr   (desc_result_addr),
      .i_desc_verdict       (desc_verdict),
      .i_desc_job           (desc_job),
      .i_desc_slot          (desc_slot),
      .i_desc_cand_addr     (desc_cand_addr),
      .i_desc_attempts      (desc_attempts),
      .i_desc_pay_addr      (desc_pay_addr),
      .i_desc_pay_words     (desc_pay_words),
      .i_desc_uci_a         (desc_uci_a),
      .i_desc_uci_e         (desc_uci_e),
      .i_desc_uci_two_blocks(desc_uci_two_blocks),
      .i_desc_uci_k         (desc_uci_k),
      .i_desc_uci_log2_n    (desc_uci_log2_n),
      .o_wr_entry_valid     (wr_entry_valid),
      .o_wr_entry           (wr_entry),
      .i_wr_entry_ready     (wr_entry_ready),
      .i_wr_busy            (wr_busy),
      .i_wr_rec_busy        (wr_rec_busy),
      .o_lock_req           (o_lock_req),
      .o_lock_slot          (o_lock_slot),
      .i_lock_valid         (i_lock_valid),
      .i_lock_bank          (i_lock_bank),
      .i_lock_stale         (i_lock_stale),
      .o_srch_start         (o_srch_start),
      .o_srch_job           (o_srch_job),
      .o_srch_deadline      (o_srch_deadline),
      .o_srch_abort         (o_srch_abort),
      .i_srch_idle          (i_srch_idle),
      .i_srch_done          (i_srch_done),
      .i_srch_status        (i_srch_status),
      .i_srch_att_count     (i_srch_att_count),
      .i_srch_hit_count     (i_srch_hit_count),
      .i_srch_status_count  (i_srch_status_count),
      .o_uci_start          (o_uci_start),
      .o_uci_a              (o_uci_a),
      .o_uci_e              (o_uci_e),
      .o_uci_two_blocks     (o_uci_two_blocks),
      .o_uci_log2_n         (o_uci_log2_n),
      .o_uci_abort          (o_uci_abort),
      .i_uci_done           (i_uci_done),
      .i_uci_idle           (i_uci_idle)
  );

  assign o_srch_bank      = i_lock_bank;
  assign o_srch_bank_cces = i_lock_cces;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Job bookkeeping: every consumer step comes with exactly one retired result or one logged fetch error
  logic [RINGS-1:0][31:0] stepped_r;
  logic [RINGS-1:0][31:0] reported_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stepped_r  <= '0;
      reported_r <= '0;
    end else begin
      for (int ring = 0; ring < RINGS; ring++) begin
        stepped_r[ring] <= stepped_r[ring] + 32'(o_consumer_step[ring]);
        reported_r[ring] <= reported_r[ring] + 32'(o_job_retire && o_job_ring == 1'(ring)) +
            32'(o_fetch_error && o_fetch_error_ring == 1'(ring));
      end
    end
  end

  for (genvar ring = 0; ring < RINGS; ring++) begin : g_ring_checks
    a_step_per_report :
    assert property (@(posedge clk) disable iff (!rst_n) stepped_r[ring] == reported_r[ring]);
  end

  a_step_has_report :
  assert property (@(posedge clk) disable iff (!rst_n) o_consumer_step != '0 |-> o_job_retire ^ o_fetch_error);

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
