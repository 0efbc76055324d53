// UCI output buffer and its drain onto the coded-bit stream.
module kal_enc_out
  import kal_pkg::*;
  import kal_enc_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  i_wr_en,
    input  logic [OUT_ADDR_W-1:0] i_wr_addr,
    input  logic [OUT_WORD_W-1:0] i_wr_data,
    input  logic                  i_send,             // the packet of E bits is buffered
    input  logic [       E_W-1:0] i_e,
    output logic                  o_active,           // a buffered packet has not fully left the port
    output logic [OUT_WORD_W-1:0] m_axis_uci_tdata,
    output logic [OUT_KEEP_W-1:0] m_axis_uci_tkeep,
    output logic                  m_axis_uci_tlast,
    output logic                  m_axis_uci_tvalid,
    input  logic                  m_axis_uci_tready
);

  localparam int unsigned FIFO_DEPTH = 2;
  localparam int unsigned BEAT_W = OUT_ADDR_W + 1;
  localparam int unsigned FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);

  logic                                    active_r;
  logic [      BEAT_W-1:0]                 beats_r;
  logic [  OUT_KEEP_W-1:0]                 last_keep_r;
  logic [      BEAT_W-1:0]                 read_r;  // next word to read
  logic [      BEAT_W-1:0]                 sent_r;  // beats accepted
  logic                                    inflight_r;
  logic [FIFO_COUNT_W-1:0]                 fifo_count_r;
  logic [  FIFO_DEPTH-1:0][OUT_WORD_W-1:0] fifo_r;

  // PACKET SIZE
  logic [      BEAT_W-1:0]                 beats_in;
  logic [   OUT_BIT_W-1:0]                 tail_bits;
  logic [  OUT_KEEP_W-1:0]                 keep_in;

  assign beats_in  = BEAT_W'((E_W'(i_e) + E_W'(OUT_WORD_W - 1)) >> OUT_BIT_W);
  assign tail_bits = i_e[OUT_BIT_W-1:0];

  always_comb begin
    keep_in = '1;
    if (tail_bits != '0) begin
      for (int b = 0; b < OUT_KEEP_W; b++) keep_in[b] = 32'(tail_bits) > 8 * b;
    end
  end

  // BUFFER
  logic                  rd_en;
  logic [OUT_WORD_W-1:0] rd_data;
  logic                  rd_valid;
  logic                  beat;
  logic                  last_beat;

  assign beat      = m_axis_uci_tvalid && m_axis_uci_tready;
  assign last_beat = sent_r == beats_r - 1'b1;

  // A read is issued only when its word has a FIFO entry once the pops up to its arrival are counted.
  assign rd_en     = active_r && read_r < beats_r && (32'(fifo_count_r) - 32'(beat) + 32'(inflight_r) < FIFO_DEPTH);

  kal_ram_2p #(
      .ADDR_W(OUT_ADDR_W),
      .DATA_W(OUT_WORD_W)
  ) u_buffer (
      .clk       (clk),
      .rst_n     (rst_n),
      .i_wr_en   (i_wr_en),
      .i_wr_addr (i_wr_addr),
      .i_wr_data (i_wr_data),
      .i_wr_mask ('1),
      .i_rd_en   (rd_en),
      .i_rd_addr (read_r[OUT_ADDR_W-1:0]),
      .o_rd_data (rd_data),
      .o_rd_valid(rd_valid)
  );

  // CONTROL
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_r     <= 1'b0;
      beats_r      <= '0;
      last_keep_r  <= '0;
      read_r       <= '0;
      sent_r       <= '0;
      inflight_r   <= 1'b0;
      fifo_count_r <= '0;
    end else begin
      if (i_send) begin
        active_r    <= 1'b1;
        beats_r     <= beats_in;
        last_keep_r <= keep_in;
        read_r      <= '0;
        sent_r      <= '0;
      end else begin
        if (rd_en) read_r <= read_r + 1'b1;
        if (beat) begin
          sent_r <= sent_r + 1'b1;
          if (last_beat) active_r <= 1'b0;
        end
      end
      inflight_r   <= rd_en;
      fifo_count_r <= fifo_count_r + FIFO_COUNT_W'(rd_valid) - FIFO_COUNT_W'(beat);
    end
  end

  // STREAM FIFO
  always_ff @(posedge clk) begin
    logic slot;  // entry behind the ones that stay
    slot = fifo_count_r - FIFO_COUNT_W'(beat) != '0;
    if (beat) fifo_r[0] <= fifo_r[1];
    if (rd_valid) fifo_r[slot] <= rd_data;
  end

  assign o_active          = active_r;
  assign m_axis_uci_tvalid = rst_n && fifo_count_r != '0;
  assign m_axis_uci_tdata  = fifo_r[0];
  assign m_axis_uci_tlast  = last_beat;
  assign m_axis_uci_tkeep  = last_beat ? last_keep_r : '1;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [E_W:0] packet_bits_r;

  always_ff @(posedge clk) begin
    if (!rst_n || i_send) packet_bits_r <= '0;
    else if (beat)
      packet_bits_r <= packet_bits_r + (last_beat ? (E_W + 1)'(i_e) - packet_bits_r : (E_W + 1)'(OUT_WORD_W));
  end

  assert property (@(posedge clk) !rst_n |-> !m_axis_uci_tvalid);
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axis_uci_tvalid && !m_axis_uci_tready |=> m_axis_uci_tvalid && $stable(
      {m_axis_uci_tdata, m_axis_uci_tkeep, m_axis_uci_tlast}
  ));
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_uci_tvalid |-> active_r && sent_r < beats_r);
  assert property (@(posedge clk) disable iff (!rst_n)
                   beat && !last_beat |-> 32'(packet_bits_r) + OUT_WORD_W < 32'(i_e));
  assert property (@(posedge clk) disable iff (!rst_n)
                   beat && last_beat |-> 32'(i_e) - 32'(packet_bits_r) <= OUT_WORD_W &&
                   32'(i_e) > 32'(packet_bits_r));
  assert property (@(posedge clk) disable iff (!rst_n) i_send |-> !active_r && fifo_count_r == '0 && !inflight_r);
  assert property (@(posedge clk) disable iff (!rst_n) i_wr_en |-> !active_r);
  assert property (@(posedge clk) disable iff (!rst_n) 32'(fifo_count_r) + 32'(rd_valid) - 32'(beat) <= FIFO_DEPTH);
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> read_r < beats_r);
`endif

endmodule
