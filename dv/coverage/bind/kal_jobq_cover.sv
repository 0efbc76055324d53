// Cover points of the job queue.
module kal_jobq_cover
  import kal_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        i_abort,
    input logic        o_waiting,
    input logic        o_job_retire,
    input job_status_e o_job_status,
    input logic        o_job_result_error,
    input logic        o_fetch_error,
    input logic        o_srch_deadline,
    input logic        m_axi_arvalid,
    input logic        m_axi_arready,
    input logic        m_axi_awvalid,
    input logic        m_axi_awready
);
  // COVER POINTS
  jobq_malformed :
  cover property (@(posedge clk) disable iff (!rst_n) o_job_retire && o_job_status == JOB_MALFORMED);
  jobq_stale_slot :
  cover property (@(posedge clk) disable iff (!rst_n) o_job_retire && o_job_status == JOB_STALE_SLOT);
  jobq_aborted :
  cover property (@(posedge clk) disable iff (!rst_n) o_job_retire && o_job_status == JOB_ABORTED);
  jobq_abort_waiting :
  cover property (@(posedge clk) disable iff (!rst_n) i_abort && o_waiting);
  jobq_fetch_error :
  cover property (@(posedge clk) disable iff (!rst_n) o_fetch_error);
  jobq_result_write_error :
  cover property (@(posedge clk) disable iff (!rst_n) o_job_result_error);
  jobq_deadline :
  cover property (@(posedge clk) disable iff (!rst_n) o_srch_deadline);
  jobq_read_stall :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid && !m_axi_arready);
  jobq_write_stall :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid && !m_axi_awready);
endmodule

bind kal_jobq kal_jobq_cover u_kal_jobq_cover (
    .clk               (clk),
    .rst_n             (rst_n),
    .i_abort           (i_abort),
    .o_waiting         (o_waiting),
    .o_job_retire      (o_job_retire),
    .o_job_status      (o_job_status),
    .o_job_result_error(o_job_result_error),
    .o_fetch_error     (o_fetch_error),
    .o_srch_deadline   (o_srch_deadline),
    .m_axi_arvalid     (m_axi_arvalid),
    .m_axi_arready     (m_axi_arready),
    .m_axi_awvalid     (m_axi_awvalid),
    .m_axi_awready     (m_axi_awready)
);
