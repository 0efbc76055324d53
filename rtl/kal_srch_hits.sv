// Hit table of one decode job with deduplication of equal hits and the hit read port in attempt order.
module kal_srch_hits
  import kal_pkg::*;
  import kal_srch_pkg::*;
#(
    parameter int unsigned ATTEMPTS = CAND_MAX
) (
    input logic clk,
    input logic rst_n,

    input logic i_clear,

    input  logic                 i_ins,
    input  logic [ATT_IDX_W-1:0] i_ins_idx,
    input  hit_t                 i_ins_hit,
    output logic                 o_busy,

    output logic [ATTEMPTS-1:0]                o_dup,
    output logic [ATTEMPTS-1:0][ATT_IDX_W-1:0] o_dup_of,

    input logic                 i_settle_valid,
    input logic [ATT_IDX_W-1:0] i_settle_idx,
    input logic                 i_settle_hit,

    output logic [    COUNT_W-1:0] o_hit_count,
    input  logic [  ATT_IDX_W-1:0] i_hit_idx,
    output logic [HIT_ENTRY_W-1:0] o_hit
);

  localparam int unsigned HIT_W = $bits(hit_t);
  localparam int unsigned ENTRY_W = $clog2(ATTEMPTS);

  logic [ ATTEMPTS-1:0]                valid_r;
  logic [ ATTEMPTS-1:0][ATT_IDX_W-1:0] best_r;  // best member of the entry's group
  logic [ ATTEMPTS-1:0]                is_best;
  logic [ ATTEMPTS-1:0][    HIT_W-1:0] words;
  hit_t [ ATTEMPTS-1:0]                entries;
  logic [ ATTEMPTS-1:0]                wr_en;
  logic [ ATTEMPTS-1:0][    HIT_W-1:0] wr_data;
  logic [ATT_IDX_W-1:0]                rd_addr;
  logic [    HIT_W-1:0]                rd_data;

  // STORAGE
  always_comb begin
    for (int w = 0; w < ATTEMPTS; w++) begin
      wr_en[w]   = i_ins && i_ins_idx == ATT_IDX_W'(w);
      wr_data[w] = i_ins_hit;
      entries[w] = hit_t'(words[w]);
      is_best[w] = (best_r[w] == ATT_IDX_W'(w));
    end
  end

  kal_regarray #(
      .WIDTH     (HIT_W),
      .DEPTH     (ATTEMPTS),
      .READ_PORTS(1),
      .ADDR_W    (ATT_IDX_W)
  ) u_entries (
      .clk      (clk),
      .rst_n    (rst_n),
      .i_wr_en  (wr_en),
      .i_wr_data(wr_data),
      .i_rd_addr(rd_addr),
      .o_rd_data(rd_data),
      .o_words  (words)
  );

  // GROUP MATCH
  // Every stored hit is compared with the new one at once, so a group is found without a search.
  logic [ATTEMPTS-1:0] match;

  always_comb begin
    for (int w = 0; w < ATTEMPTS; w++) begin
      match[w] = valid_r[w] && entries[w].a == i_ins_hit.a && entries[w].rnti == i_ins_hit.rnti &&
          entries[w].payload == i_ins_hit.payload;
    end
  end

  // INSERT PIPELINE
  logic                 match_valid_r;
  logic [ ATTEMPTS-1:0] match_r;
  logic [ATT_IDX_W-1:0] new_idx_r;
  logic [    ABS_W-1:0] new_metric_r;
  logic [      E_W-1:0] new_e_r;
  logic                 best_valid_r;
  logic                 have_best_r;
  logic [ATT_IDX_W-1:0] best_idx_r;
  logic [    ABS_W-1:0] best_metric_r;
  logic [      E_W-1:0] best_e_r;
  logic                 weigh_valid_r;
  logic [ WEIGHT_W-1:0] new_weight_r;
  logic [ WEIGHT_W-1:0] best_weight_r;
  logic [ ATTEMPTS-1:0] best_onehot;
  logic [ATT_IDX_W-1:0] best_idx;
  logic [    ABS_W-1:0] best_metric;
  logic [      E_W-1:0] best_e;
  logic                 new_better;

  // Exactly one member of a group is its best, so the one-hot select needs no priority.
  always_comb begin
    best_onehot = match_r & is_best;
    best_idx = '0;
    best_metric = '0;
    best_e = '0;
    for (int w = 0; w < ATTEMPTS; w++) begin
      if (best_onehot[w]) begin
        best_idx = best_idx | ATT_IDX_W'(w);
        best_metric = best_metric | entries[w].metric;
        best_e = best_e | entries[w].e;
      end
    end
  end

  // The new hit is the later attempt, so a tie keeps the stored best.
  assign new_better = new_weight_r < best_weight_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      match_valid_r <= 1'b0;
      match_r <= '0;
      new_idx_r <= '0;
      new_metric_r <= '0;
      new_e_r <= '0;
      best_valid_r <= 1'b0;
      have_best_r <= 1'b0;
      best_idx_r <= '0;
      best_metric_r <= '0;
      best_e_r <= '0;
      weigh_valid_r <= 1'b0;
      new_weight_r <= '0;
      best_weight_r <= '0;
    end else begin
      match_valid_r <= i_ins && !i_clear;
      best_valid_r  <= match_valid_r && !i_clear;
      weigh_valid_r <= best_valid_r && have_best_r && !i_clear;

      if (i_ins) begin
        match_r <= match;
        new_idx_r <= i_ins_idx;
        new_metric_r <= i_ins_hit.metric;
        new_e_r <= i_ins_hit.e;
      end

      if (match_valid_r) begin
        have_best_r <= |best_onehot;
        best_idx_r <= best_idx;
        best_metric_r <= best_metric;
        best_e_r <= best_e;
      end

      if (best_valid_r) begin
        new_weight_r  <= WEIGHT_W'(new_metric_r) * WEIGHT_W'(best_e_r);
        best_weight_r <= WEIGHT_W'(best_metric_r) * WEIGHT_W'(new_e_r);
      end
    end
  end

  // GROUP STATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_r <= '0;
      best_r  <= '0;
    end else if (i_clear) begin
      valid_r <= '0;
    end else begin
      if (i_ins) begin
        valid_r[i_ins_idx[ENTRY_W-1:0]] <= 1'b1;
        best_r[i_ins_idx[ENTRY_W-1:0]]  <= i_ins_idx;
      end
      if (weigh_valid_r) begin
        if (new_better) begin
          for (int w = 0; w < ATTEMPTS; w++) begin
            if (match_r[w]) best_r[w] <= new_idx_r;
          end
        end else begin
          best_r[new_idx_r[ENTRY_W-1:0]] <= best_idx_r;
        end
      end
    end
  end

  assign o_busy = match_valid_r || best_valid_r || weigh_valid_r;

  always_comb begin
    for (int w = 0; w < ATTEMPTS; w++) begin
      o_dup[w] = valid_r[w] && !is_best[w];
      o_dup_of[w] = best_r[w];
    end
  end

  // HIT ORDER
  logic [   ATTEMPTS-1:0][ATT_IDX_W-1:0] order_r;  // attempt index of the h-th HIT
  logic [    COUNT_W-1:0]                hit_count_r;
  logic [HIT_ENTRY_W-1:0]                hit_r;
  hit_t                                  rd_hit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_r <= '0;
      hit_count_r <= '0;
    end else if (i_clear) begin
      hit_count_r <= '0;
    end else if (i_settle_valid && i_settle_hit) begin
      order_r[hit_count_r[ENTRY_W-1:0]] <= i_settle_idx;
      hit_count_r <= hit_count_r + COUNT_W'(1);
    end
  end

  assign rd_addr = order_r[i_hit_idx[ENTRY_W-1:0]];
  assign rd_hit  = hit_t'(rd_data);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hit_r <= '0;
    end else begin
      hit_r <= hit_bytes(rd_addr, rd_hit.rnti_idx, rd_hit.a, rd_hit.metric, rd_hit.payload);
    end
  end

  assign o_hit_count = hit_count_r;
  assign o_hit = hit_r;

  logic unused_fields;
  assign unused_fields = ^{rd_hit.rnti, rd_hit.e, i_hit_idx};  // index bits above a reduced ATTEMPTS

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) i_ins |-> !o_busy && !valid_r[i_ins_idx[ENTRY_W-1:0]]);
  assert property (@(posedge clk) disable iff (!rst_n) i_settle_valid |-> !o_busy && !i_ins);
  assert property (@(posedge clk) disable iff (!rst_n) i_settle_hit |-> valid_r[i_settle_idx[ENTRY_W-1:0]] && is_best[i_settle_idx[ENTRY_W-1:0]]);
  assert property (@(posedge clk) disable iff (!rst_n) match_valid_r |-> $onehot0(best_onehot));
  assert property (@(posedge clk) disable iff (!rst_n) hit_count_r <= COUNT_W'(ATTEMPTS));
`endif

endmodule
