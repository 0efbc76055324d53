// Stage LLR register array of one physical tree row.
module kal_tree_row
  import kal_pkg::*;
#(
    parameter int unsigned LOG_N_MAX = LOG_N_MAX_DL
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               i_wr_valid,
    input  logic [STAGE_W-1:0] i_wr_stage,
    input  logic [CHUNK_W-1:0] i_wr_chunk,
    // verilator lint_off UNUSEDSIGNAL
    // Upper lanes and the chunk go unused below LOG_N_MAX = 8.
    input  llr_t [  LANES-1:0] i_wr_llr,
    input  logic [STAGE_W-1:0] i_rd_stage,
    input  logic [CHUNK_W-1:0] i_rd_chunk,
    // verilator lint_on UNUSEDSIGNAL
    output llr_t [  LANES-1:0] o_rd_a,
    output llr_t [  LANES-1:0] o_rd_b
);

  // Stage 2 is never read by an op, so the leaf LLRs live only in the output
  // register of kal_tree and this array starts at stage 3.
  localparam int unsigned STAGE_LOW = STAGE_LEAF + 1;
  localparam int unsigned STORED = LOG_N_MAX - STAGE_LOW;

  llr_t [STORED-1:0][LANES-1:0] cand_a;  // read candidates per stored stage
  llr_t [STORED-1:0][LANES-1:0] cand_b;
  logic [STORED-1:0]            rd_hit;

  // STAGE STORAGE
  for (genvar k = 0; k < STORED; k++) begin : g_stage
    localparam int unsigned STAGE = STAGE_LOW + k;
    localparam int unsigned SIZE = 1 << STAGE;
    localparam int unsigned WIDTH = SIZE < LANES ? SIZE : LANES;
    localparam int unsigned ENTRIES = SIZE / WIDTH;

    localparam int unsigned ADDR_W = ENTRIES > 1 ? $clog2(ENTRIES) : 1;
    localparam int unsigned READ_PORTS = ENTRIES > 1 ? 2 : 1;

    logic [   ENTRIES-1:0]                  wr_en;
    logic [   ENTRIES-1:0][WIDTH*LLR_W-1:0] wr_data;
    logic [READ_PORTS-1:0][     ADDR_W-1:0] rd_addr;
    logic [READ_PORTS-1:0][WIDTH*LLR_W-1:0] rd_data;
    // verilator lint_off UNUSEDSIGNAL
    logic [   ENTRIES-1:0][WIDTH*LLR_W-1:0] words;  // read through the ports instead
    // verilator lint_on UNUSEDSIGNAL

    // Write one entry
    for (genvar e = 0; e < ENTRIES; e++) begin : g_entry
      assign wr_en[e]   = i_wr_valid && i_wr_stage == STAGE_W'(STAGE) && i_wr_chunk == CHUNK_W'(e);
      assign wr_data[e] = i_wr_llr[WIDTH-1:0];
    end

    kal_regarray #(
        .WIDTH     (WIDTH * LLR_W),
        .DEPTH     (ENTRIES),
        .READ_PORTS(READ_PORTS)
    ) u_mem (
        .clk      (clk),
        .rst_n    (rst_n),
        .i_wr_en  (wr_en),
        .i_wr_data(wr_data),
        .i_rd_addr(rd_addr),
        .o_rd_data(rd_data),
        .o_words  (words)
    );

    // Read pairs alpha[i] and alpha[i + SIZE / 2]
    if (ENTRIES == 1) begin : g_narrow
      llr_t [WIDTH-1:0] word;

      assign rd_addr = '0;
      assign word = rd_data[0];

      for (genvar i = 0; i < LANES; i++) begin : g_lane
        if (i < SIZE / 2) begin : g_live
          assign cand_a[k][i] = word[i];
          assign cand_b[k][i] = word[i+SIZE/2];
        end else begin : g_dead
          assign cand_a[k][i] = '0;
          assign cand_b[k][i] = '0;
        end
      end
    end else begin : g_wide
      assign rd_addr[0] = i_rd_chunk[ADDR_W-1:0];
      assign rd_addr[1] = i_rd_chunk[ADDR_W-1:0] + ADDR_W'(ENTRIES / 2);
      assign cand_a[k]  = rd_data[0];
      assign cand_b[k]  = rd_data[1];
    end

    assign rd_hit[k] = i_rd_stage == STAGE_W'(STAGE);
  end

  // STAGE SELECT
  always_comb begin
    o_rd_a = '0;
    o_rd_b = '0;
    for (int k = 0; k < STORED; k++) begin
      o_rd_a = o_rd_a | (cand_a[k] & {(LANES * LLR_W) {rd_hit[k]}});
      o_rd_b = o_rd_b | (cand_b[k] & {(LANES * LLR_W) {rd_hit[k]}});
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // A write at stage 2 carries the leaf LLRs, which no row stores.
  assert property (@(posedge clk) disable iff (!rst_n)
      i_wr_valid |-> i_wr_stage >= STAGE_W'(STAGE_LEAF) && i_wr_stage < STAGE_W'(LOG_N_MAX))
  else $error("row write at stage %0d", i_wr_stage);

  for (genvar k = 0; k < STORED; k++) begin : g_check_stage
    localparam int unsigned STAGE = STAGE_LOW + k;
    localparam int unsigned ENTRIES = (1 << STAGE) > LANES ? (1 << STAGE) / LANES : 1;

    assert property (@(posedge clk) disable iff (!rst_n)
        i_wr_valid && i_wr_stage == STAGE_W'(STAGE) |-> int'(i_wr_chunk) < ENTRIES)
    else $error("row write at stage %0d, chunk %0d beyond its %0d entries", STAGE, i_wr_chunk, ENTRIES);

    // The row has no read enable, and kal_tree writes the result of every op in the cycle after its read, so a read
    // is checked only when a write follows it. Each read pairs entry j with entry j + ENTRIES / 2.
    if (ENTRIES > 1) begin : g_wide
      assert property (@(posedge clk) disable iff (!rst_n) rd_hit[k] && int'(i_rd_chunk) >= ENTRIES / 2 |=> !i_wr_valid)
      else $error("row read at stage %0d past its first half", STAGE);
    end
  end
`endif

endmodule
