// Flop register array with per-word write enables and combinational read ports.
module kal_regarray #(
    parameter int unsigned WIDTH      = 8,
    parameter int unsigned DEPTH      = 4,
    parameter int unsigned READ_PORTS = 1,
    parameter int unsigned ADDR_W     = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                              clk,
    input  logic                              rst_n,      // assertions only, the words are not reset
    input  logic [     DEPTH-1:0]             i_wr_en,
    input  logic [     DEPTH-1:0][ WIDTH-1:0] i_wr_data,
    input  logic [READ_PORTS-1:0][ADDR_W-1:0] i_rd_addr,
    output logic [READ_PORTS-1:0][ WIDTH-1:0] o_rd_data,
    output logic [     DEPTH-1:0][ WIDTH-1:0] o_words
);

  logic [DEPTH-1:0][WIDTH-1:0] words_r;

  // STORAGE
  always_ff @(posedge clk) begin
    for (int w = 0; w < DEPTH; w++) begin
      if (i_wr_en[w]) words_r[w] <= i_wr_data[w];
    end
  end

  // READ PORTS
  // An address at or above DEPTH reads zero, so a non-power-of-two depth never reads X.
  always_comb begin
    for (int p = 0; p < READ_PORTS; p++) begin
      o_rd_data[p] = '0;
      for (int w = 0; w < DEPTH; w++) begin
        if (i_rd_addr[p] == ADDR_W'(w)) o_rd_data[p] = words_r[w];
      end
    end
  end

  assign o_words = words_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 1 && READ_PORTS >= 1 && (1 << ADDR_W) >= DEPTH)
    else $fatal(1, "kal_regarray: bad parameters");
  end

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(i_wr_en));
`endif

endmodule
