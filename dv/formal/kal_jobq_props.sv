// Whole-job properties of the job queue, bound into kal_jobq for simulation.
module kal_jobq_props
  import kal_pkg::*;
  import kal_jobq_pkg::*;
  import kal_regs_pkg::RINGS;
  import kal_regs_pkg::RING_HIGH;
  import kal_regs_pkg::RING_IDX_W;
#(
    parameter int unsigned READ_BOUND   = 20000,
    parameter int unsigned RECORD_BOUND = 20000,
    parameter int unsigned HEAD_BOUND   = 20000,
    parameter int unsigned ABORT_BOUND  = 20000
) (
    input logic clk,
    input logic rst_n,

    input logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic [ AXI_LEN_W-1:0] m_axi_awlen,
    input logic                  m_axi_awvalid,
    input logic                  m_axi_awready,
    input logic [AXI_DATA_W-1:0] m_axi_wdata,
    input logic                  m_axi_wvalid,
    input logic                  m_axi_wready,
    input logic                  m_axi_bvalid,
    input logic                  m_axi_bready,

    input logic                                   i_abort,
    input logic                                   o_abort_done,
    input logic                                   o_waiting,
    input logic [     RINGS-1:0][ AXI_ADDR_W-1:0] i_ring_base,
    input logic [     RINGS-1:0][RING_SIZE_W-1:0] i_ring_size,
    input logic [     RINGS-1:0][ RING_IDX_W-1:0] i_ring_producer,
    input logic [     RINGS-1:0][ RING_IDX_W-1:0] i_ring_consumer,
    input logic [     RINGS-1:0]                  o_consumer_step,
    input logic                                   o_job_retire,
    input logic                                   o_job_ring,
    input logic [           2:0]                  o_job_status,
    input logic                                   o_fetch_error,
    input logic                                   o_fetch_error_ring,
    input logic [RING_IDX_W-1:0]                  o_fetch_error_index,

    input logic                   read_start,
    input logic                   read_idle,
    input logic                   record_start,       // the writer takes a job
    input logic                   record_busy,
    input logic                   record_ring,        // ring of the writer's job
    input logic                   offer_ring,         // ring of the job offered to the writer
    input logic                   low_final,          // the low-ring slot job is final
    input logic                   desc_start,         // descriptor read starts
    input logic                   desc_ring,
    input logic [BEAT_ADDR_W-1:0] desc_addr,
    input logic [ RING_IDX_W-1:0] entry_index,        // job held by the result writer
    input logic [BEAT_ADDR_W-1:0] entry_result_addr,
    input logic [           31:0] entry_tag,
    input logic [ RING_IDX_W-1:0] slot_index          // job in the high-ring slot
);

  localparam int unsigned HELD_W = 3;
  localparam int unsigned BEATS_W = RESULT_BEATS_W + 1;
  localparam int unsigned TIME_W = 16;

  logic aw_fire;
  logic w_fire;
  logic b_fire;

  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign w_fire  = m_axi_wvalid && m_axi_wready;
  assign b_fire  = m_axi_bvalid && m_axi_bready;

  // JOBS HELD PER RING
  logic [RINGS-1:0][RING_IDX_W-1:0] ring_mask;
  logic [RINGS-1:0][RING_IDX_W-1:0] pending;
  logic [RINGS-1:0][    HELD_W-1:0] held_r;
  logic [RINGS-1:0][AXI_ADDR_W-1:0] expected_addr;

  always_comb begin
    for (int ring = 0; ring < RINGS; ring++) begin
      ring_mask[ring] = RING_IDX_W'(((RING_IDX_W + 1)'(1) << i_ring_size[ring]) - 1'b1);
      pending[ring] = (i_ring_producer[ring] - i_ring_consumer[ring]) & ring_mask[ring];
      expected_addr[ring] = i_ring_base[ring] +
          (AXI_ADDR_W'(RING_IDX_W'((i_ring_consumer[ring] + RING_IDX_W'(held_r[ring])) & ring_mask[ring])) << DESC_LSB);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_r <= '0;
    end else begin
      for (int ring = 0; ring < RINGS; ring++) begin
        held_r[ring] <= held_r[ring] + HELD_W'(desc_start && desc_ring == 1'(ring)) - HELD_W'(o_consumer_step[ring]);
      end
    end
  end

  // RESULT RECORD OF THE WRITER'S JOB
  logic [   BEATS_W-1:0] rec_w_beats_r;
  logic [   BEATS_W-1:0] rec_aw_beats_r;
  logic [           2:0] rec_b_owed_r;
  logic [AXI_ADDR_W-1:0] rec_addr_r;
  logic [AXI_DATA_W-1:0] rec_header_r;
  logic [   BEATS_W-1:0] rec_beats;

  assign rec_beats = BEATS_W'(HEADER_BEATS) + BEATS_W'(RECORD_BEATS) * BEATS_W'(rec_header_r[55:48]) +
      BEATS_W'(HIT_BEATS) * BEATS_W'(rec_header_r[63:56]);

  always_ff @(posedge clk) begin
    if (!rst_n || o_job_retire || o_fetch_error) begin
      rec_w_beats_r  <= '0;
      rec_aw_beats_r <= '0;
      rec_b_owed_r   <= '0;
      rec_addr_r     <= '0;
      rec_header_r   <= '0;
    end else begin
      if (w_fire) rec_w_beats_r <= rec_w_beats_r + 1'b1;
      if (w_fire && rec_w_beats_r == '0) rec_header_r <= m_axi_wdata;
      if (aw_fire) rec_aw_beats_r <= rec_aw_beats_r + BEATS_W'(m_axi_awlen) + 1'b1;
      if (aw_fire && rec_aw_beats_r == '0) rec_addr_r <= m_axi_awaddr;
      rec_b_owed_r <= rec_b_owed_r + 3'(aw_fire) - 3'(b_fire);
    end
  end

  // ABORT OF A WAITING JOB
  logic                  abort_wait_r;
  logic [RING_IDX_W-1:0] abort_index_r;
  logic                  abort_retire;

  assign abort_retire = abort_wait_r && o_job_retire && o_job_ring == 1'(RING_HIGH) && entry_index == abort_index_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort_wait_r  <= 1'b0;
      abort_index_r <= '0;
    end else if (i_abort && o_waiting) begin
      abort_wait_r  <= 1'b1;
      abort_index_r <= slot_index;
    end else if (abort_retire) begin
      abort_wait_r <= 1'b0;
    end
  end

  // TIME AT THE HEAD
  logic [ RINGS-1:0][TIME_W-1:0] head_time_r;
  logic [TIME_W-1:0]             abort_time_r;
  logic [TIME_W-1:0]             read_time_r;
  logic [TIME_W-1:0]             record_time_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_time_r   <= '0;
      abort_time_r  <= '0;
      read_time_r   <= '0;
      record_time_r <= '0;
    end else begin
      if (read_start) read_time_r <= '0;
      else if (!read_idle && read_time_r != '1) read_time_r <= read_time_r + 1'b1;
      if (record_start) record_time_r <= '0;
      else if (record_busy && record_time_r != '1) record_time_r <= record_time_r + 1'b1;
      for (int ring = 0; ring < RINGS; ring++) begin
        if (held_r[ring] == '0 || o_consumer_step[ring]) head_time_r[ring] <= '0;
        else if (head_time_r[ring] != '1) head_time_r[ring] <= head_time_r[ring] + 1'b1;
      end
      if (!abort_wait_r) abort_time_r <= '0;
      else if (abort_time_r != '1) abort_time_r <= abort_time_r + 1'b1;
    end
  end

  // HIGH-RING RECORDS AHEAD OF A FINAL LOW-RING JOB
  // Counted from the first final cycle, with a high-ring record already in the writer at that time.
  logic       low_final_r;
  logic [1:0] high_ahead_r;
  logic [1:0] high_before;
  logic [1:0] high_ahead;

  assign high_before = low_final_r ? high_ahead_r : 2'(record_busy && record_ring == 1'(RING_HIGH));
  assign high_ahead  = high_before + 2'(record_start && offer_ring == 1'(RING_HIGH) && high_before != '1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      low_final_r  <= 1'b0;
      high_ahead_r <= '0;
    end else begin
      low_final_r  <= low_final;
      high_ahead_r <= high_ahead;
    end
  end

  // ASSERTIONS
  for (genvar ring = 0; ring < RINGS; ring++) begin : g_ring
    a_step_one_result :
    assert property (@(posedge clk) disable iff (!rst_n) o_consumer_step[ring] ==
                     ((o_job_retire && o_job_ring == 1'(ring)) || (o_fetch_error && o_fetch_error_ring == 1'(ring))));

    a_fetch_within_ring :
    assert property (@(posedge clk) disable iff (!rst_n)
                     RING_IDX_W'(held_r[ring]) <= pending[ring] && held_r[ring] <= HELD_W'(2));

    a_fetch_in_order :
    assert property (@(posedge clk) disable iff (!rst_n) desc_start && desc_ring == 1'(ring) |->
                     RING_IDX_W'(held_r[ring]) < pending[ring] && {desc_addr, BEAT_LSB'(0)} == expected_addr[ring]);

    a_head_progress :
    assert property (@(posedge clk) disable iff (!rst_n) head_time_r[ring] < TIME_W'(HEAD_BOUND));
  end

  a_low_writer_turn :
  assert property (@(posedge clk) disable iff (!rst_n) low_final |-> high_ahead <= 2'd1);

  a_one_report :
  assert property (@(posedge clk) disable iff (!rst_n) !(o_job_retire && o_fetch_error));

  a_retire_head_record :
  assert property (@(posedge clk) disable iff (!rst_n) o_job_retire |->
                   entry_index == i_ring_consumer[o_job_ring] && rec_header_r[31:0] == entry_tag &&
                   rec_header_r[34:32] == o_job_status && rec_w_beats_r == rec_beats &&
                   rec_aw_beats_r == rec_beats && rec_addr_r == {entry_result_addr, BEAT_LSB'(0)} &&
                   rec_b_owed_r == '0);

  a_fetch_error_record :
  assert property (@(posedge clk) disable iff (!rst_n) o_fetch_error |->
                   rec_w_beats_r == '0 && rec_aw_beats_r == '0 && !w_fire &&
                   o_fetch_error_index == i_ring_consumer[o_fetch_error_ring]);

  a_record_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n) aw_fire && rec_aw_beats_r != '0 |->
                   m_axi_awaddr == rec_addr_r + (AXI_ADDR_W'(rec_aw_beats_r) << BEAT_LSB));

  a_abort_ends_wait :
  assert property (@(posedge clk) disable iff (!rst_n) abort_wait_r |-> !o_waiting && !o_abort_done);

  a_abort_status :
  assert property (@(posedge clk) disable iff (!rst_n) abort_retire |-> o_job_status == 3'(JOB_ABORTED));

  a_read_progress :
  assert property (@(posedge clk) disable iff (!rst_n) !read_idle |-> read_time_r < TIME_W'(READ_BOUND));

  a_record_progress :
  assert property (@(posedge clk) disable iff (!rst_n) record_busy |-> record_time_r < TIME_W'(RECORD_BOUND));

  a_abort_progress :
  assert property (@(posedge clk) disable iff (!rst_n) abort_time_r < TIME_W'(ABORT_BOUND));

endmodule

bind kal_jobq kal_jobq_props u_kal_jobq_props (
    .clk                (clk),
    .rst_n              (rst_n),
    .m_axi_awaddr       (m_axi_awaddr),
    .m_axi_awlen        (m_axi_awlen),
    .m_axi_awvalid      (m_axi_awvalid),
    .m_axi_awready      (m_axi_awready),
    .m_axi_wdata        (m_axi_wdata),
    .m_axi_wvalid       (m_axi_wvalid),
    .m_axi_wready       (m_axi_wready),
    .m_axi_bvalid       (m_axi_bvalid),
    .m_axi_bready       (m_axi_bready),
    .i_abort            (i_abort),
    .o_abort_done       (o_abort_done),
    .o_waiting          (o_waiting),
    .i_ring_base        (i_ring_base),
    .i_ring_size        (i_ring_size),
    .i_ring_producer    (i_ring_producer),
    .i_ring_consumer    (i_ring_consumer),
    .o_consumer_step    (o_consumer_step),
    .o_job_retire       (o_job_retire),
    .o_job_ring         (o_job_ring),
    .o_job_status       (o_job_status),
    .o_fetch_error      (o_fetch_error),
    .o_fetch_error_ring (o_fetch_error_ring),
    .o_fetch_error_index(o_fetch_error_index),
    .read_start         (rd_start),
    .read_idle          (rd_idle),
    .record_start       (u_wr.accept),
    .record_busy        (u_wr.busy_r),
    .record_ring        (u_wr.entry_r.ring),
    .offer_ring         (wr_entry.ring),
    .low_final          (u_engine.low_r == SLOT_FINAL),
    .desc_start         (ring_fetch != '0),
    .desc_ring          (ring_fetch[RING_LOW]),
    .desc_addr          (rd_addr),
    .entry_index        (u_wr.entry_r.index),
    .entry_result_addr  (u_wr.entry_r.result_addr),
    .entry_tag          (u_wr.entry_r.tag),
    .slot_index         (u_engine.high_entry_r.index)
);
