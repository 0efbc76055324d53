// Slot ingest into two LLR banks with bank states, bank locks and per-CCE magnitude sums.
module kal_llr_bank
  import kal_pkg::*;
  import kal_llr_pkg::*;
(
    input  logic                                                   clk,
    input  logic                                                   rst_n,
    input  logic                                                   i_tvalid,
    output logic                                                   o_tready,
    input  logic        [LLRS_PER_BEAT*PORT_LLR_W-1:0]             i_tdata,
    input  logic        [           LLRS_PER_BEAT-1:0]             i_tkeep,
    input  logic                                                   i_tlast,
    input  logic        [                  SLOT_W-1:0]             i_tuser,
    output logic        [                   BANKS-1:0]             o_ram_write,
    output logic        [             BANK_ADDR_W-1:0]             o_ram_addr,
    output llr_t        [           LLRS_PER_BEAT-1:0]             o_ram_data,
    input  logic                                                   i_sum_bank,
    input  logic        [                   CCE_W-1:0]             i_sum_cce,
    output logic        [               CCE_SUM_W-1:0]             o_sum,
    input  logic                                                   i_lock_req,
    input  logic        [                  SLOT_W-1:0]             i_lock_slot,
    output logic                                                   o_lock_valid,
    output logic                                                   o_lock_bank,
    output logic        [                     CCE_W:0]             o_lock_cces,
    output logic                                                   o_lock_stale,
    input  logic        [                   BANKS-1:0]             i_expire,
    output bank_state_e [                   BANKS-1:0]             o_bank_state,
    output logic        [                   BANKS-1:0][SLOT_W-1:0] o_bank_slot,
    output logic        [                   BANKS-1:0][   CCE_W:0] o_bank_cces,
    output logic        [                   BANKS-1:0]             o_bank_in_use,
    output logic        [                   BANKS-1:0]             o_bank_fill,
    output logic        [                   BANKS-1:0]             o_bank_done,
    output logic                                                   o_llr_active,
    output logic                                                   o_beat_dropped,
    output logic                                                   o_overflow
);

  localparam int unsigned PAIR_BEATS = 2 * CCE_LLRS / LLRS_PER_BEAT;  // 27 beats hold two CCEs
  localparam int unsigned PAIR_POS_W = 5;
  localparam int unsigned SPLIT_POS = PAIR_BEATS / 2;  // beat 13 ends one CCE at lane 4
  localparam int unsigned HALF_LANES = LLRS_PER_BEAT / 2;
  localparam int unsigned HALF_SUM_W = MAG_W + 2;
  localparam int unsigned SUM_ENTRIES = BANKS * CCES_PER_BANK;
  localparam int unsigned SUM_ADDR_W = CCE_W + 1;
  localparam int unsigned SUM_GROUPS = 16;
  localparam int unsigned GROUP_WORDS = SUM_ENTRIES / SUM_GROUPS;
  localparam int unsigned WORD_SEL_W = $clog2(GROUP_WORDS);
  localparam int unsigned GROUP_SEL_W = SUM_ADDR_W - WORD_SEL_W;

  // BANK STATE
  bank_state_e [        BANKS-1:0]                 state_r;
  bank_state_e [        BANKS-1:0]                 state_nxt;
  logic        [        BANKS-1:0][    SLOT_W-1:0] slot_r;
  logic        [        BANKS-1:0][    SLOT_W-1:0] slot_nxt;
  logic        [        BANKS-1:0][       CCE_W:0] cces_r;
  logic        [        BANKS-1:0][       CCE_W:0] cces_nxt;
  logic                                            newest_r;  // bank completed last
  logic                                            newest_nxt;
  logic                                            lock_valid_r;
  logic                                            lock_valid_nxt;
  logic                                            lock_new_r;  // lock granted in the last cycle
  logic                                            lock_new_nxt;
  logic                                            lock_bank_r;
  logic                                            lock_bank_nxt;
  logic        [        BANKS-1:0]                 lock_stale_r;  // banks with a later slot than the request
  logic        [        BANKS-1:0]                 lock_stale_nxt;

  // PACKET STATE
  logic                                            in_packet_r;
  logic                                            in_packet_nxt;
  logic                                            fill_bank_r;
  logic                                            fill_bank_nxt;
  logic        [  BANK_ADDR_W-1:0]                 beat_count_r;
  logic        [  BANK_ADDR_W-1:0]                 beat_count_nxt;
  logic        [   PAIR_POS_W-1:0]                 pair_pos_r;
  logic        [   PAIR_POS_W-1:0]                 pair_pos_nxt;
  logic        [          CCE_W:0]                 cce_count_r;  // complete CCEs of the packet
  logic        [          CCE_W:0]                 cce_count_nxt;

  // BEAT REGISTER
  logic                                            beat_write_r;
  logic                                            beat_first_r;
  logic                                            beat_bank_r;
  logic        [  BANK_ADDR_W-1:0]                 beat_addr_r;
  logic        [   PAIR_POS_W-1:0]                 beat_pos_r;
  logic        [        CCE_W-1:0]                 beat_cce_r;
  logic        [LLRS_PER_BEAT-1:0][PORT_LLR_W-1:0] beat_data_r;
  logic        [LLRS_PER_BEAT-1:0]                 beat_keep_r;

  // SUMS
  logic        [    CCE_SUM_W-1:0]                 acc_r;
  logic        [    CCE_SUM_W-1:0]                 acc_nxt;
  logic        [    CCE_SUM_W-1:0]                 acc;
  logic        [   HALF_SUM_W-1:0]                 low_sum;
  logic        [   HALF_SUM_W-1:0]                 high_sum;
  logic                                            sum_write;
  logic        [    CCE_SUM_W-1:0]                 sum_value;
  logic                                            sum_write_r;
  logic        [    CCE_SUM_W-1:0]                 sum_value_r;
  logic        [   SUM_ADDR_W-1:0]                 sum_addr_r;
  logic        [  SUM_ENTRIES-1:0]                 sum_wr_en;
  logic        [  SUM_ENTRIES-1:0][ CCE_SUM_W-1:0] sum_wr_data;
  logic        [  SUM_ENTRIES-1:0][ CCE_SUM_W-1:0] sum_words;
  logic        [   SUM_ADDR_W-1:0]                 sum_read_addr;
  logic        [   SUM_GROUPS-1:0][ CCE_SUM_W-1:0] group_sum;
  logic        [   SUM_GROUPS-1:0][ CCE_SUM_W-1:0] group_sum_r;
  logic        [  GROUP_SEL_W-1:0]                 group_sel_r;

  logic                                            accept;
  logic                                            accept_first;
  logic                                            accept_last;
  logic                                            drop;
  logic                                            overflow_seen_r;
  logic                                            overflow_seen_nxt;
  logic        [        BANKS-1:0]                 bank_free;
  logic        [        BANKS-1:0]                 in_use;
  logic                                            take_valid;
  logic                                            take_bank;
  logic        [   PAIR_POS_W-1:0]                 pos;
  logic        [          CCE_W:0]                 cce_count;
  logic        [        BANKS-1:0]                 lock_match;
  logic        [        BANKS-1:0][    SLOT_W-1:0] slot_ahead;
  llr_t        [LLRS_PER_BEAT-1:0]                 beat_llr;

  // BANK SELECTION
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      in_use[b]    = lock_valid_r && lock_bank_r == 1'(b);
      bank_free[b] = (state_r[b] == BANK_EMPTY || state_r[b] == BANK_EXPIRED) && !in_use[b];
    end

    take_valid = 1'b1;
    if (&bank_free) take_bank = !newest_r;
    else if (bank_free[0]) take_bank = 1'b0;
    else if (bank_free[1]) take_bank = 1'b1;
    else begin
      take_bank  = !newest_r;
      take_valid = state_r[!newest_r] == BANK_READY && !in_use[!newest_r];
    end
  end

  assign o_tready     = rst_n && (in_packet_r || take_valid);
  assign accept       = i_tvalid && o_tready;
  assign accept_first = accept && !in_packet_r;
  assign accept_last  = accept && i_tlast;
  assign drop         = accept && in_packet_r && beat_count_r == BANK_ADDR_W'(BANK_BEATS);

  // PACKET TRACKING
  // Complete CCEs are counted at the port, so the bank is READY with its count right after the tlast handshake.
  always_comb begin
    in_packet_nxt     = in_packet_r;
    fill_bank_nxt     = fill_bank_r;
    beat_count_nxt    = beat_count_r;
    overflow_seen_nxt = overflow_seen_r;
    pos               = accept_first ? '0 : pair_pos_r;
    cce_count         = accept_first ? '0 : cce_count_r;
    pair_pos_nxt      = pair_pos_r;
    cce_count_nxt     = cce_count_r;

    if (accept) begin
      in_packet_nxt = !i_tlast;
      if (accept_first) begin
        fill_bank_nxt     = take_bank;
        overflow_seen_nxt = 1'b0;
      end
      if (drop) begin
        overflow_seen_nxt = 1'b1;
      end else begin
        beat_count_nxt = (accept_first ? '0 : beat_count_r) + 1'b1;
        pair_pos_nxt   = (pos == PAIR_POS_W'(PAIR_BEATS - 1)) ? '0 : pos + 1'b1;
        cce_count_nxt  = cce_count;
        if (pos == PAIR_POS_W'(SPLIT_POS) || pos == PAIR_POS_W'(PAIR_BEATS - 1)) begin
          cce_count_nxt = cce_count + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_packet_r     <= 1'b0;
      fill_bank_r     <= 1'b0;
      beat_count_r    <= '0;
      overflow_seen_r <= 1'b0;
      pair_pos_r      <= '0;
      cce_count_r     <= '0;
      beat_write_r    <= 1'b0;
      beat_first_r    <= 1'b0;
    end else begin
      in_packet_r     <= in_packet_nxt;
      fill_bank_r     <= fill_bank_nxt;
      beat_count_r    <= beat_count_nxt;
      overflow_seen_r <= overflow_seen_nxt;
      pair_pos_r      <= pair_pos_nxt;
      cce_count_r     <= cce_count_nxt;
      beat_write_r    <= accept && !drop;
      beat_first_r    <= accept_first;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      beat_bank_r <= accept_first ? take_bank : fill_bank_r;
      beat_addr_r <= accept_first ? '0 : beat_count_r;
      beat_pos_r  <= pos;
      beat_cce_r  <= cce_count[CCE_W-1:0];
      beat_data_r <= i_tdata;
      beat_keep_r <= i_tkeep;
    end
  end

  // SIGN-MAGNITUDE CONVERSION
  always_comb begin
    for (int l = 0; l < LLRS_PER_BEAT; l++) begin
      beat_llr[l] = '0;
      if (beat_keep_r[l]) begin
        beat_llr[l].sign = beat_data_r[l][PORT_LLR_W-1];
        if (beat_data_r[l] == {1'b1, {(PORT_LLR_W - 1) {1'b0}}}) begin
          beat_llr[l].mag = MAG_W'(MAG_MAX);
        end else if (beat_data_r[l][PORT_LLR_W-1]) begin
          beat_llr[l].mag = MAG_W'(-beat_data_r[l]);
        end else begin
          beat_llr[l].mag = beat_data_r[l][MAG_W-1:0];
        end
      end
    end
  end

  assign o_ram_addr = beat_addr_r;
  assign o_ram_data = beat_llr;

  always_comb begin
    for (int b = 0; b < BANKS; b++) o_ram_write[b] = beat_write_r && beat_bank_r == 1'(b);
  end

  // CCE SUMS
  // CCE 2p covers beats 0..12 and lanes 0..3 of beat 13 of pair p, CCE 2p+1 the rest.
  always_comb begin
    low_sum  = '0;
    high_sum = '0;
    for (int l = 0; l < HALF_LANES; l++) begin
      low_sum  = low_sum + HALF_SUM_W'(beat_llr[l].mag);
      high_sum = high_sum + HALF_SUM_W'(beat_llr[l+HALF_LANES].mag);
    end

    acc       = beat_first_r ? '0 : acc_r;
    acc_nxt   = acc_r;
    sum_write = 1'b0;
    sum_value = acc + CCE_SUM_W'(low_sum);
    if (beat_write_r) begin
      if (beat_pos_r == PAIR_POS_W'(SPLIT_POS)) begin
        sum_write = 1'b1;
        acc_nxt   = CCE_SUM_W'(high_sum);
      end else if (beat_pos_r == PAIR_POS_W'(PAIR_BEATS - 1)) begin
        sum_write = 1'b1;
        sum_value = acc + CCE_SUM_W'(low_sum) + CCE_SUM_W'(high_sum);
        acc_nxt   = '0;
      end else begin
        acc_nxt = acc + CCE_SUM_W'(low_sum) + CCE_SUM_W'(high_sum);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc_r       <= '0;
      sum_write_r <= 1'b0;
    end else begin
      acc_r       <= acc_nxt;
      sum_write_r <= sum_write;
    end
  end

  // The finished sum is registered before it fans out to the 256 entries. It lands two cycles
  // after its beat, still before a job can lock the bank and scan it.
  always_ff @(posedge clk) begin
    if (sum_write) begin
      sum_value_r <= sum_value;
      sum_addr_r  <= {beat_bank_r, beat_cce_r};
    end
  end

  always_comb begin
    for (int w = 0; w < SUM_ENTRIES; w++) begin
      sum_wr_en[w]   = sum_write_r && SUM_ADDR_W'(w) == sum_addr_r;
      sum_wr_data[w] = sum_value_r;
    end
  end

  // SUM READ
  // The array is read in two stages, because a single 256-word multiplexer with its wires across the whole array
  // does not fit one cycle after placement. Each group of 16 words is read into its own register and the group is
  // selected in the next cycle, so o_sum is the word addressed one cycle earlier.
  assign sum_read_addr = {i_sum_bank, i_sum_cce};

  for (genvar g = 0; g < SUM_GROUPS; g++) begin : g_sums
    kal_regarray #(
        .WIDTH     (CCE_SUM_W),
        .DEPTH     (GROUP_WORDS),
        .READ_PORTS(1)
    ) u_sums (
        .clk      (clk),
        .rst_n    (rst_n),
        .i_wr_en  (sum_wr_en[g*GROUP_WORDS+:GROUP_WORDS]),
        .i_wr_data(sum_wr_data[g*GROUP_WORDS+:GROUP_WORDS]),
        .i_rd_addr(sum_read_addr[WORD_SEL_W-1:0]),
        .o_rd_data(group_sum[g]),
        .o_words  (sum_words[g*GROUP_WORDS+:GROUP_WORDS])
    );
  end

  always_ff @(posedge clk) begin
    group_sum_r <= group_sum;
    group_sel_r <= sum_read_addr[SUM_ADDR_W-1:WORD_SEL_W];
  end

  assign o_sum = group_sum_r[group_sel_r];

  // BANK STATES
  // A packet start wins over a lock request in the same cycle, and so does an expiry. The stale answer also leaves
  // out a bank whose expiry arrives with the answer, as kal_jobq refuses a grant in that cycle, so a tick takes a
  // bank out of matching and out of the later-slot rule in the same cycle.
  // A lock whose bank expires in the lock's first cycle is dropped in the next cycle, because kal_jobq refuses that
  // grant. Kept, it would hold the EXPIRED bank in use and send a new packet onto the older READY bank.
  always_comb begin
    state_nxt      = state_r;
    slot_nxt       = slot_r;
    cces_nxt       = cces_r;
    newest_nxt     = newest_r;
    lock_valid_nxt = lock_valid_r;
    lock_new_nxt   = 1'b0;
    lock_bank_nxt  = lock_bank_r;
    lock_stale_nxt = '0;

    for (int b = 0; b < BANKS; b++) begin
      lock_match[b] = state_r[b] == BANK_READY && slot_r[b] == i_lock_slot && !i_expire[b]
          && !(accept_first && take_bank == 1'(b));
      slot_ahead[b] = slot_r[b] - i_lock_slot;
      if ((state_r[b] == BANK_FILLING || (state_r[b] == BANK_READY && !i_expire[b])) && slot_ahead[b] != '0
          && !slot_ahead[b][SLOT_W-1]) begin
        lock_stale_nxt[b] = i_lock_req && !lock_valid_r;
      end
      if (i_expire[b] && state_r[b] == BANK_READY) state_nxt[b] = BANK_EXPIRED;
    end

    if (accept_first) begin
      state_nxt[take_bank] = BANK_FILLING;
      slot_nxt[take_bank]  = i_tuser;
      cces_nxt[take_bank]  = '0;
    end

    if (accept_last) begin
      state_nxt[fill_bank_nxt] = BANK_READY;
      cces_nxt[fill_bank_nxt]  = cce_count_nxt;
      newest_nxt               = fill_bank_nxt;
    end

    if (!i_lock_req || (lock_new_r && i_expire[lock_bank_r])) begin
      lock_valid_nxt = 1'b0;
    end else if (!lock_valid_r && |lock_match) begin
      lock_valid_nxt = 1'b1;
      lock_new_nxt   = 1'b1;
      lock_bank_nxt  = (&lock_match) ? newest_r : lock_match[1];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < BANKS; b++) state_r[b] <= BANK_EMPTY;
      slot_r       <= '0;
      cces_r       <= '0;
      newest_r     <= 1'b1;
      lock_valid_r <= 1'b0;
      lock_new_r   <= 1'b0;
      lock_bank_r  <= 1'b0;
      lock_stale_r <= '0;
    end else begin
      state_r      <= state_nxt;
      slot_r       <= slot_nxt;
      cces_r       <= cces_nxt;
      newest_r     <= newest_nxt;
      lock_valid_r <= lock_valid_nxt;
      lock_new_r   <= lock_new_nxt;
      lock_bank_r  <= lock_bank_nxt;
      lock_stale_r <= lock_stale_nxt;
    end
  end

  // OUTPUTS
  assign o_lock_valid   = lock_valid_r;
  assign o_lock_bank    = lock_bank_r;
  assign o_lock_cces    = cces_r[lock_bank_r];
  assign o_lock_stale   = |(lock_stale_r & ~i_expire);
  assign o_bank_state   = state_r;
  assign o_bank_slot    = slot_r;
  assign o_bank_cces    = cces_r;
  assign o_bank_in_use  = in_use;
  assign o_llr_active   = in_packet_r;
  assign o_beat_dropped = drop;
  assign o_overflow     = drop && !overflow_seen_r;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      o_bank_fill[b] = accept_first && take_bank == 1'(b);
      o_bank_done[b] = accept_last && fill_bank_nxt == 1'(b);
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n)
      in_packet_r == (state_r[0] == BANK_FILLING || state_r[1] == BANK_FILLING));
  assert property (@(posedge clk) disable iff (!rst_n) !(state_r[0] == BANK_FILLING && state_r[1] == BANK_FILLING));
  assert property (@(posedge clk) disable iff (!rst_n) in_packet_r |-> state_r[fill_bank_r] == BANK_FILLING);
  assert property (@(posedge clk) disable iff (!rst_n)
      accept_first |-> state_r[take_bank] != BANK_FILLING && !in_use[take_bank]);
  assert property (@(posedge clk) disable iff (!rst_n)
      accept_first && state_r[take_bank] == BANK_READY |-> state_r[!take_bank] == BANK_READY && newest_r != take_bank);
  assert property (@(posedge clk) disable iff (!rst_n) lock_valid_r && $past(
      lock_valid_r
  ) |-> state_r[lock_bank_r] inside {BANK_READY, BANK_EXPIRED});
  assert property (@(posedge clk) disable iff (!rst_n)
      !lock_valid_r && lock_valid_nxt |-> state_r[lock_bank_nxt] == BANK_READY);
  assert property (@(posedge clk) disable iff (!rst_n) lock_valid_r && state_r[lock_bank_r] == BANK_EXPIRED |-> $past(
      lock_valid_r && !lock_new_r
  ));
  assert property (@(posedge clk) disable iff (!rst_n) beat_count_r <= BANK_ADDR_W'(BANK_BEATS));
  assert property (@(posedge clk) disable iff (!rst_n) cce_count_r <= (CCE_W + 1)'(CCES_PER_BANK));
  assert property (@(posedge clk) disable iff (!rst_n) beat_write_r |-> 32'(beat_addr_r) < BANK_BEATS);

  logic [CCE_SUM_W-1:0] addressed_sum;

  assign addressed_sum = sum_words[sum_read_addr];

  initial begin
    assert (SUM_ENTRIES % SUM_GROUPS == 0 && (1 << WORD_SEL_W) == GROUP_WORDS)
    else $fatal(1, "kal_llr_bank: sum groups must split the array evenly");
  end

  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> o_sum == $past(addressed_sum));
`endif

endmodule
