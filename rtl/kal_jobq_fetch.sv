// Ring fetch indices and the buffers of descriptors, candidate lists and UCI payloads.
module kal_jobq_fetch
  import kal_pkg::*;
  import kal_jobq_pkg::*;
  import kal_regs_pkg::RINGS;
  import kal_regs_pkg::RING_IDX_W;
(
    input logic clk,
    input logic rst_n,

    input  logic [RINGS-1:0][ AXI_ADDR_W-1:0] i_ring_base,
    input  logic [RINGS-1:0][RING_SIZE_W-1:0] i_ring_size,
    input  logic [RINGS-1:0][ RING_IDX_W-1:0] i_ring_producer,
    input  logic [RINGS-1:0][ RING_IDX_W-1:0] i_ring_consumer,
    input  logic [RINGS-1:0]                  i_consumer_step,
    input  logic [RINGS-1:0]                  i_fetch,          // descriptor read starts
    output logic [RINGS-1:0]                  o_pending,        // the ring holds a descriptor not yet fetched
    output logic [RINGS-1:0][ RING_IDX_W-1:0] o_fetch_index,
    output logic [RINGS-1:0][ AXI_ADDR_W-1:0] o_fetch_addr,

    input logic                    i_beat_valid,
    input logic [READ_BEATS_W-1:0] i_beat_index,
    input logic [  AXI_DATA_W-1:0] i_beat_data,
    input logic                    i_desc_load,
    input logic                    i_cand_load,
    input logic                    i_pay_load,

    input  logic                          i_desc_ring,
    output logic        [           31:0] o_desc_tag,
    output logic        [            3:0] o_desc_mode,
    output logic        [BEAT_ADDR_W-1:0] o_desc_result_addr,
    output job_status_e                   o_desc_verdict,
    output decode_job_t                   o_desc_job,
    output logic        [     SLOT_W-1:0] o_desc_slot,
    output logic        [BEAT_ADDR_W-1:0] o_desc_cand_addr,
    output logic        [ATT_COUNT_W-1:0] o_desc_attempts,
    output logic        [BEAT_ADDR_W-1:0] o_desc_pay_addr,
    output logic        [  PAY_IDX_W-1:0] o_desc_pay_words,
    output logic        [    A_UCI_W-1:0] o_desc_uci_a,
    output logic        [        E_W-1:0] o_desc_uci_e,
    output logic                          o_desc_uci_two_blocks,
    output logic        [    A_UCI_W-1:0] o_desc_uci_k,
    output logic        [    LOG_N_W-1:0] o_desc_uci_log2_n,

    input  logic [   ATT_IDX_W-1:0] i_cand_idx,
    output logic [CAND_ENTRY_W-1:0] o_cand_entry,
    input  logic [   PAY_IDX_W-1:0] i_pay_idx,
    output logic [  AXI_DATA_W-1:0] o_pay_word
);

  localparam int unsigned HELD_W = 2;  // a ring has at most two jobs held: one in its slot, one being written

  // RING FETCH INDICES
  // The fetch index is the consumer index plus the jobs of the ring still held, so it restarts from CONSUMER
  // whenever the ring holds no job. Index and base are registered to keep the ring ports out of the address adder.
  // They lag a BASE or SIZE write by one cycle, which is safe because kal_regs takes those writes only while ENABLE
  // and BUSY are 0 and commits the next ENABLE write at least two cycles later.
  logic [RINGS-1:0][           HELD_W-1:0] held_r;
  logic [RINGS-1:0][       RING_IDX_W-1:0] ring_mask;
  logic [RINGS-1:0][       RING_IDX_W-1:0] index_held;
  logic [RINGS-1:0][       RING_IDX_W-1:0] index_fetched;
  logic [RINGS-1:0][       RING_IDX_W-1:0] fetch_index_r;
  logic [RINGS-1:0][AXI_ADDR_W-1:DESC_LSB] ring_base_r;

  always_comb begin
    for (int ring = 0; ring < RINGS; ring++) begin
      ring_mask[ring] = RING_IDX_W'(((RING_IDX_W + 1)'(1) << i_ring_size[ring]) - 1'b1);
      index_held[ring] = (i_ring_consumer[ring] + RING_IDX_W'(held_r[ring])) & ring_mask[ring];
      index_fetched[ring] = (i_ring_consumer[ring] + RING_IDX_W'(held_r[ring]) + 1'b1) & ring_mask[ring];
      o_pending[ring] = fetch_index_r[ring] != i_ring_producer[ring];
      o_fetch_addr[ring] = {ring_base_r[ring] + (AXI_ADDR_W - DESC_LSB)'(fetch_index_r[ring]), DESC_LSB'(0)};
    end
  end

  // A consumer step and the drop of held_r land in the same cycle, so only a fetch moves the index. Both sums are
  // ready before the fetch decision, which keeps the PRODUCER compare out of the adder.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_index_r <= '0;
      held_r        <= '0;
    end else begin
      for (int ring = 0; ring < RINGS; ring++) begin
        fetch_index_r[ring] <= i_fetch[ring] ? index_fetched[ring] : index_held[ring];
        held_r[ring]        <= held_r[ring] + HELD_W'(i_fetch[ring]) - HELD_W'(i_consumer_step[ring]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int ring = 0; ring < RINGS; ring++) begin
      ring_base_r[ring] <= i_ring_base[ring][AXI_ADDR_W-1:DESC_LSB];
    end
  end

  assign o_fetch_index = fetch_index_r;

  // DESCRIPTOR CAPTURE AND CHECKS
  logic [DESC_BEATS-1:0]                 desc_wr_en;
  logic [DESC_BEATS-1:0][AXI_DATA_W-1:0] desc_wr_data;
  logic [DESC_BEATS-1:0][AXI_DATA_W-1:0] desc_words;
  logic [AXI_DATA_W-1:0]                 desc_rd_unused;
  logic                                  desc_is_decode;

  always_comb begin
    for (int w = 0; w < DESC_BEATS; w++) begin
      desc_wr_en[w]   = i_desc_load && i_beat_valid && i_beat_index == READ_BEATS_W'(w);
      desc_wr_data[w] = i_beat_data;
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
      .i_desc          (desc_words),
      .i_ring          (i_desc_ring),
      .o_tag           (o_desc_tag),
      .o_mode          (o_desc_mode),
      .o_result_addr   (o_desc_result_addr),
      .o_verdict       (o_desc_verdict),
      .o_is_decode     (desc_is_decode),
      .o_job           (o_desc_job),
      .o_slot          (o_desc_slot),
      .o_cand_addr     (o_desc_cand_addr),
      .o_attempts      (o_desc_attempts),
      .o_pay_addr      (o_desc_pay_addr),
      .o_pay_words     (o_desc_pay_words),
      .o_uci_a         (o_desc_uci_a),
      .o_uci_e         (o_desc_uci_e),
      .o_uci_two_blocks(o_desc_uci_two_blocks),
      .o_uci_k         (o_desc_uci_k),
      .o_uci_log2_n    (o_desc_uci_log2_n)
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
      cand_wr_en[c]   = i_cand_load && i_beat_valid && i_beat_index == READ_BEATS_W'(c);
      cand_wr_data[c] = i_beat_data;
    end
    for (int w = 0; w < PAY_WORDS; w++) begin
      pay_wr_en[w]   = i_pay_load && i_beat_valid && i_beat_index == READ_BEATS_W'(w);
      pay_wr_data[w] = i_beat_data;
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
      .i_rd_addr(i_cand_idx),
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
      .i_rd_addr(i_pay_idx),
      .o_rd_data(pay_rd_data),
      .o_words  (pay_words_unused)
  );

  always_ff @(posedge clk) begin
    cand_entry_r <= cand_rd_data;
    pay_word_r   <= pay_rd_data;
  end

  assign o_cand_entry = cand_entry_r;
  assign o_pay_word   = pay_word_r;

  logic unused_signals;
  assign unused_signals = ^{desc_rd_unused, cand_words_unused, pay_words_unused, desc_is_decode};

  // ASSERTIONS
`ifndef SYNTHESIS
  // Every descriptor fetch is one job held until its consumer step
  logic [RINGS-1:0][31:0] fetched_r;
  logic [RINGS-1:0][31:0] stepped_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetched_r <= '0;
      stepped_r <= '0;
    end else begin
      for (int ring = 0; ring < RINGS; ring++) begin
        fetched_r[ring] <= fetched_r[ring] + 32'(i_fetch[ring]);
        stepped_r[ring] <= stepped_r[ring] + 32'(i_consumer_step[ring]);
      end
    end
  end

  for (genvar ring = 0; ring < RINGS; ring++) begin : g_ring_checks
    a_held_jobs :
    assert property (@(posedge clk) disable iff (!rst_n) fetched_r[ring] - stepped_r[ring] == 32'(held_r[ring]));

    a_held_bound :
    assert property (@(posedge clk) disable iff (!rst_n) held_r[ring] <= HELD_W'(2));
  end

`endif

endmodule
