// AXI4 read engine that splits one linear read into INCR bursts of at most 16 beats inside 4 KB pages.
module kal_axi_rd
  import kal_jobq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                    i_start,
    input  logic [ BEAT_ADDR_W-1:0] i_addr,
    input  logic [READ_BEATS_W-1:0] i_beats,
    output logic                    o_idle,
    output logic                    o_beat_valid,
    output logic [READ_BEATS_W-1:0] o_beat_index,
    output logic [  AXI_DATA_W-1:0] o_beat_data,
    output logic                    o_done,
    output logic                    o_error,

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
    output logic                  m_axi_rready
);

  // ADDRESS CHANNEL
  logic [ BEAT_ADDR_W-1:0] ar_addr_r;
  logic [READ_BEATS_W-1:0] ar_left_r;
  logic [     BURST_W-1:0] ar_beats;
  logic                    ar_fire;

  assign ar_beats = burst_beats(ar_addr_r[PAGE_LSB-BEAT_LSB-1:0], RESULT_BEATS_W'(ar_left_r));
  assign ar_fire  = m_axi_arvalid && m_axi_arready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_addr_r <= '0;
      ar_left_r <= '0;
    end else if (i_start) begin
      ar_addr_r <= i_addr;
      ar_left_r <= i_beats;
    end else if (ar_fire) begin
      ar_addr_r <= ar_addr_r + BEAT_ADDR_W'(ar_beats);
      ar_left_r <= ar_left_r - READ_BEATS_W'(ar_beats);
    end
  end

  assign m_axi_arid    = '0;
  assign m_axi_araddr  = {ar_addr_r, BEAT_LSB'(0)};
  assign m_axi_arlen   = AXI_LEN_W'(ar_beats - 1'b1);
  assign m_axi_arsize  = AXI_SIZE_8;
  assign m_axi_arburst = AXI_BURST_INCR;
  assign m_axi_arlock  = 1'b0;
  assign m_axi_arcache = AXI_CACHE_VALUE;
  assign m_axi_arprot  = AXI_PROT_VALUE;
  assign m_axi_arqos   = '0;
  assign m_axi_arvalid = rst_n && ar_left_r != '0;

  // DATA CHANNEL
  // Beats are counted, so rlast and rid are not needed.
  logic [READ_BEATS_W-1:0] r_left_r;
  logic [READ_BEATS_W-1:0] r_index_r;
  logic                    r_error_r;
  logic                    r_fire;
  logic                    beat_error;

  assign m_axi_rready = rst_n && r_left_r != '0;
  assign r_fire       = m_axi_rvalid && m_axi_rready;
  assign beat_error   = m_axi_rresp[1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_left_r  <= '0;
      r_index_r <= '0;
      r_error_r <= 1'b0;
    end else if (i_start) begin
      r_left_r  <= i_beats;
      r_index_r <= '0;
      r_error_r <= 1'b0;
    end else if (r_fire) begin
      r_left_r  <= r_left_r - 1'b1;
      r_index_r <= r_index_r + 1'b1;
      r_error_r <= r_error_r || beat_error;
    end
  end

  assign o_idle       = r_left_r == '0 && ar_left_r == '0;
  assign o_beat_valid = r_fire;
  assign o_beat_index = r_index_r;
  assign o_beat_data  = m_axi_rdata;
  assign o_done       = r_fire && r_left_r == READ_BEATS_W'(1);
  assign o_error      = r_error_r || beat_error;

  logic unused_inputs;
  assign unused_inputs = ^{m_axi_rid, m_axi_rlast, m_axi_rresp[0]};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) i_start |-> o_idle && i_beats != '0);

  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arlen
  ));

  a_ar_len :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> m_axi_arlen < AXI_LEN_W'(BURST_MAX));

  a_ar_page :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |->
      (13'(m_axi_araddr[PAGE_LSB-1:0]) + ((13'(m_axi_arlen) + 13'd1) << BEAT_LSB)) <= 13'(1 << PAGE_LSB));

  a_r_expected :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid |-> r_left_r != '0);

  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_axi_arvalid && !m_axi_rready);
`endif

endmodule
