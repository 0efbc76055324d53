// AXI4-Lite register file with interrupt, error counters and slot-tick timers.
module kal_regs
  import kal_pkg::*;
  import kal_regs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic [REG_ADDR_W-1:0] s_axil_awaddr,
    input  logic [           2:0] s_axil_awprot,
    input  logic                  s_axil_awvalid,
    output logic                  s_axil_awready,
    input  logic [REG_DATA_W-1:0] s_axil_wdata,
    input  logic [REG_STRB_W-1:0] s_axil_wstrb,
    input  logic                  s_axil_wvalid,
    output logic                  s_axil_wready,
    output logic [           1:0] s_axil_bresp,
    output logic                  s_axil_bvalid,
    input  logic                  s_axil_bready,
    input  logic [REG_ADDR_W-1:0] s_axil_araddr,
    input  logic [           2:0] s_axil_arprot,
    input  logic                  s_axil_arvalid,
    output logic                  s_axil_arready,
    output logic [REG_DATA_W-1:0] s_axil_rdata,
    output logic [           1:0] s_axil_rresp,
    output logic                  s_axil_rvalid,
    input  logic                  s_axil_rready,

    input logic i_slot_tick,

    output logic                                       o_enable,
    output logic                                       o_abort,
    input  logic                                       i_abort_done,
    output logic [ METRIC_FIELD_W-1:0]                 o_metric_thr,
    output logic [    ERASE_THR_W-1:0]                 o_erase_thr,
    output logic [  NORM_TARGET_W-1:0]                 o_norm_target,
    output logic [SHADOW_MARGIN_W-1:0]                 o_shadow_margin,
    output logic [          RINGS-1:0][    ADDR_W-1:0] o_ring_base,
    output logic [          RINGS-1:0][    SIZE_W-1:0] o_ring_size,
    output logic [          RINGS-1:0][RING_IDX_W-1:0] o_ring_producer,
    output logic [          RINGS-1:0][RING_IDX_W-1:0] o_ring_consumer,
    input  logic [          RINGS-1:0]                 i_consumer_step,

    input logic i_busy,
    input logic i_running,
    input logic i_waiting,
    input logic i_uci_active,
    input logic i_llr_active,

    input logic                           i_job_retire,
    input logic                           i_job_ring,
    input job_status_e                    i_job_status,
    input logic                           i_job_deadline,
    input logic        [JOB_CYCLES_W-1:0] i_job_cycles,
    input logic                           i_job_result_error,
    input logic        [      ADDR_W-1:0] i_job_result_error_addr,

    input logic                  i_fetch_error,
    input logic                  i_fetch_error_ring,
    input logic [RING_IDX_W-1:0] i_fetch_error_index,
    input logic [    ADDR_W-1:0] i_fetch_error_addr,

    input logic                    i_attempt_end,
    input logic [ATT_CYCLES_W-1:0] i_attempt_cycles,
    input logic                    i_attempt_watchdog,

    input logic i_llr_drop,
    input logic i_llr_overflow,

    input  logic        [BANKS-1:0]                  i_bank_fill,
    input  logic        [BANKS-1:0]                  i_bank_done,
    output logic        [BANKS-1:0]                  o_bank_expire,
    input  bank_state_e [BANKS-1:0]                  i_bank_state,
    input  logic        [BANKS-1:0][     SLOT_W-1:0] i_bank_slot,
    input  logic        [BANKS-1:0]                  i_bank_in_use,
    input  logic        [BANKS-1:0][BANK_CCES_W-1:0] i_bank_cces,

    input  logic i_wait_start,
    input  logic i_wait_stop,
    output logic o_wait_expire,

    output logic o_irq
);

  // Apply a write's byte strobes to the current word
  function automatic logic [REG_DATA_W-1:0] merge_bytes(
      input logic [REG_DATA_W-1:0] old_word, input logic [REG_DATA_W-1:0] new_word, input logic [REG_STRB_W-1:0] strb);
    logic [REG_DATA_W-1:0] merged;
    for (int byte_index = 0; byte_index < REG_STRB_W; byte_index++) begin
      merged[8*byte_index+:8] = strb[byte_index] ? new_word[8*byte_index+:8] : old_word[8*byte_index+:8];
    end
    return merged;
  endfunction

  function automatic logic [RING_IDX_W-1:0] index_mask(input logic [SIZE_W-1:0] size_log2);
    return RING_IDX_W'(((RING_IDX_W + 1)'(1) << size_log2) - 1'b1);
  endfunction

  // AXI4-LITE WRITE CHANNEL
  logic                  aw_held_r;
  logic [REG_ADDR_W-1:0] aw_addr_r;
  logic                  w_held_r;
  logic [REG_DATA_W-1:0] w_data_r;
  logic [REG_STRB_W-1:0] w_strb_r;
  logic                  b_valid_r;
  logic                  aw_fire;
  logic                  w_fire;
  logic                  wr_en;
  logic [REG_ADDR_W-1:0] wr_addr;
  logic                  wr_any_byte;
  logic [REG_DATA_W-1:0] wr_bit_mask;

  assign s_axil_awready = rst_n && !aw_held_r && !b_valid_r;
  assign s_axil_wready = rst_n && !w_held_r && !b_valid_r;
  assign s_axil_bvalid = rst_n && b_valid_r;
  assign s_axil_bresp = RESP_OKAY;
  assign aw_fire = s_axil_awvalid && s_axil_awready;
  assign w_fire = s_axil_wvalid && s_axil_wready;
  assign wr_en = aw_held_r && w_held_r;
  assign wr_addr = {aw_addr_r[REG_ADDR_W-1:2], 2'b00};
  assign wr_any_byte = |w_strb_r;

  always_comb begin
    for (int byte_index = 0; byte_index < REG_STRB_W; byte_index++) begin
      wr_bit_mask[8*byte_index+:8] = {8{w_strb_r[byte_index]}};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_held_r <= 1'b0;
      aw_addr_r <= '0;
      w_held_r  <= 1'b0;
      w_data_r  <= '0;
      w_strb_r  <= '0;
      b_valid_r <= 1'b0;
    end else begin
      if (aw_fire) begin
        aw_held_r <= 1'b1;
        aw_addr_r <= s_axil_awaddr;
      end
      if (w_fire) begin
        w_held_r <= 1'b1;
        w_data_r <= s_axil_wdata;
        w_strb_r <= s_axil_wstrb;
      end
      if (wr_en) begin
        aw_held_r <= 1'b0;
        w_held_r  <= 1'b0;
        b_valid_r <= 1'b1;
      end else if (s_axil_bvalid && s_axil_bready) begin
        b_valid_r <= 1'b0;
      end
    end
  end

  // REGISTER STATE
  logic                                          enable_r;
  logic                                          aborting_r;
  logic                                          abort_pulse_r;
  logic [     IRQ_CAUSES-1:0]                    irq_status_r;
  logic [     IRQ_CAUSES-1:0]                    irq_enable_r;
  logic [   TICK_COUNT_W-1:0]                    tick_count_r;
  logic [        TICKS_W-1:0]                    deadline_ticks_r;
  logic [        TICKS_W-1:0]                    wait_ticks_r;
  logic [ METRIC_FIELD_W-1:0]                    metric_thr_r;
  logic [    ERASE_THR_W-1:0]                    erase_thr_r;
  logic [  NORM_TARGET_W-1:0]                    norm_target_r;
  logic [SHADOW_MARGIN_W-1:0]                    shadow_margin_r;
  logic [          RINGS-1:0][ADDR_W-1:BASE_LSB] ring_base_r;
  logic [          RINGS-1:0][       SIZE_W-1:0] ring_size_r;
  logic [          RINGS-1:0][   RING_IDX_W-1:0] producer_r;
  logic [          RINGS-1:0][   RING_IDX_W-1:0] consumer_r;
  logic                                          fetch_err_ring_r;
  logic [     RING_IDX_W-1:0]                    fetch_err_index_r;
  logic [         ADDR_W-1:0]                    fetch_err_addr_r;
  logic [         ADDR_W-1:0]                    result_err_addr_r;
  logic [   ATT_CYCLES_W-1:0]                    attempt_last_r;
  logic [   ATT_CYCLES_W-1:0]                    attempt_max_r;
  logic [   JOB_CYCLES_W-1:0]                    job_last_r;
  logic [   DROP_COUNT_W-1:0]                    dropped_r;
  logic [   ERR_COUNTERS-1:0][  ERR_COUNT_W-1:0] err_count_r;
  logic [          BANKS-1:0][      TICKS_W-1:0] bank_timer_r;
  logic [          BANKS-1:0]                    bank_expire_r;
  logic [        TICKS_W-1:0]                    wait_timer_r;
  logic                                          wait_expire_r;

  logic                                          enable_nxt;
  logic                                          aborting_nxt;
  logic                                          abort_start;
  logic                                          abort_done;
  logic [     IRQ_CAUSES-1:0]                    irq_set;
  logic [     IRQ_CAUSES-1:0]                    irq_status_nxt;
  logic [     IRQ_CAUSES-1:0]                    irq_enable_nxt;
  logic [        TICKS_W-1:0]                    deadline_ticks_nxt;
  logic [        TICKS_W-1:0]                    wait_ticks_nxt;
  logic [ METRIC_FIELD_W-1:0]                    metric_thr_nxt;
  logic [    ERASE_THR_W-1:0]                    erase_thr_nxt;
  logic [  NORM_TARGET_W-1:0]                    norm_target_nxt;
  logic [SHADOW_MARGIN_W-1:0]                    shadow_margin_nxt;
  logic [          RINGS-1:0][ADDR_W-1:BASE_LSB] ring_base_nxt;
  logic [          RINGS-1:0][       SIZE_W-1:0] ring_size_nxt;
  logic [          RINGS-1:0][   RING_IDX_W-1:0] producer_nxt;
  logic [          RINGS-1:0][   RING_IDX_W-1:0] consumer_nxt;
  logic [   ATT_CYCLES_W-1:0]                    attempt_max_nxt;
  logic [   DROP_COUNT_W-1:0]                    dropped_nxt;
  logic [   ERR_COUNTERS-1:0][  ERR_COUNT_W-1:0] err_count_nxt;
  logic [          BANKS-1:0][      TICKS_W-1:0] bank_timer_nxt;
  logic [          BANKS-1:0]                    bank_expire_nxt;
  logic [        TICKS_W-1:0]                    wait_timer_nxt;
  logic                                          wait_expire_nxt;

  // Byte strobes merge into the addressed register's current value
  logic [     REG_DATA_W-1:0]                    wr_old_word;
  logic [     REG_DATA_W-1:0]                    wr_word;

  always_comb begin
    wr_old_word = '0;
    case (wr_addr)
      REG_IRQ_ENABLE: wr_old_word = REG_DATA_W'(irq_enable_r);
      REG_DEADLINE_TICKS: wr_old_word = REG_DATA_W'(deadline_ticks_r);
      REG_WAIT_TICKS: wr_old_word = REG_DATA_W'(wait_ticks_r);
      REG_METRIC_THR: wr_old_word = REG_DATA_W'(metric_thr_r);
      REG_ERASE_THR: wr_old_word = REG_DATA_W'(erase_thr_r);
      REG_NORM_TARGET: wr_old_word = REG_DATA_W'(norm_target_r);
      REG_SHADOW_MARGIN: wr_old_word = REG_DATA_W'(shadow_margin_r);
      REG_HIGH_BASE_LO: wr_old_word = {ring_base_r[RING_HIGH][31:BASE_LSB], BASE_LSB'(0)};
      REG_HIGH_BASE_HI: wr_old_word = REG_DATA_W'(ring_base_r[RING_HIGH][ADDR_W-1:32]);
      REG_HIGH_SIZE: wr_old_word = REG_DATA_W'(ring_size_r[RING_HIGH]);
      REG_HIGH_PRODUCER: wr_old_word = REG_DATA_W'(producer_r[RING_HIGH]);
      REG_LOW_BASE_LO: wr_old_word = {ring_base_r[RING_LOW][31:BASE_LSB], BASE_LSB'(0)};
      REG_LOW_BASE_HI: wr_old_word = REG_DATA_W'(ring_base_r[RING_LOW][ADDR_W-1:32]);
      REG_LOW_SIZE: wr_old_word = REG_DATA_W'(ring_size_r[RING_LOW]);
      REG_LOW_PRODUCER: wr_old_word = REG_DATA_W'(producer_r[RING_LOW]);
      default: wr_old_word = '0;
    endcase
    wr_word = merge_bytes(wr_old_word, w_data_r, w_strb_r);
  end

  // CONTROL AND ABORT
  always_comb begin
    logic ctrl_write;
    ctrl_write  = wr_en && wr_addr == REG_CTRL && w_strb_r[0] && !aborting_r;
    abort_start = ctrl_write && w_data_r[CTRL_ABORT_BIT];
    abort_done  = i_abort_done && aborting_r;

    enable_nxt  = enable_r;
    if (abort_done) begin
      enable_nxt = 1'b0;
    end else if (ctrl_write && !w_data_r[CTRL_ABORT_BIT]) begin
      enable_nxt = w_data_r[CTRL_ENABLE_BIT];
    end

    aborting_nxt = aborting_r;
    if (abort_done) begin
      aborting_nxt = 1'b0;
    end else if (abort_start) begin
      aborting_nxt = 1'b1;
    end
  end

  // INTERRUPT CAUSES
  always_comb begin
    logic retire_high;
    retire_high = i_job_retire && i_job_ring == 1'(RING_HIGH);
    irq_set = '0;
    irq_set[IRQ_DONE_HIGH_BIT] = retire_high;
    irq_set[IRQ_DONE_LOW_BIT] = i_job_retire && !retire_high;
    irq_set[IRQ_FETCH_ERROR_BIT] = i_fetch_error;
    irq_set[IRQ_AXI_ERROR_BIT] = i_job_retire && i_job_status == JOB_AXI_ERROR;
    irq_set[IRQ_RESULT_ERROR_BIT] = i_job_retire && i_job_result_error;
    irq_set[IRQ_OVERFLOW_BIT] = i_llr_overflow;
    irq_set[IRQ_WATCHDOG_BIT] = i_attempt_end && i_attempt_watchdog;
    irq_set[IRQ_MALFORMED_BIT] = i_job_retire && i_job_status == JOB_MALFORMED;
    irq_set[IRQ_STALE_SLOT_BIT] = i_job_retire && i_job_status == JOB_STALE_SLOT;
    irq_set[IRQ_DEADLINE_BIT] = i_job_retire && i_job_deadline;
    irq_set[IRQ_ABORT_DONE_BIT] = abort_done;
  end

  // Set wins over a clear of the same bit in the same cycle
  always_comb begin
    logic [IRQ_CAUSES-1:0] w1c_bits;
    w1c_bits = '0;
    if (wr_en && wr_addr == REG_IRQ_STATUS) begin
      w1c_bits = IRQ_CAUSES'(w_data_r & wr_bit_mask);
    end
    irq_status_nxt = ((irq_status_r & ~w1c_bits) | irq_set) & IRQ_ALL;

    irq_enable_nxt = irq_enable_r;
    if (wr_en && wr_addr == REG_IRQ_ENABLE) begin
      irq_enable_nxt = wr_word[IRQ_CAUSES-1:0] & IRQ_ALL;
    end
  end

  // CONFIGURATION
  always_comb begin

    deadline_ticks_nxt = deadline_ticks_r;
    if (wr_en && wr_addr == REG_DEADLINE_TICKS && wr_word[TICKS_W-1:0] != '0) begin
      deadline_ticks_nxt = wr_word[TICKS_W-1:0];
    end

    wait_ticks_nxt = wait_ticks_r;
    if (wr_en && wr_addr == REG_WAIT_TICKS && wr_word[TICKS_W-1:0] != '0) begin
      wait_ticks_nxt = wr_word[TICKS_W-1:0];
    end

    metric_thr_nxt = metric_thr_r;
    if (wr_en && wr_addr == REG_METRIC_THR) begin
      metric_thr_nxt = wr_word[METRIC_FIELD_W-1:0];
    end

    erase_thr_nxt = erase_thr_r;
    if (wr_en && wr_addr == REG_ERASE_THR) begin
      erase_thr_nxt = wr_word[ERASE_THR_W-1:0];
    end

    norm_target_nxt = norm_target_r;
    if (wr_en && wr_addr == REG_NORM_TARGET && wr_word[NORM_TARGET_W-1:0] != '0) begin
      norm_target_nxt = wr_word[NORM_TARGET_W-1:0];
    end

    shadow_margin_nxt = shadow_margin_r;
    if (wr_en && wr_addr == REG_SHADOW_MARGIN) begin
      shadow_margin_nxt = wr_word[SHADOW_MARGIN_W-1:0];
    end
  end

  // RINGS
  always_comb begin
    logic [REG_ADDR_W-1:0] ring_offset;
    logic                  config_open;

    config_open = !enable_r && !i_busy;
    for (int ring = 0; ring < RINGS; ring++) begin
      ring_offset = REG_ADDR_W'(ring) * RING_STRIDE;
      ring_base_nxt[ring] = ring_base_r[ring];
      ring_size_nxt[ring] = ring_size_r[ring];
      producer_nxt[ring] = producer_r[ring];
      consumer_nxt[ring] = consumer_r[ring];

      if (i_consumer_step[ring]) begin
        consumer_nxt[ring] = (consumer_r[ring] + 1'b1) & index_mask(ring_size_r[ring]);
      end

      if (wr_en && config_open && wr_addr == REG_HIGH_BASE_LO + ring_offset) begin
        ring_base_nxt[ring][31:BASE_LSB] = wr_word[31:BASE_LSB];
      end

      if (wr_en && config_open && wr_addr == REG_HIGH_BASE_HI + ring_offset) begin
        ring_base_nxt[ring][ADDR_W-1:32] = wr_word[ADDR_HI_W-1:0];
      end

      if (wr_en && wr_any_byte && config_open && wr_addr == REG_HIGH_SIZE + ring_offset &&
          wr_word[SIZE_W-1:0] >= SIZE_W'(RING_SIZE_MIN) && wr_word[SIZE_W-1:0] <= SIZE_W'(RING_SIZE_MAX)) begin
        ring_size_nxt[ring] = wr_word[SIZE_W-1:0];
        producer_nxt[ring]  = '0;
        consumer_nxt[ring]  = '0;
      end

      if (wr_en && wr_addr == REG_HIGH_PRODUCER + ring_offset && (wr_word[RING_IDX_W-1:0] & ~index_mask(
              ring_size_r[ring]
          )) == '0) begin
        producer_nxt[ring] = wr_word[RING_IDX_W-1:0];
      end
    end
  end

  // COUNTERS
  always_comb begin
    logic [ERR_COUNTERS-1:0] err_event;
    logic [ ERR_COUNT_W-1:0] count;

    err_event = irq_set[ERR_FIRST_CAUSE+:ERR_COUNTERS];
    for (int counter = 0; counter < ERR_COUNTERS; counter++) begin
      count = err_count_r[counter];
      if (wr_en && wr_any_byte && wr_addr == REG_ERR_COUNT_FETCH + REG_ADDR_W'(4 * counter)) begin
        count = '0;
      end
      if (err_event[counter] && count != '1) begin
        count = count + 1'b1;
      end
      err_count_nxt[counter] = count;
    end

    dropped_nxt = dropped_r;
    if (wr_en && wr_any_byte && wr_addr == REG_DROPPED_BEATS) begin
      dropped_nxt = '0;
    end
    if (i_llr_drop && dropped_nxt != '1) begin
      dropped_nxt = dropped_nxt + 1'b1;
    end

    attempt_max_nxt = attempt_max_r;
    if (wr_en && wr_any_byte && wr_addr == REG_ATTEMPT_CYCLES_MAX) begin
      attempt_max_nxt = '0;
    end
    if (i_attempt_end && i_attempt_cycles > attempt_max_nxt) begin
      attempt_max_nxt = i_attempt_cycles;
    end
  end

  // SLOT TICK TIMERS
  // A tick in the cycle a bank completes or a wait starts is not counted.
  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      bank_timer_nxt[bank]  = bank_timer_r[bank];
      bank_expire_nxt[bank] = 1'b0;
      if (i_bank_done[bank]) begin
        bank_timer_nxt[bank] = deadline_ticks_r;
      end else if (i_bank_fill[bank]) begin
        bank_timer_nxt[bank] = '0;
      end else if (i_slot_tick && bank_timer_r[bank] != '0) begin
        bank_timer_nxt[bank]  = bank_timer_r[bank] - 1'b1;
        bank_expire_nxt[bank] = bank_timer_r[bank] == TICKS_W'(1);
      end
    end

    wait_timer_nxt  = wait_timer_r;
    wait_expire_nxt = 1'b0;
    if (i_wait_start) begin
      wait_timer_nxt = wait_ticks_r;
    end else if (i_wait_stop) begin
      wait_timer_nxt = '0;
    end else if (i_slot_tick && wait_timer_r != '0) begin
      wait_timer_nxt  = wait_timer_r - 1'b1;
      wait_expire_nxt = wait_timer_r == TICKS_W'(1);
    end
  end

  // REGISTER UPDATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_r          <= 1'b0;
      aborting_r        <= 1'b0;
      abort_pulse_r     <= 1'b0;
      irq_status_r      <= '0;
      irq_enable_r      <= '0;
      tick_count_r      <= '0;
      deadline_ticks_r  <= DEADLINE_TICKS_RESET;
      wait_ticks_r      <= WAIT_TICKS_RESET;
      metric_thr_r      <= METRIC_THR_RESET;
      erase_thr_r       <= ERASE_THR_RESET;
      norm_target_r     <= NORM_TARGET_RESET;
      shadow_margin_r   <= SHADOW_MARGIN_RESET;
      ring_base_r       <= '0;
      ring_size_r       <= {RINGS{RING_SIZE_RESET}};
      producer_r        <= '0;
      consumer_r        <= '0;
      fetch_err_ring_r  <= 1'b0;
      fetch_err_index_r <= '0;
      fetch_err_addr_r  <= '0;
      result_err_addr_r <= '0;
      attempt_last_r    <= '0;
      attempt_max_r     <= '0;
      job_last_r        <= '0;
      dropped_r         <= '0;
      err_count_r       <= '0;
      bank_timer_r      <= '0;
      bank_expire_r     <= '0;
      wait_timer_r      <= '0;
      wait_expire_r     <= 1'b0;
    end else begin
      enable_r         <= enable_nxt;
      aborting_r       <= aborting_nxt;
      abort_pulse_r    <= abort_start;
      irq_status_r     <= irq_status_nxt;
      irq_enable_r     <= irq_enable_nxt;
      tick_count_r     <= tick_count_r + TICK_COUNT_W'(i_slot_tick);
      deadline_ticks_r <= deadline_ticks_nxt;
      wait_ticks_r     <= wait_ticks_nxt;
      metric_thr_r     <= metric_thr_nxt;
      erase_thr_r      <= erase_thr_nxt;
      norm_target_r    <= norm_target_nxt;
      shadow_margin_r  <= shadow_margin_nxt;
      ring_base_r      <= ring_base_nxt;
      ring_size_r      <= ring_size_nxt;
      producer_r       <= producer_nxt;
      consumer_r       <= consumer_nxt;
      attempt_max_r    <= attempt_max_nxt;
      dropped_r        <= dropped_nxt;
      err_count_r      <= err_count_nxt;
      bank_timer_r     <= bank_timer_nxt;
      bank_expire_r    <= bank_expire_nxt;
      wait_timer_r     <= wait_timer_nxt;
      wait_expire_r    <= wait_expire_nxt;
      if (i_fetch_error) begin
        fetch_err_ring_r  <= i_fetch_error_ring;
        fetch_err_index_r <= i_fetch_error_index;
        fetch_err_addr_r  <= i_fetch_error_addr;
      end
      if (i_job_retire && i_job_result_error) begin
        result_err_addr_r <= i_job_result_error_addr;
      end
      if (i_job_retire) begin
        job_last_r <= i_job_cycles;
      end
      if (i_attempt_end) begin
        attempt_last_r <= i_attempt_cycles;
      end
    end
  end

  // SIDE OUTPUTS
  assign o_enable = enable_r;
  assign o_abort = abort_pulse_r;
  assign o_metric_thr = metric_thr_r;
  assign o_erase_thr = erase_thr_r;
  assign o_norm_target = norm_target_r;
  assign o_shadow_margin = shadow_margin_r;
  assign o_bank_expire = bank_expire_r;
  assign o_wait_expire = wait_expire_r;
  assign o_irq = rst_n && |(irq_status_r & irq_enable_r);

  always_comb begin
    for (int ring = 0; ring < RINGS; ring++) begin
      o_ring_base[ring]     = {ring_base_r[ring], BASE_LSB'(0)};
      o_ring_size[ring]     = ring_size_r[ring];
      o_ring_producer[ring] = producer_r[ring];
      o_ring_consumer[ring] = consumer_r[ring];
    end
  end

  // READ MULTIPLEXER
  logic [REG_DATA_W-1:0] rd_word;
  logic [REG_ADDR_W-1:0] rd_addr;

  assign rd_addr = {s_axil_araddr[REG_ADDR_W-1:2], 2'b00};

  function automatic logic [REG_DATA_W-1:0] bank_word(input bank_state_e state, input logic [SLOT_W-1:0] slot,
                                                      input logic in_use, input logic [TICKS_W-1:0] ticks,
                                                      input logic [BANK_CCES_W-1:0] cces);
    logic [REG_DATA_W-1:0] word;
    word = '0;
    word[BANK_SLOT_LSB+:BANK_SLOT_W] = slot;
    word[BANK_STATE_LSB+:BANK_STATE_W] = state;
    word[BANK_IN_USE_BIT] = in_use;
    word[BANK_TICKS_LSB+:BANK_TICKS_W] = (state == BANK_READY) ? ticks : '0;
    word[BANK_CCES_LSB+:BANK_CCES_W] = cces;
    return word;
  endfunction

  always_comb begin
    logic [REG_DATA_W-1:0] status_word;
    logic [REG_DATA_W-1:0] fetch_info_word;

    status_word = '0;
    status_word[STATUS_BUSY_BIT] = i_busy;
    status_word[STATUS_ABORTING_BIT] = aborting_r;
    status_word[STATUS_RUNNING_BIT] = i_running;
    status_word[STATUS_WAITING_BIT] = i_waiting;
    status_word[STATUS_UCI_ACTIVE_BIT] = i_uci_active;
    status_word[STATUS_LLR_ACTIVE_BIT] = i_llr_active;

    fetch_info_word = '0;
    fetch_info_word[FETCH_ERR_INDEX_LSB+:FETCH_ERR_INDEX_W] = fetch_err_index_r;
    fetch_info_word[FETCH_ERR_RING_BIT] = fetch_err_ring_r;

    rd_word = '0;
    case (rd_addr)
      REG_ID: rd_word = ID_VALUE;
      REG_VERSION: rd_word = VERSION_VALUE;
      REG_CTRL: rd_word[CTRL_ENABLE_BIT] = enable_r;
      REG_STATUS: rd_word = status_word;
      REG_IRQ_STATUS: rd_word = REG_DATA_W'(irq_status_r);
      REG_IRQ_ENABLE: rd_word = REG_DATA_W'(irq_enable_r);
      REG_SLOT_TICK_COUNT: rd_word = tick_count_r;
      REG_DEADLINE_TICKS: rd_word = REG_DATA_W'(deadline_ticks_r);
      REG_WAIT_TICKS: rd_word = REG_DATA_W'(wait_ticks_r);
      REG_METRIC_THR: rd_word = REG_DATA_W'(metric_thr_r);
      REG_ERASE_THR: rd_word = REG_DATA_W'(erase_thr_r);
      REG_NORM_TARGET: rd_word = REG_DATA_W'(norm_target_r);
      REG_SHADOW_MARGIN: rd_word = REG_DATA_W'(shadow_margin_r);
      REG_HIGH_BASE_LO: rd_word = {ring_base_r[RING_HIGH][31:BASE_LSB], BASE_LSB'(0)};
      REG_HIGH_BASE_HI: rd_word = REG_DATA_W'(ring_base_r[RING_HIGH][ADDR_W-1:32]);
      REG_HIGH_SIZE: rd_word = REG_DATA_W'(ring_size_r[RING_HIGH]);
      REG_HIGH_PRODUCER: rd_word = REG_DATA_W'(producer_r[RING_HIGH]);
      REG_HIGH_CONSUMER: rd_word = REG_DATA_W'(consumer_r[RING_HIGH]);
      REG_LOW_BASE_LO: rd_word = {ring_base_r[RING_LOW][31:BASE_LSB], BASE_LSB'(0)};
      REG_LOW_BASE_HI: rd_word = REG_DATA_W'(ring_base_r[RING_LOW][ADDR_W-1:32]);
      REG_LOW_SIZE: rd_word = REG_DATA_W'(ring_size_r[RING_LOW]);
      REG_LOW_PRODUCER: rd_word = REG_DATA_W'(producer_r[RING_LOW]);
      REG_LOW_CONSUMER: rd_word = REG_DATA_W'(consumer_r[RING_LOW]);
      REG_BANK0_STATUS:
      rd_word = bank_word(i_bank_state[0], i_bank_slot[0], i_bank_in_use[0], bank_timer_r[0], i_bank_cces[0]);
      REG_BANK1_STATUS:
      rd_word = bank_word(i_bank_state[1], i_bank_slot[1], i_bank_in_use[1], bank_timer_r[1], i_bank_cces[1]);
      REG_FETCH_ERR_INFO: rd_word = fetch_info_word;
      REG_FETCH_ERR_ADDR_LO: rd_word = fetch_err_addr_r[31:0];
      REG_FETCH_ERR_ADDR_HI: rd_word = REG_DATA_W'(fetch_err_addr_r[ADDR_W-1:32]);
      REG_RESULT_ERR_ADDR_LO: rd_word = result_err_addr_r[31:0];
      REG_RESULT_ERR_ADDR_HI: rd_word = REG_DATA_W'(result_err_addr_r[ADDR_W-1:32]);
      REG_ATTEMPT_CYCLES_LAST: rd_word = REG_DATA_W'(attempt_last_r);
      REG_ATTEMPT_CYCLES_MAX: rd_word = REG_DATA_W'(attempt_max_r);
      REG_JOB_CYCLES_LAST: rd_word = job_last_r;
      REG_DROPPED_BEATS: rd_word = dropped_r;
      REG_ERR_COUNT_FETCH: rd_word = REG_DATA_W'(err_count_r[0]);
      REG_ERR_COUNT_AXI: rd_word = REG_DATA_W'(err_count_r[1]);
      REG_ERR_COUNT_RESULT: rd_word = REG_DATA_W'(err_count_r[2]);
      REG_ERR_COUNT_OVERFLOW: rd_word = REG_DATA_W'(err_count_r[3]);
      REG_ERR_COUNT_WATCHDOG: rd_word = REG_DATA_W'(err_count_r[4]);
      REG_ERR_COUNT_MALFORMED: rd_word = REG_DATA_W'(err_count_r[5]);
      REG_ERR_COUNT_STALE_SLOT: rd_word = REG_DATA_W'(err_count_r[6]);
      REG_ERR_COUNT_DEADLINE: rd_word = REG_DATA_W'(err_count_r[7]);
      default: rd_word = '0;
    endcase
  end

  // AXI4-LITE READ CHANNEL
  logic                  r_valid_r;
  logic [REG_DATA_W-1:0] r_data_r;

  assign s_axil_arready = rst_n && !r_valid_r;
  assign s_axil_rvalid  = rst_n && r_valid_r;
  assign s_axil_rdata   = r_data_r;
  assign s_axil_rresp   = RESP_OKAY;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_valid_r <= 1'b0;
      r_data_r  <= '0;
    end else if (s_axil_arvalid && s_axil_arready) begin
      r_valid_r <= 1'b1;
      r_data_r  <= rd_word;
    end else if (s_axil_rvalid && s_axil_rready) begin
      r_valid_r <= 1'b0;
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{s_axil_awprot, s_axil_arprot, aw_addr_r[1:0], s_axil_araddr[1:0]};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_bvalid_hold :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));

  a_rvalid_hold :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));

  a_awvalid_hold :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ));

  a_wvalid_hold :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      s_axil_wdata
  ) && $stable(
      s_axil_wstrb
  ));

  a_arvalid_hold :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ));

  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !(s_axil_awready || s_axil_wready || s_axil_arready || s_axil_bvalid ||
                                               s_axil_rvalid || o_irq));

  a_one_write_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) b_valid_r |-> !aw_held_r && !w_held_r);

  a_abort_pulse_once :
  assert property (@(posedge clk) disable iff (!rst_n) o_abort |-> aborting_r);

  a_config_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) deadline_ticks_r != '0 && wait_ticks_r != '0 &&
                   norm_target_r != '0);
`endif

endmodule
