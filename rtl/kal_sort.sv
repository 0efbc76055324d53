// Best L extensions of a leaf, ranked by metric, parent and pattern.
module kal_sort
  import kal_pkg::*;
#(
    parameter int unsigned L = L_MAX
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic                                                i_valid,
    input  logic [      L_MAX-1:0][LEAF_PATTERNS-1:0][PM_W-1:0] i_ext_metric,
    input  logic [      L_MAX-1:0][LEAF_PATTERNS-1:0]           i_ext_valid,
    input  logic [LIST_LOG2_W-1:0]                              i_list_log2,
    input  logic                                                i_flush,
    output logic                                                o_valid,
    output logic [      L_MAX-1:0]                              o_surv_valid,
    output logic [      L_MAX-1:0][       PATH_W-1:0]           o_surv_parent,
    output logic [      L_MAX-1:0][    PATTERN_W-1:0]           o_surv_pattern,
    output logic [      L_MAX-1:0][         PM_W-1:0]           o_surv_metric
);

  localparam int unsigned MERGE_LEVELS = $clog2(L);
  localparam int unsigned MERGE_STAGES = SORT_LATENCY - 1;
  localparam int unsigned WINDOW_W = LEAF_METRIC_W + 1;

  typedef struct packed {
    logic                 valid;
    logic [PM_W-1:0]      metric;
    logic [PATH_W-1:0]    parent;
    logic [PATTERN_W-1:0] pattern;
  } entry_t;

  typedef entry_t [L-1:0] list_t;

  typedef struct packed {
    logic [L-1:0]                valid;
    logic [L-1:0][PATTERN_W-1:0] pattern;
  } picks_t;  // pattern of each rank of one path

  typedef logic [L-1:0] tally_t;  // bit k - 1 set for a count of k or more

  // ORDER OF TWO PATTERNS OF ONE PATH
  // The patterns of one path lie within 4 * MAG_MAX of its path metric, saturated or not, so the
  // sign of a WINDOW_W-bit difference orders them. This keeps the 120 comparators per path narrow.
  function automatic logic window_not_above(input logic [WINDOW_W-1:0] a, input logic [WINDOW_W-1:0] b);
    logic [WINDOW_W-1:0] difference;
    difference = b - a;
    return !difference[WINDOW_W-1];
  endfunction

  // SUM OF TWO COUNTS SATURATED AT L
  function automatic tally_t tally_add(input tally_t a, input tally_t b);
    tally_t sum;
    for (int k = 1; k <= L; k++) begin
      sum[k-1] = a[k-1] || b[k-1];
      for (int i = 1; i < k; i++) sum[k-1] = sum[k-1] || (a[i-1] && b[k-i-1]);
    end
    return sum;
  endfunction

  // COUNT OF SET BITS SATURATED AT L
  // Only ranks below L are picked, so a saturated count in thermometer code gives each rank in a balanced
  // tree of AND-OR levels, with no binary adder and no compare against the rank.
  function automatic tally_t count_ones(input logic [LEAF_PATTERNS-1:0] bits);
    tally_t [2*LEAF_PATTERNS-1:1] node;  // heap order, bit n at LEAF_PATTERNS + n
    for (int n = 0; n < LEAF_PATTERNS; n++) node[LEAF_PATTERNS+n] = tally_t'(bits[n]);
    for (int n = LEAF_PATTERNS - 1; n >= 1; n--) node[n] = tally_add(node[2*n], node[2*n+1]);
    return node[1];
  endfunction

  // MERGE OF TWO RANKED LISTS
  // Every parent of the lower list is below every parent of the upper list, so a metric tie goes to
  // the lower list and the comparison needs the metric only. Position k takes the entry that has
  // exactly k entries of the other list ahead of it.
  function automatic list_t merge_lists(input list_t lower, input list_t upper);
    logic [L-1:0][L-1:0] lower_first;
    logic take_lower;
    logic take_upper;
    list_t result;

    lower_first = '0;
    for (int i = 0; i < L; i++) begin
      for (int j = 0; i + j < L; j++) begin
        lower_first[i][j] = lower[i].valid && (!upper[j].valid || lower[i].metric <= upper[j].metric);
      end
    end

    result = '0;
    for (int k = 0; k < L; k++) begin
      for (int i = 0; i <= k; i++) begin
        if (i == k) take_lower = lower_first[i][0];
        else take_lower = lower_first[i][k-i] && !lower_first[i][k-i-1];
        if (take_lower) result[k] = result[k] | lower[i];
      end
      for (int j = 0; j <= k; j++) begin
        if (j == k) take_upper = !lower_first[0][j];
        else take_upper = lower_first[k-j-1][j] && !lower_first[k-j][j];
        if (take_upper) result[k] = result[k] | upper[j];
      end
    end
    return result;
  endfunction

  if (L < 2 || L > L_MAX || (L & (L - 1)) != 0) begin : g_bad_list
    $error("kal_sort supports L of 2, 4 or 8");
  end

  if (SORT_LATENCY < 3) begin : g_bad_latency
    $error("kal_sort needs a SORT_LATENCY of 3 or more");
  end

  // STAGE VALIDS AND LIST SIZE
  logic [SORT_LATENCY-1:0]                  stage_valid_r;
  logic [MERGE_STAGES-1:0][LIST_LOG2_W-1:0] stage_list_log2_r;

  always_ff @(posedge clk) begin
    if (!rst_n || i_flush) stage_valid_r <= '0;
    else stage_valid_r <= {stage_valid_r[SORT_LATENCY-2:0], i_valid};
  end

  always_ff @(posedge clk) begin
    stage_list_log2_r[0] <= i_list_log2;
    for (int s = 1; s < MERGE_STAGES; s++) stage_list_log2_r[s] <= stage_list_log2_r[s-1];
  end

  // STAGE 1: RANKS OF EACH PATH
  // The metrics are registered beside the picked patterns and selected in the next stage. Selected here, a metric
  // flop would end both the long rank path and a short path from its own port, and a hold fix of the short path
  // would delay the long one.
  list_t [MERGE_STAGES:0][L-1:0] stage_list;

  for (genvar l = 0; l < L; l++) begin : g_path
    logic   [LEAF_PATTERNS-1:0][LEAF_PATTERNS-1:0] not_above;
    logic   [LEAF_PATTERNS-1:0][LEAF_PATTERNS-1:0] ahead;
    logic   [LEAF_PATTERNS-1:0][            L-1:0] at_rank;  // bit r set for a count of exactly r
    picks_t                                        picks;
    picks_t                                        picks_r;
    logic   [LEAF_PATTERNS-1:0][         PM_W-1:0] metric_r;

    // Patterns ahead of each pattern
    // A valid pattern's rank is the number of valid patterns ahead of it. Ties go to the lower pattern. An invalid
    // pattern counts every other pattern as ahead, which keeps it out of the ranks below L without a gate after the
    // count, so its valid bit reaches the picks only through the count.
    always_comb begin
      not_above = '0;
      for (int i = 0; i < LEAF_PATTERNS; i++) begin
        for (int j = i + 1; j < LEAF_PATTERNS; j++) begin
          not_above[i][j] = window_not_above(i_ext_metric[l][i][WINDOW_W-1:0], i_ext_metric[l][j][WINDOW_W-1:0]);
        end
      end

      ahead = '0;
      for (int i = 0; i < LEAF_PATTERNS; i++) begin
        for (int j = 0; j < LEAF_PATTERNS; j++) begin
          if (j < i) ahead[i][j] = !i_ext_valid[l][i] || (i_ext_valid[l][j] && not_above[j][i]);
          else if (j > i) ahead[i][j] = !i_ext_valid[l][i] || (i_ext_valid[l][j] && !not_above[i][j]);
        end
      end
    end

    // Ranks
    for (genvar p = 0; p < LEAF_PATTERNS; p++) begin : g_pattern
      tally_t tally;

      assign tally      = count_ones(ahead[p]);
      assign at_rank[p] = {tally[L-2:0], 1'b1} & ~tally;
    end

    // Pattern of each rank
    always_comb begin
      picks = '0;
      for (int p = 0; p < LEAF_PATTERNS; p++) begin
        for (int r = 0; r < L; r++) begin
          if (at_rank[p][r]) begin
            picks.valid[r]   = 1'b1;
            picks.pattern[r] = picks.pattern[r] | PATTERN_W'(p);
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      picks_r  <= picks;
      metric_r <= i_ext_metric[l];
    end

    // Metric select, first step of stage 2
    always_comb begin
      for (int r = 0; r < L; r++) begin
        stage_list[0][l][r].valid   = picks_r.valid[r];
        stage_list[0][l][r].metric  = metric_r[picks_r.pattern[r]];
        stage_list[0][l][r].parent  = PATH_W'(l);
        stage_list[0][l][r].pattern = picks_r.pattern[r];
      end
    end
  end

  // MERGE STAGES
  // The merge levels are spread over the stages with the later stages taking more, because the metric select
  // comes first. With SORT_LATENCY = 3 and L of 4 or 8, stage 2 takes one level, and stage 3 takes the rest and the
  // list size mask.
  logic [L-1:0] list_mask;

  always_comb begin
    for (int r = 0; r < L; r++) list_mask[r] = r < (1 << stage_list_log2_r[MERGE_STAGES-1]);
  end

  for (genvar j = 1; j <= MERGE_STAGES; j++) begin : g_merge
    localparam int FIRST = ((j - 1) * MERGE_LEVELS) / MERGE_STAGES;
    localparam int NEXT = (j * MERGE_LEVELS) / MERGE_STAGES;
    localparam int unsigned LISTS = L >> NEXT;

    list_t [LISTS-1:0] merged;
    list_t [LISTS-1:0] merged_r;

    // Merges in place: list a is written after lists 2a and 2a + 1 are read.
    always_comb begin
      list_t [L-1:0] level;
      level = stage_list[j-1];
      for (int m = FIRST; m < NEXT; m++) begin
        for (int a = 0; a < (L >> (m + 1)); a++) level[a] = merge_lists(level[2*a], level[2*a+1]);
      end
      if (j == MERGE_STAGES) begin
        for (int r = 0; r < L; r++) level[0][r].valid = level[0][r].valid && list_mask[r];
      end
      merged = level[LISTS-1:0];
    end

    always_ff @(posedge clk) begin
      merged_r <= merged;
    end

    always_comb begin
      stage_list[j] = '0;
      stage_list[j][LISTS-1:0] = merged_r;
    end
  end

  // OUTPUT
  list_t survivors;

  assign survivors = stage_list[MERGE_STAGES][0];
  assign o_valid   = stage_valid_r[SORT_LATENCY-1];

  always_comb begin
    o_surv_valid   = '0;
    o_surv_parent  = '0;
    o_surv_pattern = '0;
    o_surv_metric  = '0;
    for (int r = 0; r < L; r++) begin
      o_surv_valid[r]   = survivors[r].valid && o_valid;
      o_surv_parent[r]  = survivors[r].parent;
      o_surv_pattern[r] = survivors[r].pattern;
      o_surv_metric[r]  = survivors[r].metric;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  localparam int unsigned COUNT_W = $clog2(EXT_MAX + 1);

  logic [SORT_LATENCY-1:0][      L_MAX-1:0][LEAF_PATTERNS-1:0][PM_W-1:0] seen_metric_r;  // leaf of each stage
  logic [SORT_LATENCY-1:0][      L_MAX-1:0][LEAF_PATTERNS-1:0]           seen_valid_r;
  logic [SORT_LATENCY-1:0][LIST_LOG2_W-1:0]                              seen_list_log2_r;
  logic [     COUNT_W-1:0]                                               seen_count;
  logic [     COUNT_W-1:0]                                               due_count;
  logic [     COUNT_W-1:0]                                               survivor_count;
  logic [           L-1:0]                                               survivor_known;
  logic [       L_MAX-1:0][       PM_W-1:0]                              path_low;
  logic [       L_MAX-1:0][       PM_W-1:0]                              path_high;

  always_ff @(posedge clk) begin
    seen_metric_r    <= {seen_metric_r[SORT_LATENCY-2:0], i_ext_metric};
    seen_valid_r     <= {seen_valid_r[SORT_LATENCY-2:0], i_ext_valid};
    seen_list_log2_r <= {seen_list_log2_r[SORT_LATENCY-2:0], i_list_log2};
  end

  // Expected survivors
  always_comb begin
    seen_count = '0;
    for (int l = 0; l < L; l++) begin
      for (int p = 0; p < LEAF_PATTERNS; p++) seen_count += COUNT_W'(seen_valid_r[SORT_LATENCY-1][l][p]);
    end
    due_count = COUNT_W'(1 << seen_list_log2_r[SORT_LATENCY-1]);
    if (seen_count < due_count) due_count = seen_count;

    survivor_count = '0;
    survivor_known = '0;
    for (int r = 0; r < L; r++) begin
      survivor_count += COUNT_W'(o_surv_valid[r]);
      survivor_known[r] = seen_valid_r[SORT_LATENCY-1][o_surv_parent[r]][o_surv_pattern[r]] &&
          seen_metric_r[SORT_LATENCY-1][o_surv_parent[r]][o_surv_pattern[r]] == o_surv_metric[r];
    end
  end

  // Metric window of each path
  always_comb begin
    for (int l = 0; l < L_MAX; l++) begin
      path_low[l]  = i_ext_metric[l][0];
      path_high[l] = i_ext_metric[l][0];
      for (int p = 1; p < LEAF_PATTERNS; p++) begin
        if (i_ext_metric[l][p] < path_low[l]) path_low[l] = i_ext_metric[l][p];
        if (i_ext_metric[l][p] > path_high[l]) path_high[l] = i_ext_metric[l][p];
      end
    end
  end

  for (genvar l = 0; l < L; l++) begin : g_check_window
    assert property (@(posedge clk) disable iff (!rst_n)
        i_valid |-> path_high[l] - path_low[l] <= PM_W'(LEAF_BITS * MAG_MAX))
    else $error("metrics of path %0d spread beyond one leaf metric", l);
  end

  // Picks of each path: the first min(L, valid patterns) ranks
  for (genvar l = 0; l < L; l++) begin : g_check_picks
    logic [COUNT_W-1:0] valid_count;
    logic [COUNT_W-1:0] pick_count;

    always_comb begin
      valid_count = '0;
      pick_count  = '0;
      for (int p = 0; p < LEAF_PATTERNS; p++) valid_count += COUNT_W'(seen_valid_r[0][l][p]);
      if (valid_count > COUNT_W'(L)) valid_count = COUNT_W'(L);
      for (int r = 0; r < L; r++) pick_count += COUNT_W'(g_path[l].picks_r.valid[r]);
    end

    assert property (@(posedge clk) disable iff (!rst_n) stage_valid_r[0] |->
        pick_count == valid_count && ((g_path[l].picks_r.valid + 1'b1) & g_path[l].picks_r.valid) == '0)
    else $error("path %0d picked %0d ranks for %0d valid patterns", l, pick_count, valid_count);
  end

  // A list code of 0 would keep one path, and one above log2 L would leave the list short of its size.
  assert property (@(posedge clk) disable iff (!rst_n) i_valid |-> i_list_log2 != '0 && (1 << i_list_log2) <= L)
  else $error("list size %0d outside 2 to %0d", 1 << i_list_log2, L);

  assert property (@(posedge clk) disable iff (!rst_n)
      (i_valid && !i_flush) ##1 !i_flush [* SORT_LATENCY - 1] |=> o_valid)
  else $error("leaf lost in the sorter");

  assert property (@(posedge clk) disable iff (!rst_n) o_valid |-> $past(i_valid, SORT_LATENCY))
  else $error("survivors without a leaf");

  assert property (@(posedge clk) disable iff (!rst_n) o_valid |-> survivor_count == due_count)
  else $error("%0d survivors, expected %0d", survivor_count, due_count);

  assert property (@(posedge clk) disable iff (!rst_n) ((o_surv_valid + 1'b1) & o_surv_valid) == '0)
  else $error("survivor ranks are not contiguous from rank 0");

  for (genvar r = 0; r < L; r++) begin : g_check_rank
    assert property (@(posedge clk) disable iff (!rst_n) o_surv_valid[r] |-> survivor_known[r])
    else $error("rank %0d is not a valid extension of the leaf", r);

    if (r > 0) begin : g_order
      assert property (@(posedge clk) disable iff (!rst_n) o_surv_valid[r] |->
          {o_surv_metric[r-1], o_surv_parent[r-1], o_surv_pattern[r-1]} <
          {o_surv_metric[r], o_surv_parent[r], o_surv_pattern[r]})
      else $error("rank %0d is not above rank %0d", r, r - 1);
    end

    for (genvar q = 0; q < r; q++) begin : g_distinct
      assert property (@(posedge clk) disable iff (!rst_n) o_surv_valid[r] |->
          {o_surv_parent[q], o_surv_pattern[q]} != {o_surv_parent[r], o_surv_pattern[r]})
      else $error("ranks %0d and %0d take the same extension", q, r);
    end
  end
`endif

endmodule
