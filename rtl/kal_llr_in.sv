// LLR stream ingest into two SRAM banks and normalized candidate read-out.
module kal_llr_in
  import kal_pkg::*;
  import kal_llr_pkg::*;
(
    input  logic                                                   clk,
    input  logic                                                   rst_n,
    input  logic                                                   s_axis_llr_tvalid,
    output logic                                                   s_axis_llr_tready,
    input  logic        [LLRS_PER_BEAT*PORT_LLR_W-1:0]             s_axis_llr_tdata,
    input  logic        [           LLRS_PER_BEAT-1:0]             s_axis_llr_tkeep,
    input  logic                                                   s_axis_llr_tlast,
    input  logic        [                  SLOT_W-1:0]             s_axis_llr_tuser,
    input  logic        [               CCE_SUM_W-1:0]             i_erase_thr,
    input  logic        [           NORM_TARGET_W-1:0]             i_norm_target,
    input  logic                                                   i_lock_req,
    input  logic        [                  SLOT_W-1:0]             i_lock_slot,
    output logic                                                   o_lock_valid,
    output logic                                                   o_lock_bank,
    output logic        [                     CCE_W:0]             o_lock_cces,
    output logic                                                   o_lock_stale,
    input  logic        [                   BANKS-1:0]             i_expire,
    input  logic                                                   i_rd_start,
    input  logic                                                   i_rd_bank,
    input  logic        [                   CCE_W-1:0]             i_rd_cce,
    input  logic        [                  NCCE_W-1:0]             i_rd_ncce,
    input  logic        [                     E_W-1:0]             i_rd_e,
    input  logic                                                   i_rd_abort,
    output logic                                                   o_rd_idle,
    output logic                                                   o_rd_verdict_valid,
    output logic                                                   o_rd_all_zero,
    output logic                                                   o_rd_erased,
    output logic                                                   o_llr_valid,
    output nllr_t       [           LLRS_PER_BEAT-1:0]             o_llr,
    output logic                                                   o_llr_last,
    output bank_state_e [                   BANKS-1:0]             o_bank_state,
    output logic        [                   BANKS-1:0][SLOT_W-1:0] o_bank_slot,
    output logic        [                   BANKS-1:0][   CCE_W:0] o_bank_cces,
    output logic        [                   BANKS-1:0]             o_bank_in_use,
    output logic        [                   BANKS-1:0]             o_bank_fill,
    output logic        [                   BANKS-1:0]             o_bank_done,
    output logic                                                   o_llr_active,
    output logic                                                   o_beat_dropped,
    output logic                                                   o_overflow
);

  localparam int unsigned RAM_W = LLRS_PER_BEAT * LLR_W;

  logic [        BANKS-1:0]                  ingest_write;
  logic [  BANK_ADDR_W-1:0]                  ingest_addr;
  llr_t [LLRS_PER_BEAT-1:0]                  ingest_data;
  logic                                      sum_bank;
  logic [        CCE_W-1:0]                  sum_cce;
  logic [    CCE_SUM_W-1:0]                  sum;
  logic                                      read_req;
  logic                                      read_bank;
  logic [  BANK_ADDR_W-1:0]                  read_addr;
  logic [        BANKS-1:0]                  ram_req;
  logic [        BANKS-1:0][BANK_ADDR_W-1:0] ram_addr;
  logic [        BANKS-1:0][      RAM_W-1:0] ram_rdata;
  logic [        BANKS-1:0]                  ram_rvalid;
  llr_t [LLRS_PER_BEAT-1:0]                  read_data;
  logic                                      read_valid;

  // INGEST
  kal_llr_bank u_bank (
      .clk           (clk),
      .rst_n         (rst_n),
      .i_tvalid      (s_axis_llr_tvalid),
      .o_tready      (s_axis_llr_tready),
      .i_tdata       (s_axis_llr_tdata),
      .i_tkeep       (s_axis_llr_tkeep),
      .i_tlast       (s_axis_llr_tlast),
      .i_tuser       (s_axis_llr_tuser),
      .o_ram_write   (ingest_write),
      .o_ram_addr    (ingest_addr),
      .o_ram_data    (ingest_data),
      .i_sum_bank    (sum_bank),
      .i_sum_cce     (sum_cce),
      .o_sum         (sum),
      .i_lock_req    (i_lock_req),
      .i_lock_slot   (i_lock_slot),
      .o_lock_valid  (o_lock_valid),
      .o_lock_bank   (o_lock_bank),
      .o_lock_cces   (o_lock_cces),
      .o_lock_stale  (o_lock_stale),
      .i_expire      (i_expire),
      .o_bank_state  (o_bank_state),
      .o_bank_slot   (o_bank_slot),
      .o_bank_cces   (o_bank_cces),
      .o_bank_in_use (o_bank_in_use),
      .o_bank_fill   (o_bank_fill),
      .o_bank_done   (o_bank_done),
      .o_llr_active  (o_llr_active),
      .o_beat_dropped(o_beat_dropped),
      .o_overflow    (o_overflow)
  );

  // BANK MEMORIES
  // A bank is written only while it fills and read only while a job holds its lock, never both.
  for (genvar b = 0; b < BANKS; b++) begin : g_ram
    assign ram_req[b]  = ingest_write[b] || (read_req && read_bank == 1'(b));
    assign ram_addr[b] = ingest_write[b] ? ingest_addr : read_addr;

    kal_ram_1p #(
        .ADDR_W(BANK_ADDR_W),
        .DATA_W(RAM_W)
    ) u_ram (
        .clk     (clk),
        .rst_n   (rst_n),
        .i_req   (ram_req[b]),
        .i_we    (ingest_write[b]),
        .i_addr  (ram_addr[b]),
        .i_wdata (ingest_data),
        .i_wmask ({RAM_W{1'b1}}),
        .o_rdata (ram_rdata[b]),
        .o_rvalid(ram_rvalid[b])
    );
  end

  assign read_data  = ram_rdata[read_bank];
  assign read_valid = ram_rvalid[read_bank];

  // READ-OUT
  kal_llr_norm u_norm (
      .clk            (clk),
      .rst_n          (rst_n),
      .i_start        (i_rd_start),
      .i_bank         (i_rd_bank),
      .i_cce          (i_rd_cce),
      .i_ncce         (i_rd_ncce),
      .i_e            (i_rd_e),
      .i_abort        (i_rd_abort),
      .i_erase_thr    (i_erase_thr),
      .i_norm_target  (i_norm_target),
      .o_idle         (o_rd_idle),
      .o_sum_bank     (sum_bank),
      .o_sum_cce      (sum_cce),
      .i_sum          (sum),
      .o_ram_read     (read_req),
      .o_ram_bank     (read_bank),
      .o_ram_addr     (read_addr),
      .i_ram_data     (read_data),
      .i_ram_valid    (read_valid),
      .o_verdict_valid(o_rd_verdict_valid),
      .o_all_zero     (o_rd_all_zero),
      .o_erased       (o_rd_erased),
      .o_llr_valid    (o_llr_valid),
      .o_llr          (o_llr),
      .o_llr_last     (o_llr_last)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk) !rst_n |-> !s_axis_llr_tready);
  assert property (@(posedge clk) disable iff (!rst_n) s_axis_llr_tvalid && !s_axis_llr_tready |=> s_axis_llr_tvalid);
  assert property (@(posedge clk) disable iff (!rst_n) s_axis_llr_tvalid && !s_axis_llr_tready |=> $stable(
      {s_axis_llr_tdata, s_axis_llr_tkeep, s_axis_llr_tlast, s_axis_llr_tuser}
  ));
  assert property (@(posedge clk) disable iff (!rst_n) !(read_req && ingest_write[read_bank]));
  assert property (@(posedge clk) disable iff (!rst_n) i_rd_start |-> o_lock_valid && i_rd_bank == o_lock_bank);
  assert property (@(posedge clk) disable iff (!rst_n) read_req |-> o_lock_valid && read_bank == o_lock_bank);
`endif

endmodule
