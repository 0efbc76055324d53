// Result record writer: header, attempt records and hits as AXI4 write bursts, then the job's retire events.
module kal_jobq_wr
  import kal_pkg::*;
  import kal_jobq_pkg::*;
  import kal_regs_pkg::RINGS;
  import kal_regs_pkg::RING_IDX_W;
  import kal_regs_pkg::JOB_CYCLES_W;
(
    input logic clk,
    input logic rst_n,

    input  logic          i_entry_valid,
    input  result_entry_t i_entry,
    output logic          o_entry_ready,
    output logic          o_busy,
    output logic          o_rec_busy,

    output logic [   ATT_IDX_W-1:0] o_rec_idx,
    input  logic [ATT_RECORD_W-1:0] i_rec,
    output logic [   ATT_IDX_W-1:0] o_hit_idx,
    input  logic [ HIT_ENTRY_W-1:0] i_hit,

    output logic                           o_job_retire,
    output logic                           o_job_ring,
    output job_status_e                    o_job_status,
    output logic                           o_job_deadline,
    output logic        [JOB_CYCLES_W-1:0] o_job_cycles,
    output logic                           o_job_result_error,
    output logic        [  AXI_ADDR_W-1:0] o_job_result_error_addr,
    output logic                           o_fetch_error,
    output logic                           o_fetch_error_ring,
    output logic        [  RING_IDX_W-1:0] o_fetch_error_index,
    output logic        [  AXI_ADDR_W-1:0] o_fetch_error_addr,
    output logic        [       RINGS-1:0] o_consumer_step,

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
    output logic                  m_axi_bready
);

  localparam int unsigned FIFO_DEPTH = 4;
  localparam int unsigned FIFO_PTR_W = 2;
  localparam int unsigned FIFO_W = AXI_DATA_W + 1;

  typedef enum logic [1:0] {
    REGION_HEADER = 2'd0,
    REGION_RECORD = 2'd1,
    REGION_HIT    = 2'd2
  } region_e;

  // ENTRY
  result_entry_t                      entry_r;
  logic                               busy_r;
  logic                               accept;
  logic                               finish;
  logic          [RESULT_BEATS_W-1:0] total_beats;
  logic          [RESULT_BEATS_W-1:0] record_end_r;  // first beat past the attempt records

  assign o_entry_ready = rst_n && !busy_r;
  assign accept = i_entry_valid && o_entry_ready;
  assign total_beats = RESULT_BEATS_W'(HEADER_BEATS) + RESULT_BEATS_W'(RECORD_BEATS) * RESULT_BEATS_W'(i_entry.attempts) +
      RESULT_BEATS_W'(HIT_BEATS) * RESULT_BEATS_W'(i_entry.hits);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_r       <= 1'b0;
      entry_r      <= '0;
      record_end_r <= '0;
    end else if (accept) begin
      busy_r <= 1'b1;
      entry_r <= i_entry;
      record_end_r <= RESULT_BEATS_W'(HEADER_BEATS) + RESULT_BEATS_W'(RECORD_BEATS) * RESULT_BEATS_W'(i_entry.attempts);
    end else if (finish) begin
      busy_r <= 1'b0;
    end
  end

  assign o_busy = busy_r;

  // WRITE ADDRESS
  logic [   BEAT_ADDR_W-1:0] aw_addr_r;
  logic [RESULT_BEATS_W-1:0] aw_left_r;
  logic [       BURST_W-1:0] aw_beats;
  logic                      aw_fire;
  logic                      is_result;

  assign is_result = i_entry.kind == ENTRY_RESULT;
  assign aw_beats  = burst_beats(aw_addr_r[PAGE_LSB-BEAT_LSB-1:0], aw_left_r);
  assign aw_fire   = m_axi_awvalid && m_axi_awready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_addr_r <= '0;
      aw_left_r <= '0;
    end else if (accept) begin
      aw_addr_r <= i_entry.result_addr;
      aw_left_r <= is_result ? total_beats : '0;
    end else if (aw_fire) begin
      aw_addr_r <= aw_addr_r + BEAT_ADDR_W'(aw_beats);
      aw_left_r <= aw_left_r - RESULT_BEATS_W'(aw_beats);
    end
  end

  assign m_axi_awid    = '0;
  assign m_axi_awaddr  = {aw_addr_r, BEAT_LSB'(0)};
  assign m_axi_awlen   = AXI_LEN_W'(aw_beats - 1'b1);
  assign m_axi_awsize  = AXI_SIZE_8;
  assign m_axi_awburst = AXI_BURST_INCR;
  assign m_axi_awlock  = 1'b0;
  assign m_axi_awcache = AXI_CACHE_VALUE;
  assign m_axi_awprot  = AXI_PROT_VALUE;
  assign m_axi_awqos   = '0;
  assign m_axi_awvalid = rst_n && aw_left_r != '0;

  // BEAT ISSUE
  // Record and hit reads return one cycle late, so beats go through one stage into a small FIFO that absorbs
  // wready stalls without a combinational path from wready to the kal_srch read ports.
  logic    [RESULT_BEATS_W-1:0] issue_beat_r;
  logic    [RESULT_BEATS_W-1:0] issue_left_r;
  logic    [   BEAT_ADDR_W-1:0] w_addr_r;
  logic    [       BURST_W-1:0] burst_left_r;
  logic    [      FIFO_PTR_W:0] fifo_count_r;
  logic                         stage_valid_r;
  region_e                      stage_region_r;
  logic    [               1:0] stage_part_r;
  logic                         stage_last_r;
  logic                         issue;
  region_e                      issue_region;
  logic    [               1:0] issue_part;
  logic    [RESULT_BEATS_W-1:0] record_offset;
  logic    [RESULT_BEATS_W-1:0] hit_offset;
  logic    [       BURST_W-1:0] burst_now;

  assign issue = busy_r && issue_left_r != '0 &&
      (fifo_count_r + (FIFO_PTR_W + 1)'(stage_valid_r)) < (FIFO_PTR_W + 1)'(FIFO_DEPTH - 1);
  assign record_offset = issue_beat_r - RESULT_BEATS_W'(HEADER_BEATS);
  assign hit_offset = issue_beat_r - record_end_r;
  assign burst_now = (burst_left_r == '0) ? burst_beats(w_addr_r[PAGE_LSB-BEAT_LSB-1:0], issue_left_r) : burst_left_r;

  always_comb begin
    if (issue_beat_r < RESULT_BEATS_W'(HEADER_BEATS)) begin
      issue_region = REGION_HEADER;
      issue_part   = issue_beat_r[1:0];
    end else if (issue_beat_r < record_end_r) begin
      issue_region = REGION_RECORD;
      issue_part   = {1'b0, record_offset[0]};
    end else begin
      issue_region = REGION_HIT;
      issue_part   = hit_offset[1:0];
    end
  end

  assign o_rec_idx = ATT_IDX_W'(record_offset >> 1);
  assign o_hit_idx = ATT_IDX_W'(hit_offset >> 2);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_beat_r   <= '0;
      issue_left_r   <= '0;
      w_addr_r       <= '0;
      burst_left_r   <= '0;
      stage_valid_r  <= 1'b0;
      stage_region_r <= REGION_HEADER;
      stage_part_r   <= '0;
      stage_last_r   <= 1'b0;
    end else begin
      stage_valid_r <= issue;
      if (accept) begin
        issue_beat_r <= '0;
        issue_left_r <= is_result ? total_beats : '0;
        w_addr_r     <= i_entry.result_addr;
        burst_left_r <= '0;
      end else if (issue) begin
        issue_beat_r   <= issue_beat_r + 1'b1;
        issue_left_r   <= issue_left_r - 1'b1;
        w_addr_r       <= w_addr_r + 1'b1;
        burst_left_r   <= burst_now - 1'b1;
        stage_region_r <= issue_region;
        stage_part_r   <= issue_part;
        stage_last_r   <= burst_now == BURST_W'(1);
      end
    end
  end

  // BEAT DATA
  logic [AXI_DATA_W-1:0] header_word;
  logic [AXI_DATA_W-1:0] stage_data;

  always_comb begin
    case (stage_part_r)
      2'd0:
      header_word = {8'(entry_r.hits), 8'(entry_r.attempts), 4'd0, entry_r.mode, 5'd0, entry_r.status, entry_r.tag};
      2'd1: begin
        for (int s = 0; s < 8; s++) header_word[8*s+:8] = 8'(entry_r.counts[s]);
      end
      2'd2: header_word = {entry_r.cycles, 8'd0, 8'(entry_r.counts[10]), 8'(entry_r.counts[9]), 8'(entry_r.counts[8])};
      default: header_word = {16'(entry_r.k), 8'd0, 8'(entry_r.blocks), 16'(entry_r.n), 16'(entry_r.e)};
    endcase

    case (stage_region_r)
      REGION_HEADER: stage_data = header_word;
      REGION_RECORD: begin
        if (entry_r.from_srch) begin
          stage_data = i_rec[AXI_DATA_W*stage_part_r[0]+:AXI_DATA_W];
        end else begin
          stage_data = stage_part_r[0] ? '0 : AXI_DATA_W'(ATT_SKIPPED);
        end
      end
      default: stage_data = i_hit[AXI_DATA_W*stage_part_r+:AXI_DATA_W];
    endcase
  end

  // WRITE DATA FIFO
  logic [FIFO_DEPTH-1:0]             fifo_wr_en;
  logic [FIFO_DEPTH-1:0][FIFO_W-1:0] fifo_wr_data;
  logic [FIFO_DEPTH-1:0][FIFO_W-1:0] fifo_words;
  logic [FIFO_PTR_W-1:0]             fifo_wr_ptr_r;
  logic [FIFO_PTR_W-1:0]             fifo_rd_ptr_r;
  logic [    FIFO_W-1:0]             fifo_head;
  logic                              w_fire;

  always_comb begin
    for (int w = 0; w < FIFO_DEPTH; w++) begin
      fifo_wr_en[w]   = stage_valid_r && fifo_wr_ptr_r == FIFO_PTR_W'(w);
      fifo_wr_data[w] = {stage_last_r, stage_data};
    end
  end

  kal_regarray #(
      .WIDTH(FIFO_W),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .i_wr_en  (fifo_wr_en),
      .i_wr_data(fifo_wr_data),
      .i_rd_addr(fifo_rd_ptr_r),
      .o_rd_data(fifo_head),
      .o_words  (fifo_words)
  );

  assign w_fire = m_axi_wvalid && m_axi_wready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fifo_wr_ptr_r <= '0;
      fifo_rd_ptr_r <= '0;
      fifo_count_r  <= '0;
    end else begin
      if (stage_valid_r) fifo_wr_ptr_r <= fifo_wr_ptr_r + 1'b1;
      if (w_fire) fifo_rd_ptr_r <= fifo_rd_ptr_r + 1'b1;
      fifo_count_r <= fifo_count_r + (FIFO_PTR_W + 1)'(stage_valid_r) - (FIFO_PTR_W + 1)'(w_fire);
    end
  end

  assign m_axi_wvalid = rst_n && fifo_count_r != '0;
  assign m_axi_wdata  = fifo_head[AXI_DATA_W-1:0];
  assign m_axi_wlast  = fifo_head[AXI_DATA_W];
  assign m_axi_wstrb  = '1;

  assign o_rec_busy   = busy_r && entry_r.from_srch && (issue_left_r != '0 || stage_valid_r);

  // WRITE RESPONSES
  // Responses return in burst order, so a third copy of the burst split names the failing burst.
  logic [   BEAT_ADDR_W-1:0] b_addr_r;
  logic [RESULT_BEATS_W-1:0] b_left_r;
  logic                      error_r;
  logic [    AXI_ADDR_W-1:0] error_addr_r;
  logic [       BURST_W-1:0] b_beats;
  logic                      b_fire;

  assign b_beats = burst_beats(b_addr_r[PAGE_LSB-BEAT_LSB-1:0], b_left_r);
  assign m_axi_bready = rst_n && b_left_r != '0;
  assign b_fire = m_axi_bvalid && m_axi_bready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_addr_r     <= '0;
      b_left_r     <= '0;
      error_r      <= 1'b0;
      error_addr_r <= '0;
    end else if (accept) begin
      b_addr_r     <= i_entry.result_addr;
      b_left_r     <= is_result ? total_beats : '0;
      error_r      <= 1'b0;
      error_addr_r <= '0;
    end else if (b_fire) begin
      b_addr_r <= b_addr_r + BEAT_ADDR_W'(b_beats);
      b_left_r <= b_left_r - RESULT_BEATS_W'(b_beats);
      if (m_axi_bresp[1] && !error_r) begin
        error_r      <= 1'b1;
        error_addr_r <= {b_addr_r, BEAT_LSB'(0)};
      end
    end
  end

  // RETIRE
  logic retire_result;
  logic retire_fetch_error;

  assign retire_result           = busy_r && entry_r.kind == ENTRY_RESULT && b_left_r == '0;
  assign retire_fetch_error      = busy_r && entry_r.kind == ENTRY_FETCH_ERROR;
  assign finish                  = retire_result || retire_fetch_error;

  assign o_job_retire            = retire_result;
  assign o_job_ring              = entry_r.ring;
  assign o_job_status            = job_status_e'(entry_r.status);
  assign o_job_deadline          = entry_r.deadline;
  assign o_job_cycles            = entry_r.cycles;
  assign o_job_result_error      = error_r;
  assign o_job_result_error_addr = error_addr_r;
  assign o_fetch_error           = retire_fetch_error;
  assign o_fetch_error_ring      = entry_r.ring;
  assign o_fetch_error_index     = entry_r.index;
  assign o_fetch_error_addr      = entry_r.desc_addr;

  always_comb begin
    o_consumer_step = '0;
    o_consumer_step[entry_r.ring] = finish;
  end

  logic unused_signals;
  assign unused_signals = ^{m_axi_bid, m_axi_bresp[0], fifo_words, entry_r.result_addr};

  // ASSERTIONS
`ifndef SYNTHESIS
  // W beats of each burst against its awlen. Either channel may run ahead, so the lengths of both are kept per
  // burst of the record. A record has at most 20 bursts, and the writer takes the next job only after the last
  // response, so the burst numbers restart at each job.
  localparam int unsigned CHECK_BURSTS = 32;
  localparam int unsigned CHECK_IDX_W = 5;

  logic [CHECK_BURSTS-1:0][AXI_LEN_W-1:0] check_awlen_r;
  logic [CHECK_BURSTS-1:0][AXI_LEN_W-1:0] check_wlen_r;
  logic [ CHECK_IDX_W-1:0]                check_aw_count_r;
  logic [ CHECK_IDX_W-1:0]                check_w_count_r;
  logic [   AXI_LEN_W-1:0]                check_w_beats_r;  // beats of the open W burst before this cycle
  logic                                   check_len_known;
  logic [   AXI_LEN_W-1:0]                check_len;

  always_ff @(posedge clk) begin
    if (!rst_n || accept) begin
      check_aw_count_r <= '0;
      check_w_count_r  <= '0;
      check_w_beats_r  <= '0;
    end else begin
      if (aw_fire) begin
        check_awlen_r[check_aw_count_r] <= m_axi_awlen;
        check_aw_count_r                <= check_aw_count_r + 1'b1;
      end
      if (w_fire && m_axi_wlast) begin
        check_wlen_r[check_w_count_r] <= check_w_beats_r;
        check_w_count_r               <= check_w_count_r + 1'b1;
        check_w_beats_r               <= '0;
      end else if (w_fire) begin
        check_w_beats_r <= check_w_beats_r + 1'b1;
      end
    end
  end

  assign check_len_known = check_w_count_r < check_aw_count_r || (aw_fire && check_w_count_r == check_aw_count_r);
  assign check_len = check_w_count_r < check_aw_count_r ? check_awlen_r[check_w_count_r] : m_axi_awlen;

  a_w_burst_len :
  assert property (@(posedge clk) disable iff (!rst_n) w_fire && check_len_known |->
      m_axi_wlast == (check_w_beats_r == check_len));

  a_w_burst_open :
  assert property (@(posedge clk) disable iff (!rst_n) aw_fire && check_aw_count_r == check_w_count_r |->
      check_w_beats_r <= m_axi_awlen);

  a_aw_burst_len :
  assert property (@(posedge clk) disable iff (!rst_n) aw_fire && check_aw_count_r < check_w_count_r |->
      m_axi_awlen == check_wlen_r[check_aw_count_r]);

  a_burst_count :
  assert property (@(posedge clk) disable iff (!rst_n) check_aw_count_r < CHECK_IDX_W'(CHECK_BURSTS - 1) &&
      check_w_count_r < CHECK_IDX_W'(CHECK_BURSTS - 1));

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

  a_aw_len :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> m_axi_awlen < AXI_LEN_W'(BURST_MAX));

  a_aw_page :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |->
      (13'(m_axi_awaddr[PAGE_LSB-1:0]) + ((13'(m_axi_awlen) + 13'd1) << BEAT_LSB)) <= 13'(1 << PAGE_LSB));

  a_fifo_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_count_r <= (FIFO_PTR_W + 1)'(FIFO_DEPTH));

  a_beats_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) busy_r |-> b_left_r >= issue_left_r);

  a_b_expected :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid |-> b_left_r != '0);

  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready);

  a_one_retire :
  assert property (@(posedge clk) disable iff (!rst_n) !(o_job_retire && o_fetch_error));
`endif

endmodule
