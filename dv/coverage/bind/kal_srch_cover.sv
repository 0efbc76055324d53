// Cover points of the blind-search job engine.
module kal_srch_cover
  import kal_pkg::*;
  import kal_srch_pkg::*;
(
    input logic                                            clk,
    input logic                                            rst_n,
    input logic                                            i_deadline,
    input logic                                            i_abort,
    input logic                                            i_core_idle,
    input logic                                            o_job_done,
    input job_status_e                                     o_job_status,
    input logic        [         COUNT_W-1:0]              o_hit_count,
    input logic        [ATT_STATUS_COUNT-1:0][COUNT_W-1:0] o_status_count
);
  // COVER POINTS
  srch_deadline_while_decoding :
  cover property (@(posedge clk) disable iff (!rst_n) i_deadline && !i_core_idle);
  srch_abort_while_decoding :
  cover property (@(posedge clk) disable iff (!rst_n) i_abort && !i_core_idle);
  srch_duplicate :
  cover property (@(posedge clk) disable iff (!rst_n) o_job_done && o_status_count[ATT_DUPLICATE] != '0);
  srch_skipped :
  cover property (@(posedge clk) disable iff (!rst_n) o_job_done && o_status_count[ATT_SKIPPED] != '0);
  srch_all_zero :
  cover property (@(posedge clk) disable iff (!rst_n) o_job_done && o_status_count[ATT_ALL_ZERO] != '0);
  srch_erased :
  cover property (@(posedge clk) disable iff (!rst_n) o_job_done && o_status_count[ATT_ERASED] != '0);
  srch_malformed_attempt :
  cover property (@(posedge clk) disable iff (!rst_n) o_job_done && o_status_count[ATT_MALFORMED] != '0);
  srch_48_hits :
  cover property (@(posedge clk) disable iff (!rst_n) o_job_done && o_hit_count == COUNT_W'(CAND_MAX));
  srch_job_aborted :
  cover property (@(posedge clk) disable iff (!rst_n) o_job_done && o_job_status == JOB_ABORTED);
endmodule

bind kal_srch kal_srch_cover u_kal_srch_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .i_deadline    (i_deadline),
    .i_abort       (i_abort),
    .i_core_idle   (i_core_idle),
    .o_job_done    (o_job_done),
    .o_job_status  (o_job_status),
    .o_hit_count   (o_hit_count),
    .o_status_count(o_status_count)
);
