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
  localparam int unsigned MERGE_STAGES_MAX = SORT_LATENCY - 1;
  localparam int unsigned MERGES_PER_STAGE = ($clog2(L_MAX) + MERGE_STAGES_MAX - 1) / MERGE_STAGES_MAX;
  localparam int unsigned STAGES = 1 + (MERGE_LEVELS + MERGES_PER_STAGE - 1) / MERGES_PER_STAGE;
  localparam int unsigned PAD_STAGES = SORT_LATENCY - STAGES;
  localparam int unsigned RANK_W = PATTERN_W;
  localparam int unsigned WINDOW_W = LEAF_METRIC_W + 1;

  typedef struct packed {
    logic                 valid;
    logic [PM_W-1:0]      metric;
    logic [PATH_W-1:0]    parent;
    logic [PATTERN_W-1:0] pattern;
  } entry_t;

  typedef entry_t [L-1:0] list_t;

  typedef struct packed {
    logic [LEAF_PATTERNS-1:0]             valid;
    logic [LEAF_PATTERNS-1:0][PM_W-1:0]   metric;
    logic [LEAF_PATTERNS-1:0][RANK_W-1:0] rank;
  } ranked_t;

  // ORDER OF TWO PATTERNS OF ONE PATH
  // The patterns of one path lie within 4 * MAG_MAX of its path metric, saturated or not, so the
  // sign of a WINDOW_W-bit difference orders them. This keeps the 120 comparators per path narrow.
  function automatic logic window_not_above(input logic [WINDOW_W-1:0] a, input logic [WINDOW_W-1:0] b);
    logic [WINDOW_W-1:0] difference;
    difference = b - a;
    return !difference[WINDOW_W-1];
  endfunction

  // COUNT OF SET BITS
  function automatic logic [RANK_W-1:0] count_ones(input logic [LEAF_PATTERNS-1:0] bits);
    logic [3:0][2:0] nibble;
    for (int n = 0; n < 4; n++) begin
      nibble[n] = (3'(bits[4*n]) + 3'(bits[4*n+1])) + (3'(bits[4*n+2]) + 3'(bits[4*n+3]));
    end
    return RANK_W'((5'(nibble[0]) + 5'(nibble[1])) + (5'(nibble[2]) + 5'(nibble[3])));
  endfunction

  // RANKS WITHIN ONE PATH
  // A valid pattern's rank is the number of valid patterns ahead of it. Ties go to the lower pattern.
  function automatic ranked_t rank_path(input logic [LEAF_PATTERNS-1:0][PM_W-1:0] metric,
                                        input logic [LEAF_PATTERNS-1:0] valid);
    logic [LEAF_PATTERNS-1:0][LEAF_PATTERNS-1:0] not_above;
    logic [LEAF_PATTERNS-1:0][LEAF_PATTERNS-1:0] ahead;
    ranked_t result;

    not_above = '0;
    for (int i = 0; i < LEAF_PATTERNS; i++) begin
      for (int j = i + 1; j < LEAF_PATTERNS; j++) begin
        not_above[i][j] = window_not_above(metric[i][WINDOW_W-1:0], metric[j][WINDOW_W-1:0]);
      end
    end

    ahead = '0;
    for (int i = 0; i < LEAF_PATTERNS; i++) begin
      for (int j = 0; j < LEAF_PATTERNS; j++) begin
        if (j < i) ahead[i][j] = valid[j] && not_above[j][i];
        else if (j > i) ahead[i][j] = valid[j] && !not_above[i][j];
      end
    end

    result.valid  = valid;
    result.metric = metric;
    for (int i = 0; i < LEAF_PATTERNS; i++) result.rank[i] = count_ones(ahead[i]);
    return result;
  endfunction

  // BEST L PATTERNS OF ONE PATH
  function automatic list_t select_path(input ranked_t ranked, input logic [PATH_W-1:0] parent);
    list_t result;
    result = '0;
    for (int r = 0; r < L; r++) begin
      for (int p = 0; p < LEAF_PATTERNS; p++) begin
        if (ranked.valid[p] && ranked.rank[p] == RANK_W'(r)) begin
          result[r] = result[r] | {1'b1, ranked.metric[p], parent, PATTERN_W'(p)};
        end
      end
    end
    return result;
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

  if (STAGES > SORT_LATENCY) begin : g_bad_latency
    $error("kal_sort needs at least %0d stages", STAGES);
  end

  // STAGE VALIDS AND LIST SIZE
  logic [STAGES-1:0]                  stage_valid_r;
  logic [STAGES-2:0][LIST_LOG2_W-1:0] stage_list_log2_r;

  always_ff @(posedge clk) begin
    if (!rst_n || i_flush) stage_valid_r <= '0;
    else stage_valid_r <= {stage_valid_r[STAGES-2:0], i_valid};
  end

  always_ff @(posedge clk) begin
    stage_list_log2_r[0] <= i_list_log2;
    for (int s = 1; s < STAGES - 1; s++) stage_list_log2_r[s] <= stage_list_log2_r[s-1];
  end

  // STAGE 1: BEST PATTERNS OF EACH PATH
  list_t [STAGES-1:0][L-1:0] stage_list;

  for (genvar l = 0; l < L; l++) begin : g_path
    list_t pruned_r;

    always_ff @(posedge clk) begin
      pruned_r <= select_path(rank_path(i_ext_metric[l], i_ext_valid[l]), PATH_W'(l));
    end

    assign stage_list[0][l] = pruned_r;
  end

  // MERGE TREE
  // Each register stage applies MERGES_PER_STAGE merge levels, so with SORT_LATENCY = 3 the first two levels share a
  // stage and the last level has one of its own.
  logic [L-1:0] list_mask;

  always_comb begin
    for (int r = 0; r < L; r++) list_mask[r] = r < (1 << stage_list_log2_r[STAGES-2]);
  end

  for (genvar j = 0; j < STAGES - 1; j++) begin : g_merge
    localparam int unsigned FIRST = j * MERGES_PER_STAGE;
    localparam int unsigned LAST = (FIRST + MERGES_PER_STAGE < MERGE_LEVELS) ? FIRST + MERGES_PER_STAGE - 1 :
        MERGE_LEVELS - 1;
    localparam int unsigned LISTS = L >> (LAST + 1);

    list_t [LISTS-1:0] merged;
    list_t [LISTS-1:0] merged_r;

    // Merges in place: list a is written after lists 2a and 2a + 1 are read.
    always_comb begin
      list_t [L-1:0] level;
      level = stage_list[j];
      for (int m = FIRST; m <= LAST; m++) begin
        for (int a = 0; a < (L >> (m + 1)); a++) level[a] = merge_lists(level[2*a], level[2*a+1]);
      end
      if (LAST == MERGE_LEVELS - 1) begin
        for (int r = 0; r < L; r++) level[0][r].valid = level[0][r].valid && list_mask[r];
      end
      merged = level[LISTS-1:0];
    end

    always_ff @(posedge clk) begin
      merged_r <= merged;
    end

    always_comb begin
      stage_list[j+1] = '0;
      stage_list[j+1][LISTS-1:0] = merged_r;
    end
  end

  // OUTPUT
  list_t survivors;

  // Builds with a shorter list delay the result, so SORT_LATENCY holds at the ports.
  if (PAD_STAGES == 0) begin : g_direct
    assign survivors = stage_list[STAGES-1][0];
    assign o_valid   = stage_valid_r[STAGES-1];
  end else begin : g_pad
    list_t [PAD_STAGES-1:0] delay_r;
    logic  [PAD_STAGES-1:0] delay_valid_r;

    always_ff @(posedge clk) begin
      delay_r[0] <= stage_list[STAGES-1][0];
      for (int d = 1; d < PAD_STAGES; d++) delay_r[d] <= delay_r[d-1];
    end

    always_ff @(posedge clk) begin
      if (!rst_n || i_flush) delay_valid_r <= '0;
      else begin
        delay_valid_r[0] <= stage_valid_r[STAGES-1];
        for (int d = 1; d < PAD_STAGES; d++) delay_valid_r[d] <= delay_valid_r[d-1];
      end
    end

    assign survivors = delay_r[PAD_STAGES-1];
    assign o_valid   = delay_valid_r[PAD_STAGES-1];
  end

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
