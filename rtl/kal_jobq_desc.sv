// Descriptor field decode and job-level checks.
module kal_jobq_desc
  import kal_pkg::*;
  import kal_jobq_pkg::*;
  import kal_regs_pkg::RING_HIGH;
(
    input logic [DESC_BEATS*AXI_DATA_W-1:0] i_desc,
    input logic                             i_ring,

    output logic        [           31:0] o_tag,
    output logic        [            3:0] o_mode,
    output logic        [BEAT_ADDR_W-1:0] o_result_addr,
    output job_status_e                   o_verdict,         // JOB_OK or JOB_MALFORMED
    output logic                          o_is_decode,
    output decode_job_t                   o_job,             // configuration fields are zero
    output logic        [     SLOT_W-1:0] o_slot,
    output logic        [BEAT_ADDR_W-1:0] o_cand_addr,
    output logic        [ATT_COUNT_W-1:0] o_attempts,        // records of a decode job that is not malformed
    output logic        [BEAT_ADDR_W-1:0] o_pay_addr,
    output logic        [  PAY_IDX_W-1:0] o_pay_words,
    output logic        [    A_UCI_W-1:0] o_uci_a,
    output logic        [        E_W-1:0] o_uci_e,
    output logic                          o_uci_two_blocks,
    output logic        [    A_UCI_W-1:0] o_uci_k,           // K of one code block
    output logic        [    LOG_N_W-1:0] o_uci_log2_n       // explicit N, 0 for an N field of 0
);

  localparam int unsigned UCI_A_MIN = 12;
  localparam int unsigned UCI_A_CRC6_MAX = 19;
  localparam int unsigned UCI_CRC6 = 6;
  localparam int unsigned UCI_CRC11 = 11;
  localparam int unsigned UCI_PC_BITS = 3;
  localparam int unsigned UCI_SEG_A = 1013;
  localparam int unsigned UCI_SEG_A_LONG_E = 360;
  localparam int unsigned UCI_SEG_E = 1088;
  localparam int unsigned PBCH_FIRST_CCE_MAX = 120;
  localparam int unsigned CELL_ID_MAX = 1007;

  function automatic logic [7:0] desc_byte(input int unsigned offset);
    return i_desc[8*offset+:8];
  endfunction

  function automatic logic [15:0] desc_half(input int unsigned offset);
    return {desc_byte(offset + 1), desc_byte(offset)};
  endfunction

  function automatic logic [BEAT_ADDR_W-1:0] desc_addr(input int unsigned offset);
    return i_desc[8*offset+BEAT_LSB+:BEAT_ADDR_W];
  endfunction

  // COMMON HEADER
  logic [3:0] mode;
  logic [1:0] list_code;
  logic       mode_pdcch;
  logic       mode_pbch;
  logic       mode_uci;

  assign mode          = desc_byte(4) [3:0];
  assign list_code     = desc_byte(5) [1:0];
  assign mode_pdcch    = mode == MODE_PDCCH;
  assign mode_pbch     = mode == MODE_PBCH;
  assign mode_uci      = mode == MODE_UCI;
  assign o_tag         = {desc_half(2), desc_half(0)};
  assign o_mode        = mode;
  assign o_result_addr = desc_addr(8);
  assign o_is_decode   = mode_pdcch || mode_pbch;

  // PDCCH AND PBCH FIELDS
  logic [7:0] rnti_count;
  logic [7:0] cand_count;
  logic [7:0] pbch_first_cce;
  logic [7:0] pbch_l_max;
  logic [15:0] cell_id;
  logic pdcch_ok;
  logic pbch_ok;

  assign rnti_count = desc_byte(6);
  assign cand_count = desc_byte(7);
  assign pbch_first_cce = desc_byte(6);
  assign pbch_l_max = desc_byte(7);
  assign cell_id = desc_half(18);

  assign pdcch_ok = rnti_count != '0 && rnti_count <= 8'(RNTI_MAX) && cand_count <= 8'(CAND_MAX);
  assign pbch_ok = pbch_first_cce <= 8'(PBCH_FIRST_CCE_MAX) && (pbch_l_max == 8'd4 || pbch_l_max == 8'd8 ||
                                                                   pbch_l_max == 8'd64) && cell_id <= 16'(CELL_ID_MAX);

  always_comb begin
    o_job            = '0;
    o_job.mode       = job_mode_e'(mode);
    o_job.list_log2  = list_code;
    o_job.rnti_count = rnti_count[3:0];
    for (int r = 0; r < RNTI_MAX; r++) o_job.rnti[r] = desc_half(32 + 2 * r);
    for (int s = 0; s < SCRAMBLE_IDS; s++) begin
      o_job.scramble[s].n_id   = desc_half(48 + 4 * s);
      o_job.scramble[s].n_rnti = desc_half(50 + 4 * s);
    end
    o_job.cand_count     = mode_pbch ? (ATT_IDX_W + 1)'(1) : cand_count[ATT_IDX_W:0];
    o_job.pbch_first_cce = pbch_first_cce[CCE_W-1:0];
    o_job.pbch_l_max     = pbch_l_max[L_MAX_PBCH_W-1:0];
    o_job.pbch_n_id_cell = cell_id[CELL_ID_W-1:0];
    o_job.pbch_ssb_index = desc_byte(20) [SSB_INDEX_W-1:0];
  end

  assign o_slot      = mode_pbch ? desc_half(16) : desc_half(24);
  assign o_cand_addr = desc_addr(16);
  assign o_attempts  = o_job.cand_count;

  // UCI FIELDS
  // The number of code blocks is decided from A and the E field alone, ahead of the E and N checks.
  logic [       15:0] uci_a;
  logic [       15:0] uci_e;
  logic [       15:0] uci_n;
  logic               a_ok;
  logic               crc6;
  logic [       15:0] k_crc;
  logic [       15:0] k_block;  // K_r of each of two code blocks
  logic [       15:0] k_pc;
  logic [       15:0] e_min;
  logic               two_blocks;
  logic               e_ok;
  logic               n_pow2;
  logic               n_ok;
  logic [LOG_N_W-1:0] n_log2;

  assign uci_a = desc_half(24);
  assign uci_e = desc_half(26);
  assign uci_n = desc_half(28);
  assign a_ok = uci_a >= 16'(UCI_A_MIN) && uci_a <= 16'(A_MAX_UCI);
  assign crc6 = uci_a <= 16'(UCI_A_CRC6_MAX);
  assign k_crc = uci_a + (crc6 ? 16'(UCI_CRC6) : 16'(UCI_CRC11));
  assign two_blocks = uci_a >= 16'(UCI_SEG_A) || (uci_a >= 16'(UCI_SEG_A_LONG_E) && uci_e >= 16'(UCI_SEG_E));
  assign k_block = ((uci_a + 16'd1) >> 1) + 16'(UCI_CRC11);
  assign k_pc = two_blocks ? k_block : k_crc + (crc6 ? 16'(UCI_PC_BITS) : 16'd0);
  assign e_min = two_blocks ? k_block << 1 : k_pc;
  assign e_ok = uci_e >= e_min && uci_e <= 16'(E_MAX_UL);

  always_comb begin
    n_pow2 = 1'b0;
    n_log2 = '0;
    for (int n = LOG_N_MIN; n <= LOG_N_MAX_UL; n++) begin
      if (uci_n == 16'(1 << n)) begin
        n_pow2 = 1'b1;
        n_log2 = LOG_N_W'(n);
      end
    end
  end

  assign n_ok = uci_n == '0 || (n_pow2 && uci_n >= k_pc);
  assign o_pay_addr = desc_addr(16);
  assign o_pay_words = PAY_IDX_W'((uci_a + 16'(AXI_DATA_W - 1)) >> 6);
  assign o_uci_a = uci_a[A_UCI_W-1:0];
  assign o_uci_e = uci_e[E_W-1:0];
  assign o_uci_two_blocks = two_blocks;
  assign o_uci_k = two_blocks ? k_block[A_UCI_W-1:0] : k_crc[A_UCI_W-1:0];
  assign o_uci_log2_n = n_log2;

  // JOB-LEVEL CHECKS
  always_comb begin
    o_verdict = JOB_OK;
    if (i_ring == 1'(RING_HIGH)) begin
      if (!o_is_decode || list_code == '0) o_verdict = JOB_MALFORMED;
      else if (mode_pdcch && !pdcch_ok) o_verdict = JOB_MALFORMED;
      else if (mode_pbch && !pbch_ok) o_verdict = JOB_MALFORMED;
    end else begin
      if (!mode_uci || !a_ok) o_verdict = JOB_MALFORMED;
      else if (!e_ok || !n_ok) o_verdict = JOB_MALFORMED;
    end
  end

endmodule
