// Kalmia-SCL top: registers, job queue, LLR ingest, job engine, rate recovery, construction, decoder and UCI encoder.
module kal_top
  import kal_pkg::*;
  import kal_llr_pkg::GOLD_SEL_W;
  import kal_llr_pkg::NCCE_W;
  import kal_srch_pkg::COUNT_W;
(
    input logic clk,
    input logic rst_n,

    input  logic [11:0] s_axil_awaddr,
    input  logic [ 2:0] s_axil_awprot,
    input  logic        s_axil_awvalid,
    output logic        s_axil_awready,
    input  logic [31:0] s_axil_wdata,
    input  logic [ 3:0] s_axil_wstrb,
    input  logic        s_axil_wvalid,
    output logic        s_axil_wready,
    output logic [ 1:0] s_axil_bresp,
    output logic        s_axil_bvalid,
    input  logic        s_axil_bready,
    input  logic [11:0] s_axil_araddr,
    input  logic [ 2:0] s_axil_arprot,
    input  logic        s_axil_arvalid,
    output logic        s_axil_arready,
    output logic [31:0] s_axil_rdata,
    output logic [ 1:0] s_axil_rresp,
    output logic        s_axil_rvalid,
    input  logic        s_axil_rready,

    output logic [ 3:0] m_axi_awid,
    output logic [39:0] m_axi_awaddr,
    output logic [ 7:0] m_axi_awlen,
    output logic [ 2:0] m_axi_awsize,
    output logic [ 1:0] m_axi_awburst,
    output logic        m_axi_awlock,
    output logic [ 3:0] m_axi_awcache,
    output logic [ 2:0] m_axi_awprot,
    output logic [ 3:0] m_axi_awqos,
    output logic        m_axi_awvalid,
    input  logic        m_axi_awready,
    output logic [63:0] m_axi_wdata,
    output logic [ 7:0] m_axi_wstrb,
    output logic        m_axi_wlast,
    output logic        m_axi_wvalid,
    input  logic        m_axi_wready,
    input  logic [ 3:0] m_axi_bid,
    input  logic [ 1:0] m_axi_bresp,
    input  logic        m_axi_bvalid,
    output logic        m_axi_bready,
    output logic [ 3:0] m_axi_arid,
    output logic [39:0] m_axi_araddr,
    output logic [ 7:0] m_axi_arlen,
    output logic [ 2:0] m_axi_arsize,
    output logic [ 1:0] m_axi_arburst,
    output logic        m_axi_arlock,
    output logic [ 3:0] m_axi_arcache,
    output logic [ 2:0] m_axi_arprot,
    output logic [ 3:0] m_axi_arqos,
    output logic        m_axi_arvalid,
    input  logic        m_axi_arready,
    input  logic [ 3:0] m_axi_rid,
    input  logic [63:0] m_axi_rdata,
    input  logic [ 1:0] m_axi_rresp,
    input  logic        m_axi_rlast,
    input  logic        m_axi_rvalid,
    output logic        m_axi_rready,

    input  logic [63:0] s_axis_llr_tdata,
    input  logic [ 7:0] s_axis_llr_tkeep,
    input  logic [15:0] s_axis_llr_tuser,
    input  logic        s_axis_llr_tlast,
    input  logic        s_axis_llr_tvalid,
    output logic        s_axis_llr_tready,

    output logic [31:0] m_axis_uci_tdata,
    output logic [ 3:0] m_axis_uci_tkeep,
    output logic        m_axis_uci_tlast,
    output logic        m_axis_uci_tvalid,
    input  logic        m_axis_uci_tready,

    input  logic i_slot_tick,
    output logic o_irq
);

  localparam int unsigned RINGS = kal_regs_pkg::RINGS;
  localparam int unsigned ADDR_W = kal_regs_pkg::ADDR_W;
  localparam int unsigned SIZE_W = kal_regs_pkg::SIZE_W;
  localparam int unsigned RING_IDX_W = kal_regs_pkg::RING_IDX_W;
  localparam int unsigned JOB_CYCLES_W = kal_regs_pkg::JOB_CYCLES_W;
  localparam int unsigned NORM_W = kal_regs_pkg::NORM_TARGET_W;
  localparam int unsigned PAY_IDX_W = kal_jobq_pkg::PAY_IDX_W;

  // REGISTER FILE
  logic                                           enable;
  logic                                           abort;
  logic                                           abort_done;
  logic        [METRIC_THR_W-1:0]                 metric_thr;
  logic        [   CCE_SUM_W-1:0]                 erase_thr;
  logic        [      NORM_W-1:0]                 norm_target;
  logic        [        PM_W-1:0]                 shadow_margin;
  logic        [       RINGS-1:0][    ADDR_W-1:0] ring_base;
  logic        [       RINGS-1:0][    SIZE_W-1:0] ring_size;
  logic        [       RINGS-1:0][RING_IDX_W-1:0] ring_producer;
  logic        [       RINGS-1:0][RING_IDX_W-1:0] ring_consumer;
  logic        [       RINGS-1:0]                 consumer_step;
  logic                                           busy;
  logic                                           running;
  logic                                           waiting;
  logic                                           job_retire;
  logic                                           job_ring;
  job_status_e                                    job_status;
  logic                                           job_deadline;
  logic        [JOB_CYCLES_W-1:0]                 job_cycles;
  logic                                           job_result_error;
  logic        [      ADDR_W-1:0]                 job_result_error_addr;
  logic                                           fetch_error;
  logic                                           fetch_error_ring;
  logic        [  RING_IDX_W-1:0]                 fetch_error_index;
  logic        [      ADDR_W-1:0]                 fetch_error_addr;
  logic                                           attempt_end;
  logic        [     CYCLE_W-1:0]                 attempt_cycles;
  logic                                           attempt_watchdog;
  logic                                           llr_drop;
  logic                                           llr_overflow;
  logic        [       BANKS-1:0]                 bank_fill;
  logic        [       BANKS-1:0]                 bank_done;
  logic        [       BANKS-1:0]                 bank_expire;
  bank_state_e [       BANKS-1:0]                 bank_state;
  logic        [       BANKS-1:0][    SLOT_W-1:0] bank_slot;
  logic        [       BANKS-1:0]                 bank_in_use;
  logic        [       BANKS-1:0][       CCE_W:0] bank_cces;
  logic                                           llr_active;
  logic                                           wait_start;
  logic                                           wait_stop;
  logic                                           wait_expire;
  logic                                           uci_active;

  kal_regs u_regs (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .s_axil_awaddr          (s_axil_awaddr),
      .s_axil_awprot          (s_axil_awprot),
      .s_axil_awvalid         (s_axil_awvalid),
      .s_axil_awready         (s_axil_awready),
      .s_axil_wdata           (s_axil_wdata),
      .s_axil_wstrb           (s_axil_wstrb),
      .s_axil_wvalid          (s_axil_wvalid),
      .s_axil_wready          (s_axil_wready),
      .s_axil_bresp           (s_axil_bresp),
      .s_axil_bvalid          (s_axil_bvalid),
      .s_axil_bready          (s_axil_bready),
      .s_axil_araddr          (s_axil_araddr),
      .s_axil_arprot          (s_axil_arprot),
      .s_axil_arvalid         (s_axil_arvalid),
      .s_axil_arready         (s_axil_arready),
      .s_axil_rdata           (s_axil_rdata),
      .s_axil_rresp           (s_axil_rresp),
      .s_axil_rvalid          (s_axil_rvalid),
      .s_axil_rready          (s_axil_rready),
      .i_slot_tick            (i_slot_tick),
      .o_enable               (enable),
      .o_abort                (abort),
      .i_abort_done           (abort_done),
      .o_metric_thr           (metric_thr),
      .o_erase_thr            (erase_thr),
      .o_norm_target          (norm_target),
      .o_shadow_margin        (shadow_margin),
      .o_ring_base            (ring_base),
      .o_ring_size            (ring_size),
      .o_ring_producer        (ring_producer),
      .o_ring_consumer        (ring_consumer),
      .i_consumer_step        (consumer_step),
      .i_busy                 (busy),
      .i_running              (running),
      .i_waiting              (waiting),
      .i_uci_active           (uci_active),
      .i_llr_active           (llr_active),
      .i_job_retire           (job_retire),
      .i_job_ring             (job_ring),
      .i_job_status           (job_status),
      .i_job_deadline         (job_deadline),
      .i_job_cycles           (job_cycles),
      .i_job_result_error     (job_result_error),
      .i_job_result_error_addr(job_result_error_addr),
      .i_fetch_error          (fetch_error),
      .i_fetch_error_ring     (fetch_error_ring),
      .i_fetch_error_index    (fetch_error_index),
      .i_fetch_error_addr     (fetch_error_addr),
      .i_attempt_end          (attempt_end),
      .i_attempt_cycles       (attempt_cycles),
      .i_attempt_watchdog     (attempt_watchdog),
      .i_llr_drop             (llr_drop),
      .i_llr_overflow         (llr_overflow),
      .i_bank_fill            (bank_fill),
      .i_bank_done            (bank_done),
      .o_bank_expire          (bank_expire),
      .i_bank_state           (bank_state),
      .i_bank_slot            (bank_slot),
      .i_bank_in_use          (bank_in_use),
      .i_bank_cces            (bank_cces),
      .i_wait_start           (wait_start),
      .i_wait_stop            (wait_stop),
      .o_wait_expire          (wait_expire),
      .o_irq                  (o_irq)
  );

  // JOB QUEUE
  logic                                                    lock_req;
  logic        [                  SLOT_W-1:0]              lock_slot;
  logic                                                    lock_valid;
  logic                                                    lock_bank;
  logic        [                     CCE_W:0]              lock_cces;
  logic                                                    lock_stale;
  logic                                                    srch_start;
  decode_job_t                                             srch_job;
  logic                                                    srch_bank;
  logic        [                     CCE_W:0]              srch_bank_cces;
  logic        [               ATT_IDX_W-1:0]              cand_idx;
  logic        [            CAND_ENTRY_W-1:0]              cand_entry;
  logic                                                    srch_deadline;
  logic                                                    srch_abort;
  logic                                                    srch_idle;
  logic                                                    srch_done;
  job_status_e                                             srch_status;
  logic        [                 COUNT_W-1:0]              srch_att_count;
  logic        [                 COUNT_W-1:0]              srch_hit_count;
  logic        [        ATT_STATUS_COUNT-1:0][COUNT_W-1:0] srch_status_count;
  logic        [               ATT_IDX_W-1:0]              rec_idx;
  logic        [            ATT_RECORD_W-1:0]              rec;
  logic        [               ATT_IDX_W-1:0]              hit_idx;
  logic        [             HIT_ENTRY_W-1:0]              hit;
  logic                                                    uci_start;
  logic        [                 A_UCI_W-1:0]              uci_a;
  logic        [                     E_W-1:0]              uci_e;
  logic        [                 LOG_N_W-1:0]              uci_log2_n;
  logic                                                    uci_two_blocks;
  logic                                                    uci_abort;
  logic        [kal_jobq_pkg::AXI_DATA_W-1:0]              uci_pay_word;
  logic        [               PAY_IDX_W-1:0]              uci_pay_idx;
  logic                                                    uci_done;
  logic                                                    uci_idle;

  kal_jobq u_jobq (
      .clk                    (clk),
      .rst_n                  (rst_n),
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
      .m_axi_bready           (m_axi_bready),
      .m_axi_arid             (m_axi_arid),
      .m_axi_araddr           (m_axi_araddr),
      .m_axi_arlen            (m_axi_arlen),
      .m_axi_arsize           (m_axi_arsize),
      .m_axi_arburst          (m_axi_arburst),
      .m_axi_arlock           (m_axi_arlock),
      .m_axi_arcache          (m_axi_arcache),
      .m_axi_arprot           (m_axi_arprot),
      .m_axi_arqos            (m_axi_arqos),
      .m_axi_arvalid          (m_axi_arvalid),
      .m_axi_arready          (m_axi_arready),
      .m_axi_rid              (m_axi_rid),
      .m_axi_rdata            (m_axi_rdata),
      .m_axi_rresp            (m_axi_rresp),
      .m_axi_rlast            (m_axi_rlast),
      .m_axi_rvalid           (m_axi_rvalid),
      .m_axi_rready           (m_axi_rready),
      .i_enable               (enable),
      .i_abort                (abort),
      .o_abort_done           (abort_done),
      .i_metric_thr           (metric_thr),
      .i_erase_thr            (erase_thr),
      .i_norm_target          (norm_target),
      .i_shadow_margin        (shadow_margin),
      .i_ring_base            (ring_base),
      .i_ring_size            (ring_size),
      .i_ring_producer        (ring_producer),
      .i_ring_consumer        (ring_consumer),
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
      .i_bank_expire          (bank_expire),
      .o_wait_start           (wait_start),
      .o_wait_stop            (wait_stop),
      .i_wait_expire          (wait_expire),
      .o_lock_req             (lock_req),
      .o_lock_slot            (lock_slot),
      .i_lock_valid           (lock_valid),
      .i_lock_bank            (lock_bank),
      .i_lock_cces            (lock_cces),
      .i_lock_stale           (lock_stale),
      .o_srch_start           (srch_start),
      .o_srch_job             (srch_job),
      .o_srch_bank            (srch_bank),
      .o_srch_bank_cces       (srch_bank_cces),
      .i_srch_cand_idx        (cand_idx),
      .o_srch_cand_entry      (cand_entry),
      .o_srch_deadline        (srch_deadline),
      .o_srch_abort           (srch_abort),
      .i_srch_idle            (srch_idle),
      .i_srch_done            (srch_done),
      .i_srch_status          (srch_status),
      .i_srch_att_count       (srch_att_count),
      .i_srch_hit_count       (srch_hit_count),
      .i_srch_status_count    (srch_status_count),
      .o_srch_rec_idx         (rec_idx),
      .i_srch_rec             (rec),
      .o_srch_hit_idx         (hit_idx),
      .i_srch_hit             (hit),
      .o_uci_start            (uci_start),
      .o_uci_a                (uci_a),
      .o_uci_e                (uci_e),
      .o_uci_log2_n           (uci_log2_n),
      .o_uci_two_blocks       (uci_two_blocks),
      .o_uci_abort            (uci_abort),
      .i_uci_pay_idx          (uci_pay_idx),
      .o_uci_pay_word         (uci_pay_word),
      .i_uci_done             (uci_done),
      .i_uci_idle             (uci_idle)
  );

  // LLR INGEST AND READ-OUT
  logic                      rd_start;
  logic                      rd_bank;
  logic  [        CCE_W-1:0] rd_cce;
  logic  [       NCCE_W-1:0] rd_ncce;
  logic  [          E_W-1:0] rd_e;
  logic                      rd_abort;
  logic                      rd_idle;
  logic                      rd_verdict_valid;
  logic                      rd_all_zero;
  logic                      rd_erased;
  logic                      llr_valid;
  nllr_t [LLRS_PER_BEAT-1:0] llr;
  logic                      llr_last;
  logic  [    CCE_SUM_W-1:0] job_erase_thr;
  logic  [       NORM_W-1:0] job_norm_target;

  kal_llr_in u_llr_in (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axis_llr_tvalid (s_axis_llr_tvalid),
      .s_axis_llr_tready (s_axis_llr_tready),
      .s_axis_llr_tdata  (s_axis_llr_tdata),
      .s_axis_llr_tkeep  (s_axis_llr_tkeep),
      .s_axis_llr_tlast  (s_axis_llr_tlast),
      .s_axis_llr_tuser  (s_axis_llr_tuser),
      .i_erase_thr       (job_erase_thr),
      .i_norm_target     (job_norm_target),
      .i_lock_req        (lock_req),
      .i_lock_slot       (lock_slot),
      .o_lock_valid      (lock_valid),
      .o_lock_bank       (lock_bank),
      .o_lock_cces       (lock_cces),
      .o_lock_stale      (lock_stale),
      .i_expire          (bank_expire),
      .i_rd_start        (rd_start),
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
      .o_beat_dropped    (llr_drop),
      .o_overflow        (llr_overflow)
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
  logic                                  rrec_done;
  logic     [     kal_llr_pkg::NZ_W-1:0] rrec_nz;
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
      .o_done       (rrec_done),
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
  logic                       srch_cons_build;
  logic         [    N_W-1:0] srch_cons_k;
  logic         [    E_W-1:0] srch_cons_e;
  logic         [LOG_N_W-1:0] srch_cons_log2_n;
  logic         [        1:0] srch_cons_n_pc;
  logic                       srch_cons_n_pc_wm;
  logic                       srch_cons_crc_il;
  logic                       srch_cons_swap;
  logic                       enc_cons_build;
  logic         [    N_W-1:0] enc_cons_k;
  logic         [    E_W-1:0] enc_cons_e;
  logic         [LOG_N_W-1:0] enc_cons_log2_n;
  logic         [        1:0] enc_cons_n_pc;
  logic                       enc_cons_n_pc_wm;
  logic                       enc_cons_crc_il;
  logic                       enc_cons_swap;
  logic                       cons_busy;
  logic                       cons_built;
  cons_tables_t               cons_tables;

  kal_cons u_cons (
      .clk           (clk),
      .rst_n         (rst_n),
      .i_srch_build  (srch_cons_build),
      .i_srch_k      (srch_cons_k),
      .i_srch_e      (srch_cons_e),
      .i_srch_log2_n (srch_cons_log2_n),
      .i_srch_n_pc   (srch_cons_n_pc),
      .i_srch_n_pc_wm(srch_cons_n_pc_wm),
      .i_srch_crc_il (srch_cons_crc_il),
      .i_srch_swap   (srch_cons_swap),
      .i_enc_build   (enc_cons_build),
      .i_enc_k       (enc_cons_k),
      .i_enc_e       (enc_cons_e),
      .i_enc_log2_n  (enc_cons_log2_n),
      .i_enc_n_pc    (enc_cons_n_pc),
      .i_enc_n_pc_wm (enc_cons_n_pc_wm),
      .i_enc_crc_il  (enc_cons_crc_il),
      .i_enc_swap    (enc_cons_swap),
      .o_busy        (cons_busy),
      .o_built       (cons_built),
      .o_tables      (cons_tables)
  );

  // DECODER CORE
  logic         core_start;
  core_att_t    core_att;
  logic         core_idle;
  logic         core_abort;
  logic         core_done;
  core_result_t core_result;
  logic         trace_valid;
  core_trace_t  trace;

  kal_core u_core (
      .clk          (clk),
      .rst_n        (rst_n),
      .i_start      (core_start),
      .i_att        (core_att),
      .i_tables     (cons_tables),
      .o_idle       (core_idle),
      .o_chan_rd    (chan_rd),
      .o_chan_blk_lo(chan_blk_lo),
      .o_chan_blk_hi(chan_blk_hi),
      .i_chan_lo    (chan_lo),
      .i_chan_hi    (chan_hi),
      .i_abort      (core_abort),
      .o_done       (core_done),
      .o_result     (core_result),
      .o_trace_valid(trace_valid),
      .o_trace      (trace)
  );

  // DECODE JOB ENGINE
  kal_srch u_srch (
      .clk               (clk),
      .rst_n             (rst_n),
      .i_job_start       (srch_start),
      .i_job             (srch_job),
      .i_bank            (srch_bank),
      .i_bank_cces       (srch_bank_cces),
      .o_cand_idx        (cand_idx),
      .i_cand_entry      (cand_entry),
      .i_deadline        (srch_deadline),
      .i_abort           (srch_abort),
      .o_job_idle        (srch_idle),
      .o_job_done        (srch_done),
      .o_job_status      (srch_status),
      .o_att_count       (srch_att_count),
      .o_hit_count       (srch_hit_count),
      .o_status_count    (srch_status_count),
      .i_rec_idx         (rec_idx),
      .o_rec             (rec),
      .i_hit_idx         (hit_idx),
      .o_hit             (hit),
      .o_erase_thr       (job_erase_thr),
      .o_norm_target     (job_norm_target),
      .o_rd_start        (rd_start),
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
      .i_rrec_done       (rrec_done),
      .i_rrec_erased     (rrec_erased),
      .o_rrec_swap       (rrec_swap),
      .o_cons_build      (srch_cons_build),
      .o_cons_k          (srch_cons_k),
      .o_cons_e          (srch_cons_e),
      .o_cons_log2_n     (srch_cons_log2_n),
      .o_cons_n_pc       (srch_cons_n_pc),
      .o_cons_n_pc_wm    (srch_cons_n_pc_wm),
      .o_cons_crc_il     (srch_cons_crc_il),
      .i_cons_busy       (cons_busy),
      .i_cons_built      (cons_built),
      .o_cons_swap       (srch_cons_swap),
      .o_core_start      (core_start),
      .o_core_att        (core_att),
      .i_core_idle       (core_idle),
      .o_core_abort      (core_abort),
      .i_core_done       (core_done),
      .i_core_result     (core_result),
      .o_attempt_end     (attempt_end),
      .o_attempt_cycles  (attempt_cycles),
      .o_attempt_watchdog(attempt_watchdog)
  );

  // UCI ENCODER
  kal_enc u_enc (
      .clk              (clk),
      .rst_n            (rst_n),
      .i_uci_start      (uci_start),
      .i_uci_a          (uci_a),
      .i_uci_e          (uci_e),
      .i_uci_log2_n     (uci_log2_n),
      .i_uci_two_blocks (uci_two_blocks),
      .i_uci_abort      (uci_abort),
      .o_uci_pay_idx    (uci_pay_idx),
      .i_uci_pay_word   (uci_pay_word),
      .o_uci_done       (uci_done),
      .o_uci_idle       (uci_idle),
      .o_uci_active     (uci_active),
      .o_cons_build     (enc_cons_build),
      .o_cons_k         (enc_cons_k),
      .o_cons_e         (enc_cons_e),
      .o_cons_log2_n    (enc_cons_log2_n),
      .o_cons_n_pc      (enc_cons_n_pc),
      .o_cons_n_pc_wm   (enc_cons_n_pc_wm),
      .o_cons_crc_il    (enc_cons_crc_il),
      .i_cons_busy      (cons_busy),
      .i_cons_built     (cons_built),
      .o_cons_swap      (enc_cons_swap),
      .i_cons_tables    (cons_tables),
      .m_axis_uci_tdata (m_axis_uci_tdata),
      .m_axis_uci_tkeep (m_axis_uci_tkeep),
      .m_axis_uci_tlast (m_axis_uci_tlast),
      .m_axis_uci_tvalid(m_axis_uci_tvalid),
      .m_axis_uci_tready(m_axis_uci_tready)
  );

  logic unused_signals;
  assign unused_signals = ^{llr_last, rrec_nz, trace_valid, trace};

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) srch_start |-> lock_valid && srch_bank == lock_bank);
  assert property (@(posedge clk) disable iff (!rst_n) !srch_idle |-> lock_valid && rd_bank == lock_bank);
  assert property (@(posedge clk) disable iff (!rst_n) core_start |-> !cons_busy && rrec_idle);
`endif

endmodule
