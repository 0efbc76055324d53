Kalmia-SCL design
=================

Kalmia-SCL is one synchronous block on a single 96 MHz clock with one synchronous active-low reset. Software posts
jobs into two descriptor rings, the block fetches them over its AXI4 manager, decodes PDCCH and PBCH from LLRs that
arrive on its AXI4-Stream input, encodes UCI onto its AXI4-Stream output, and writes one result record per job. This
note describes how each unit does its part. What is visible at the ports, in the registers and in memory is specified in
the interface specification, and this note does not repeat it.

.. code-block:: text

    s_axil --> kal_regs -- config, counters, slot tick, irq
    m_axi  <-> kal_jobq -- job --> kal_srch -- attempt --> kal_cons -- tables ----------------+
                 ^                   |  '---------------> kal_llr_in --> kal_rrec --+          |
                 | records, hits     |                    ^ s_axis_llr              v          v
                 '------------------ <-- outcome -- kal_core (kal_dec, kal_tree, kal_leaf, kal_sort, kal_list)
                 '-- UCI job --> kal_enc --> m_axis_uci

Every decode attempt of a job passes through one pipeline. While attempt i decodes in kal_core, kal_srch prepares
attempt i + 1: kal_cons builds its construction tables, kal_llr_in reads its CCEs out normalized, and kal_rrec
descrambles and recovers its channel LLRs into the spare half of a double buffer. The next attempt starts with a swap of
both double buffers.

The design rule is that a reset clears every control register, which covers states, counters, addresses, modes, valid
and used flags, and the request parameters that steer them. Data words (LLRs, payload bits, sums, products and table
words) are not reset, and neither are the fields that travel through a pipeline or FIFO beside a reset valid. Each of
these is written before it is read or is read only while its valid is set, so that no output or decision depends on an
initial value.

We keep every LLR store and the f/g datapath in sign-magnitude, following the separated-sign argument of the low-power
FIR paper (section II.C), because noise-only candidates keep these values near zero, where two's complement toggles every
bit. Leaf metrics are summed in balanced carry-save trees (section II.B of the same paper).

Figures in this note are from synthesis with yosys and abc against the IHP SG13G2 slow-corner library
(sg13g2_stdcell_slow_1p08V_125C) and OpenSTA at 10.4 ns, before placement and without wire load, unless a section says
otherwise. Each figure names the command that measured it. The full-size figures of kal_rrec and kal_enc were
measured with the former unit constraints, whose 1.0 ns port delays make port paths about 1 ns better than the 2.0 ns
of ``syn/constraint.sdc`` that ``make synth-unit`` now reads.

Constant tables
---------------

The code construction constants are held in the package ``kal_tables_pkg``. It is written by
``rtl/gen_kal_tables.py`` and committed with it, and it is the only generated source. The generator
needs only Python 3 and NumPy. It holds the tables that 3GPP TS 38.212 prints and computes the
others. A test checks every entry against py3gpp 0.6.0, or against an independent construction
where py3gpp holds no such table, and checks that the committed package equals a fresh run of the
generator.

Each table is a packed array, so entry ``i`` is ``TABLE[i]``.

.. list-table::
   :header-rows: 1

   * - Table
     - Entries
     - Content
   * - ``RELIABILITY_Q``
     - 1024 x 10 bits
     - Reliability sequence of TS 38.212 Table 5.3.1.2-1, ``Q_0`` least reliable
   * - ``SUBBLOCK_P``
     - 32 x 5 bits
     - Sub-block interleaver pattern ``P(i)`` of TS 38.212 Table 5.4.1.1-1
   * - ``CRC_IL_PI_MAX``
     - 164 x 8 bits
     - CRC interleaver pattern of TS 38.212 Table 5.3.1.1-1
   * - ``CRC24C_ROW``
     - 164 x 24 bits
     - ``ROW(d) = x^(d+24) mod g_CRC24C(x)``, bit 23 is the first CRC bit
   * - ``CRC24C_POLY``, ``CRC11_POLY``, ``CRC6_POLY``
     - 1 each
     - Generator polynomials of TS 38.212 clause 5.1 without the leading term
   * - ``GOLD_OFFSET``
     - 16 x 13 bits
     - Sequence offsets served by the Gold tables (see below)
   * - ``GOLD_X1_STATE``
     - 16 x 31 bits
     - x1 state at ``n = 1600 + GOLD_OFFSET[o]``, bit ``i`` is ``x1(n + i)``
   * - ``GOLD_X2_JUMP``
     - 16 x 31 x 31 bits
     - x2 state at the same ``n`` from ``c_init``: ``x2(n + i) = ^(GOLD_X2_JUMP[o][i] & c_init)``
   * - ``PBCH_PAYLOAD_G``
     - 32 x 5 bits
     - PBCH payload interleaver pattern ``G(j)`` of TS 38.212 Table 7.1.1-1
   * - ``RECIP``
     - 64 x 15 bits
     - ``round(2^21 / (129 + 2f))``, half up, for the candidate normalization

The Gold tables let a descrambler start at any supported offset in one cycle, without running the
1600-step warm-up of TS 38.211 clause 5.2.1. Indices 0 to 7 give ``v x 864`` for PBCH descrambling
(TS 38.211 clause 7.3.3.1). Indices 8 to 11 give ``v x 29`` and indices 12 to 15 give ``v x 26`` for
PBCH payload scrambling with ``L_max`` of 4 or 8 and of 64 (TS 38.212 clause 7.1.2). PDCCH
descrambling uses index 0.

We check the tables against these peers:

- py3gpp for the reliability sequence, the sub-block pattern, the CRC interleaver, the CRC rows
  and polynomials (``nrCRCEncode`` on unit vectors), the Gold states (``nrPRBS`` with
  ``c_init`` of 0 and of every unit vector) and the PBCH payload pattern (the constant that
  ``nrBCH`` holds);
- a bit-by-bit run of the x1 and x2 registers of TS 38.211 clause 5.2.1 for the Gold states;
- exact fractions for ``RECIP``.

The values typed into the generator were taken from the standard's tables as py3gpp holds them,
so the py3gpp comparison guards the transcription, the packing and the computed tables. The
reliability sequence was also compared once against an independent transcription.

Memory wrappers
---------------

Every SRAM macro and every wide flop store sits behind a wrapper. The wrappers tie the BIST ports
off and ``A_DLY`` and ``B_DLY`` to 1.

.. list-table::
   :header-rows: 1

   * - Wrapper
     - Store
     - Read latency
   * - ``kal_ram_1p``
     - ``RM_IHPSG13_1P_2048x64_c2_bm_bist``, one port, bit mask
     - 2 cycles, read data registered in the wrapper
   * - ``kal_ram_2p``
     - ``RM_IHPSG13_2P_256x32_c2_bm_bist``, port A writes, port B reads, bit mask
     - 1 cycle, straight from the macro
   * - ``kal_regarray``
     - ``DEPTH`` flop words of ``WIDTH`` bits, one write enable per word
     - combinational, ``READ_PORTS`` read ports and the whole array

The 2048x64 macro has a slow-corner clock-to-output of about 9 ns against the 10.4 ns clock, so
``kal_ram_1p`` registers its output. A read issued in cycle ``t`` returns data in cycle ``t + 2``
with ``o_rvalid``, and reads can issue every cycle. ``o_rdata`` holds the last read word until the
next read completes. A write with ``i_req`` and ``i_we`` writes the bits set in ``i_wmask``.

The 256x32 macro's clock-to-output is about 5.3 ns, so ``kal_ram_2p`` passes its output through. A
read in cycle ``t`` returns data in cycle ``t + 1``, and the data holds until the next read. A read
and a write of the same word in one cycle is not allowed, and an assertion checks it.

``kal_regarray`` keeps wide stores in flops that synthesis never maps to a RAM. Each word has its
own write enable and write data, so a unit can write several words in one cycle. An address at or
above ``DEPTH`` reads zero. The words are data and are not reset.

For simulation we use our own behavioural models of both macros in ``dv/sim_models``. Their memory
starts from Verilator's random initial state. Lint and elaboration read the same models, and
Yosys keeps the macros as black boxes, as synthesis does.

LLR ingest and read-out (kal_llr_in)
------------------------------------

kal_llr_in takes each slot's packet from ``s_axis_llr`` into one of two
2048x64 SRAM banks and later reads candidates back out, normalized to 6-bit
sign-magnitude. It is split into kal_llr_bank (port, bank states, CCE sums)
and kal_llr_norm (read-out), with the two kal_ram_1p instances and their port
multiplexers in kal_llr_in.

Ingest
~~~~~~

A beat is registered at the port without any logic in front of the flops. In
the next cycle its bytes are saturated and converted to sign-magnitude, and
the word is written to the bank at the packet's beat index. ``tready`` is high
on every beat of a packet. On a first beat it is high only when a bank can be
taken, which depends on registered state alone, so no input reaches
``tready`` through logic other than ``rst_n``.

- A beat holds eight LLRs and a CCE holds 108, so 27 beats carry two CCEs.
  CCE 2p ends at lane 3 of beat 13 of the pair and CCE 2p + 1 at beat 26. We
  keep one running sum for the CCE being received and write it into a
  256-entry flop array (two banks of 128 sums of 14 bits) when the CCE ends.
  The sum path is a four-input adder per half beat.
- The sum array is 16 groups of 16 words. A read registers the addressed
  word of every group, and the group is selected from these registers in the
  next cycle, because a single 256-word multiplexer with its wires across
  the whole array does not fit one cycle after placement.
- The count of complete CCEs is kept at the port, so the bank is READY with
  its count in the cycle after its ``tlast`` handshake. The last beat and the
  last sum are written one cycle later, which is safe because a lock takes
  one cycle and a read-out starts no earlier than the cycle after it.
- Beats past 1,728 are accepted, not written and reported as dropped.

Bank states and locks
~~~~~~~~~~~~~~~~~~~~~

Each bank has a state (EMPTY, FILLING, READY, EXPIRED), the slot number of
its last packet and its CCE count. We record which bank completed last, which
serves both the "not filled last" rule and the "did not complete last" rule,
because a new packet is only placed while no bank is filling.

kal_jobq holds the bank of a decode job through a lock, from the grant until
kal_srch reports the job done, also while the job waits for the engine. A lock
request with the job's slot locks the READY bank of that slot in the next
cycle, the newer one when both match. While locked, the bank is shown as in use
and no packet may take it, so a packet that needs it waits with ``tready`` low.
A packet start and an expiry both win over a lock request for the same bank in
the same cycle. The lock port also reports a stale slot when a FILLING or
READY bank carries a later slot number (modular distance 1 to 32,767). The
stale answer is kept per bank and leaves out a bank whose expiry pulse arrives
with it, because kal_jobq refuses a grant in that cycle too. A tick then takes
a bank out of matching and out of the later-slot rule in the same cycle. For
the same reason a lock whose bank's expiry pulse arrives in the lock's first
cycle is released in the next cycle. The EXPIRED bank is then not in use while
kal_jobq drops its request, and a packet that starts in that cycle takes it.

Read-out
~~~~~~~~

A read-out runs in three phases, one candidate at a time.

1. Scan. One CCE sum per cycle is read from the flop array in two cycles
   and registered, then compared with ERASE_THR and accumulated. ERASE_THR
   and NORM_TARGET are sampled at the start. The verdict (ALL_ZERO, ERASED or
   go) is given AL + 3 cycles after the start. This is at most 19 cycles,
   well inside the decode of the previous attempt.
2. Scale. A leading-one detector and a shifter give e and f, the RECIP
   table gives the reciprocal, and T x RECIP is formed as two partial
   products on the upper and lower halves of RECIP, so no stage holds a full
   16x15 multiplier. M and sh - 1 are then held for the candidate.
3. Stream. Bank words are read one per cycle from word
   floor(27 x FIRST_CCE / 2) on. An
   odd first CCE starts at lane 4, so the words are realigned by half a word
   and one extra word is read. Lanes of erased CCEs and lanes past E are
   forced to +0 and the beat is registered. Each lane is then multiplied by M
   (7 x 18 bits) in one stage, and shifted by sh - 1, rounded and clamped to
   31 in the next. The erased CCE of a lane follows from a position counter
   that steps by eight and wraps at 108, so no division is needed.

The first beat leaves 11 cycles after the verdict (12 for an odd first CCE),
and the ceil(E / 8) beats follow back to back with no backpressure. An abort
returns the unit to idle in the next cycle. SRAM reads still in flight return
during the next candidate's scan and are ignored there.

Descrambling and rate recovery (kal_rrec)
-----------------------------------------

kal_rrec takes the eight read-out LLRs per cycle, descrambles them and builds
the N channel LLRs of the next attempt in the spare one of two channel
buffers. Each buffer is 64 words of eight 8-bit LLRs in flops. The core reads
the active buffer through two 64-LLR block ports with registered outputs, and
``i_swap`` at the core's attempt start exchanges the two.

Gold sequence
~~~~~~~~~~~~~

kal_gold holds x1 and x2 as 31-bit states in which bit i is x(n + i). At the
start it loads the x1 state and multiplies c_init by the x2 jump matrix for
offset 1600 + 864 v from kal_tables_pkg, which is 31 XOR trees of 31 inputs.
Each accepted beat then advances both registers by eight steps. The eight new
bits of each register only depend on bits 0 to 10 of the state, so the step
is two XOR levels. A sign is flipped when its Gold bit is 1 and its magnitude
is not zero, so zero stays +0.

Rate recovery
~~~~~~~~~~~~~

We turn the descrambled stream into a stream of y groups, each holding y
positions 8q to 8q + 7 with a lane mask.

- Repetition: group q counts up and wraps at N/8, and every write adds into
  the buffer with saturation at 127. The buffer starts at +0, so the first
  copy is the plain value and later copies add in increasing k.
- Shortening: group q = beat index, the buffer starts at +127, and positions
  m >= E are never written.
- Puncturing: the LLRs start at y position N - E, which need not be a
  multiple of eight. The group takes the last (N - E) mod 8 lanes of the
  previous beat and the first lanes of this one, starting at group
  (N - E) / 8. The buffer starts at +0, which covers the punctured positions.
  With N - E and E adding up to N, each beat yields exactly one group and no
  flush is needed.

The spare buffer is set in one cycle, the cycle after the start, to +127 for
shortening and +0 otherwise. The start is registered first because it fans
out to all 4,096 flops of the buffer.

Each lane of a group is mapped through J(n) = P(n >> (log2 N - 5)) x N/32 +
n mod N/32 with the 32-entry P table, so there is no search. For N >= 256 the
eight positions of a group fall in one channel word, in lane order. For N of
32 to 128 they fall in at most two words, which we checked for every group of
every N, and an assertion checks it. A group is therefore written through
two word ports. A slot crossbar
builds each port's word and lane mask from the eight lanes.

The mapping stage also decodes each port's word into a one-hot select over the
128 words of both buffers, with the active buffer's half held at zero, and
registers it. The write stage reads each port's old word as an AND-OR of the
selected words, merges or adds, and writes it back in the same cycle under the
same select. It never decodes an address or looks at the active buffer, so
no net of the stage drives more than 128 loads. Repeated copies of a word come
back four or more cycles apart (N/8 groups per pass), and neighbouring groups
that share a word see the update, since the read and the write sit in one
cycle. The fill enters through port 0's write data, so the fill flag drives
64 data bits and one enable per word.

Channel read port
~~~~~~~~~~~~~~~~~

The block numbers from the core are decoded and gated with the active buffer
bit into 16 one-hot selects per port, one per block of either buffer, before a
16-way AND-OR of 512 bits. Each select then drives one block, and the active
buffer bit drives only those 32 gates. The outputs are registered and valid
the cycle after ``i_chan_rd``, and held otherwise.

Nonzero count
~~~~~~~~~~~~~

After the last group is written we count the nonzero magnitudes of the spare
buffer in a pipeline of three registered steps:

- A one-hot block select steps through the spare buffer's blocks, one per
  cycle. The nonzero flags of the selected block's 64 lanes are registered,
  with lanes at or past N masked for N = 32.
- Eight 8-lane counts of 4 bits are formed as adder trees and registered.
- Their tree sum adds into the 10-bit count.

Under shortening we subtract N - E, because shortened positions hold +127. J
is a permutation, so this count over d equals NZ over y. ``o_done`` comes 6 +
N/64 cycles after the cycle of the last beat (7 at N = 32), with NZ and the
ERASED flag for NZ < K. kal_srch waits for ``o_done`` and needs no fixed
latency.

Costs and checks
~~~~~~~~~~~~~~~~

- The two buffers are 8,192 flops. Each buffer feeds the two 512-bit block
  multiplexers of the read port, two 128-way word multiplexers of the write
  stage and the 512 nonzero flags of the count.
- kal_rrec synthesizes to 61,109 cells (0.963 mm2) with 9,873 flops and
  meets 10.4 ns with +5.39 ns of setup slack after the timing step's
  high-fanout buffering (``make synth-unit TOP=kal_rrec``). The worst path
  runs from log2_n_r through the sub-block position and the one-hot decode
  into the write selects, 17 levels and 8 buffers. The write stage ends at
  +5.48 ns and the read port at +7.40 ns.
- The parameter LOG_N_MAX (7 to 9, default 9) sets the largest code that the
  channel buffers hold, for reduced builds. Each buffer then has
  2^LOG_N_MAX / 8 words in 2^LOG_N_MAX / 64 blocks, and the group index, the
  sub-block position and the one-hot word selects narrow with it. The logic per
  word and per block is the same, and the ports keep their full width. A block
  number past the buffer's blocks reads zero, and the start assertion checks
  that no attempt asks for a larger N. At LOG_N_MAX = 8 kal_rrec synthesizes to
  34,069 cells with +5.43 ns of setup slack
  (``make synth-unit TOP=kal_rrec PARAMS="LOG_N_MAX=8"``). kal_rrec leaves IDLE
  only on the start that loads its parameters, and asserts that a start comes
  only while it is idle.
- The critical paths of kal_llr_norm are the 7 x 18 lane multiplier and the
  half multiplier of the scale.
- Assertions check the stream handshake rules at the port, ``tready`` low in
  reset, the bank state rules (one bank filling, a packet never takes a
  filling or locked bank, a READY bank is only overwritten when it is the
  older one), the read-out bank being the locked bank, the read-out length
  (ceil(E / 8) beats, lanes past E zero), no input beats outside an attempt,
  one-hot write and count selects that never touch the active buffer, the two
  write ports on distinct words, and no swap while kal_rrec works or while the
  core reads.

Decoder schedule (kal_dec)
--------------------------

kal_dec walks the successive-cancellation tree depth first with 4-bit leaves and issues one f or g op per cycle to
kal_tree. It holds no list of ops and never searches the tables. The walk is fully described by the leaf index q and
a few counters:

- The attempt starts with f ops from the channel stage n = log2 N down to stage 3, then leaf 0.
- After leaf q, the next op is g at stage 3 + t, where t is the number of trailing ones of q. f ops follow down to
  stage 3, then leaf q + 1. The last leaf (q = N/4 - 1) issues no op.
- An op at source stage s takes ceil(2^(s-1)/64) cycles, one 64-element chunk per cycle. At N = 512 the walk has
  264 op cycles.
- The channel read (``o_chan_rd`` with block indices), the partial-sum read of a g op and the op fields
  (``o_pre_op``) are issued one cycle ahead of the op's valid (``o_op_valid``). kal_tree registers the op fields
  itself, so its read selects start at a flop of its own rather than at its input ports.

Each leaf is dispatched on its class from the construction tables. The frozen bits and class of the current leaf are
looked up one cycle after q changes, which is early enough because at least two cycles pass between a change of q
and the leaf LLRs.

Leaf loop
~~~~~~~~~

Cycle 0 is the cycle in which kal_tree presents the leaf LLRs (the cycle after the op at stage 3). The survivors arrive
in cycle LEAF_LATENCY + SORT_LATENCY = 4, and kal_dec derives the later cycles of a non-frozen leaf from SORT_LATENCY.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Non-frozen leaf, q even
     - Non-frozen leaf, q odd
     - Frozen leaf, left subtree all frozen
     - Other frozen leaf
   * - 0
     - kal_leaf samples LLRs, path metrics and active mask
     - same
     - same, next g pre-issued (``beta_zero``)
     - same
   * - 1
     - kal_sort input
     - kal_sort input
     - kal_list frozen update, next g issued
     - kal_list frozen update
   * - 2
     -
     -
     -
     - partial-sum read
   * - 3
     -
     -
     -
     - next g issued
   * - 4
     - survivors, kal_list update, next g pre-issued
     - survivors, kal_list update
     -
     -
   * - 5
     - next g issued with the leaf codewords
     - partial-sum read
     -
     -
   * - 6
     -
     - next g issued
     -
     -

After a non-frozen left leaf (q even) the next op is g at stage 3, and its partial sums are just the survivors'
leaf codewords (x = u G4 of each survivor's pattern). kal_dec registers them when the survivors arrive and drives
them into kal_tree's beta input for that op instead of kal_list's partial sums, which are readable only one cycle
later. This saves one cycle on about half of the non-frozen leaves. The pointers of the new paths are already valid
in cycle 5.

"Left subtree all frozen" means that the 2^t leaves ending at q are all frozen, so the left-child codeword that the
g needs is zero. We keep a saturating count of consecutive frozen leaves and compare it with 2^t. For an even q
this is the frozen leaf itself. For an odd q the g writes stage 2 + t in the same cycle as the leaf update stores
its zero codeword there, and both set the same pointers. The other frozen case is rare (three leaves at most at
N = 512 for the decode parameters).

The kal_list update of a leaf also drives the store stage 2 + trailing_ones(q), 0 for the last leaf, and the
leaf's frozen bits.

Attempt end
~~~~~~~~~~~

kal_list reports each leaf's status two cycles after its update. An attempt ends when the first of these happens:

.. list-table::
   :header-rows: 1

   * - Condition
     - Status
     - Result fields
   * - abort (registered ``i_abort``)
     - ABORTED
     - leaves and cycles only
   * - kal_list final outcome after the last leaf
     - HIT, NO_HIT or GATED from kal_list
     - from kal_list
   * - every active path failed after a leaf other than the last
     - EARLY_STOP
     - path 0 and its absolute metric
   * - gate exceeded after a leaf other than the last
     - GATED
     - smallest-metric unfailed path, its absolute metric, its lowest alive RNTI, MULTI
   * - cycle counter reaches the watchdog bound
     - WATCHDOG
     - leaves and cycles only

A stop is seen in the cycle that a frozen update of the next leaf may be due. That update is then suppressed, so
the leaf count and the trace end exactly at the stopping leaf. The stop fields come from kal_list's ``o_stop``,
which it registers together with the status of the stopping leaf. ``o_done`` rises the cycle after the end, together with
``o_idle``, and the sorter is flushed in that cycle. The cycle count is the number of cycles from ``i_start`` to
``o_done`` (a start in cycle 0 and ``o_done`` in cycle 82 count 82). An abort reaches ``o_done`` in two cycles.

Watchdog
~~~~~~~~

The bound is fixed per code length as the op cycles, plus 8 cycles per leaf, plus 64, and at most 1,200. The 8 cycles
are the leaf budget of the architecture, not the leaf loop, so the bound stays 1,200 at N = 512 and does not follow
SORT_LATENCY. The longest attempts below assume every leaf non-frozen and use the cycle costs of the budget below.
The one at N = 512 is also measured there.

.. list-table::
   :header-rows: 1

   * - N
     - Bound (cycles)
     - Longest attempt, every leaf non-frozen
   * - 32
     - 142
     - 62
   * - 64
     - 222
     - 122
   * - 128
     - 382
     - 242
   * - 256
     - 704
     - 484
   * - 512
     - 1,200
     - 972 (663 over the downlink range)

The bound holds for every K at every N, NOCRC attempts included. An assertion states that the watchdog never fires.

Budget
~~~~~~

At N = 512, L = 8 an attempt costs 264 op cycles and 4 cycles for its start and end, plus per leaf:

- 1 cycle for a frozen leaf whose left subtree is all frozen, and 3 for any other frozen leaf.
- SORT_LATENCY + 2 = 5 cycles for a non-frozen leaf with q even, and SORT_LATENCY + 3 = 6 with q odd.

The measurements below are RTL runs of the decoder core on clean codewords (``make test``, core_latency and
core_longest of dv/tests/test_core.py). The DCI cases of core_latency use eight RNTIs and the gate open. The NOCRC
cases of core_longest use list size 8 and frozen masks made up for the test, and they check that every attempt ends
as a HIT, decodes the sent bits and takes exactly the estimate. The estimates use this cost model.

.. list-table::
   :header-rows: 1

   * - Case (N = 512)
     - Non-frozen leaves
     - Estimate (cycles)
     - Measured (cycles)
   * - A = 40, K = 64, E = 864
     - 26
     - 517
     - 517
   * - A = 140, K = 164, E = 864
     - 55
     - 649
     - 649
   * - NOCRC, K = 128 and K = 164, every leaf non-frozen
     - 128
     - 972
     - 972
   * - NOCRC, K = 64, even leaves non-frozen
     - 64
     - 780
     - 780
   * - NOCRC, K = 64, odd leaves non-frozen
     - 64
     - 716
     - 716

The longest attempt over the downlink range at N = 512 (K = 164, E = 361) is estimated at 663 cycles. K is at most
164 in every mode, because the CRC order table holds 164 entries and kal_list asserts the limit. Every leaf can
therefore be non-frozen only for K from 128 to 164. core_longest also runs four random NOCRC masks with 91 to 124
non-frozen leaves, and each one takes exactly its estimate (836 to 959 cycles).

Noise-only attempts end much earlier, because every path fails an unmasked CRC bit well before the last leaf. The
core test runs 32 noise attempts per size with eight RNTIs and the gate of METRIC_THR = 512, and each one ends as
EARLY_STOP, so the gate stop never acts at this noise level.

.. list-table::
   :header-rows: 1

   * - Noise only (N = 512, E = 864)
     - Leaves (frozen, non-frozen)
     - Op cycles
     - Other cycles
     - Average (cycles)
   * - A = 40
     - 122.0 (102.0, 20.0)
     - 254.5
     - 218.3
     - 473
   * - A = 140
     - 115.4 (72.5, 42.9)
     - 241.7
     - 316.0
     - 558

With the earlier five-stage sorter the same attempts averaged 513 and 643 cycles. Of the other cycles at A = 140,
the non-frozen leaves take about 240 and the frozen leaves about 73.

At the top level (``make test``, the latency case of dv/tests/test_top.py) the noise-only attempts, which pass
through the whole front end, average 466 cycles at A = 40 and 528 cycles at A = 140, and the longest clean attempt
takes 649 cycles.

Construction tables (kal_cons)
------------------------------

kal_cons builds the cons_tables_t of one attempt into the spare half of a double buffer while the current half is
read. It takes K (information bits with CRC, without PC bits), E, log2 N, n_PC, n_PC^wm and I_IL from one of two
request ports, one for kal_srch and one for kal_enc. A build for an attempt that a deadline or an abort dropped can
still run when the decode job has ended and a UCI job starts, so kal_enc pulses its port only while kal_cons is idle,
as kal_srch does. A request is sampled only with its build pulse, so the build and swap pulses of the two ports are
ORed and the parameters of the encoder port are taken in the cycle of its own build pulse. Assertions check that the
two ports never pulse in the same cycle.

- The frozen mask starts all ones. The reliability sequence is walked from the most reliable end, eight entries per
  cycle. An entry counts if it is below N and not pre-frozen. Pre-freezing (38.212 clause 5.4.1.1) is computed per
  entry without a stored mask: the entry's sub-block de-interleaved index is compared with N - E (puncturing) or E
  (shortening), and under puncturing the entry itself is compared with the low range of clause 5.4.1.1.
- A prefix count over the eight entries gives each counted entry its rank. Ranks below K + n_PC are chosen. Ranks
  of K + n_PC^wm and above are the least reliable PC bits of clause 5.3.1.2. The rest are information bits.
  We hold the number of ranks still left below each of the three bounds (K + n_PC, K + n_PC^wm and K) and count it
  down, so a lane compares its prefix count with a register and not with a running sum of N_W bits.
- With n_PC^wm = 1, the walk keeps the lowest row weight (popcount of the index) among ranks below K, the most
  reliable on a tie. A final cycle turns that position into a PC bit.
- The walk stops once K + n_PC entries are chosen, and after 128 steps at the latest.
- In parallel, the CRC interleaver pattern of clause 5.3.1.1 is compacted eight entries per cycle, keeping entries
  at or above 164 - K, minus 164 - K. With I_IL = 0 the order is the identity.
- The leaf classes are taken from the final frozen mask, and a PC bit counts as frozen.

A build takes at most 133 cycles (N = 1,024), against the 160-cycle budget. The minimum-row-weight search runs one
stage behind the ranks to keep the rank compare and the weight comparison out of one cycle, and the row weights are
counted in the rank stage. The position of each chosen entry is decoded from the registered index alone, and the
choice of its lane gates the decoded bit last.

Unit synthesis at the slow corner (1.08 V, 125 C) gives kal_dec 3,300 cells with 2.9 ns of setup slack at 96 MHz.
kal_cons maps to 87,950 cells with +4.18 ns of setup slack (``make synth-unit TOP=kal_cons``), on the CRC-chain
order written into the table words. Most of kal_cons is the 2 x 3,616-bit table buffer with its read-modify-write
logic.

The parameter LOG_N_MAX (5 to 10, default 10) sets the largest code length that kal_cons builds, and kal_top uses
the default. A reduced build keeps the frozen and PC masks of 2^LOG_N_MAX positions, the leaf classes of the first
2^LOG_N_MAX / 4 leaves (at most 128) and min(164, 2^LOG_N_MAX) CRC-chain entries, and walks only the reliability
sequence below 2^LOG_N_MAX, in 2^LOG_N_MAX / 8 steps. The entries above read as the constants that a full-size build
leaves there (frozen, no PC bit, frozen leaf, identity CRC order), so ``o_tables`` keeps the width of cons_tables_t
and a reduced build gives the same tables for every code it can hold. At LOG_N_MAX = 7 kal_cons has 35,376 cells
with +4.06 ns of setup slack (``make synth-unit TOP=kal_cons PARAMS="LOG_N_MAX=7"``). An equivalence run of the
default build against the build without the parameter did not finish, so the two are equal only as far as the unit
and top-level tests show.

The ports are listed in section Unit interface of kal_cons of the interface specification.

A swap and a build in the same cycle make the built buffer current and start the next build in the other buffer.

Decoder core (kal_core)
-----------------------

kal_core only connects kal_dec, kal_tree, kal_leaf, kal_sort and kal_list. kal_tree's leaf output feeds kal_leaf
directly, kal_leaf's extensions feed kal_sort, and kal_leaf's pattern-0 metrics are the frozen-leaf metrics of
kal_list. kal_dec drives the valid strobes of kal_sort and kal_list and holds the attempt parameters for kal_list.
The channel port and the trace port are those of kal_dec and kal_list. On the core ports a ``leaf_class`` code of 0, 1
or 2 marks an all-frozen, mixed or all-information leaf, ``crc_idx`` entry j holds the
natural CRC-chain index pi(j) of the j-th information bit in decoding order, ``list_log2`` is log2 L, ``rnti_valid``
bit r enables RNTI entry r, element i of ``i_chan_lo`` and ``i_chan_hi`` is channel LLR 64b + i of the block b named
on ``o_chan_blk_lo`` and ``o_chan_blk_hi``, and ``o_trace`` is taken in the cycle after each leaf update, with the
path metrics after normalization.

kal_tree
--------

kal_tree computes the f and g node operations of the SC tree for every logical path at once. Each of the
``L`` logical paths owns 64 sign-magnitude f/g elements (``kal_fg``), so the full array has 512 elements.
Storage is organized in eight physical rows, one per path, and a logical path reaches the data of any row
through the lazy-copy pointers that kal_list keeps. The channel stage is shared and arrives on
``i_chan_lo`` and ``i_chan_hi`` from the channel buffer, so it is never copied into the rows.

An op issued in cycle t reads its source stage, computes 64 output LLRs per path and loads them into the
output register at the end of cycle t. Its fields arrive on ``i_pre_op`` in cycle t-1 and are registered, so the
stage decode and the read selects of cycle t start at a flop. The rows are written from the output register in cycle t+1. An op
at source stage 3 produces the four stage-2 LLRs of a leaf, which leave on ``o_leaf_llr`` in cycle t+1
together with ``o_leaf_valid``. Ops can issue in every cycle.

Arithmetic
~~~~~~~~~~

Every LLR in the array is 8-bit sign-magnitude, as the number formats of the architecture require.

- f takes the XOR of the signs and the smaller magnitude.
- g forms b + a, or b - a when the partial-sum bit is 1. When the effective signs agree the magnitudes are
  added and saturated at 127. Otherwise the smaller magnitude is subtracted from the larger one, and the
  result takes the sign of the larger operand.
- A zero result is always written as +0. The element detects zero on its inputs (a zero operand for f, two
  zero operands or equal magnitudes for g) rather than on the adder output, to keep the sign off the
  carry path. A -0 input is treated as zero.
- ``beta_zero`` forces every partial-sum bit to 0. It serves the right sibling of an all-frozen leaf.

Stage memory
~~~~~~~~~~~~

A row holds stages 3 to 8, which is 504 LLRs or 4,032 bits. Stage 2 is not stored, because no op reads it and
the leaf LLRs are taken from the output register. Each stage is a ``kal_regarray`` of flops, laid out by
f/g lane so that the wide stages never cross lanes.

.. list-table:: Row layout (lane i = output element 64j + i of chunk j)
   :header-rows: 1

   * - Stage
     - LLRs
     - Layout
     - Operands of an op reading the stage
   * - 8
     - 256
     - 4 entries x 64 lanes
     - a = entry j, b = entry j + 2 (j = 0, 1)
   * - 7
     - 128
     - 2 entries x 64 lanes
     - a = entry 0, b = entry 1
   * - 6
     - 64
     - 1 entry x 64 lanes
     - a = lane i, b = lane i + 32
   * - 5, 4, 3
     - 32, 16, 8
     - 1 entry x 2^s lanes
     - a = lane i, b = lane i + 2^(s-1)

An op at stage s writes stage s-1 of row l for every logical path l, active or not, in the entry given by
its chunk. This matches kal_list, which sets ``ptr[l][s-1] = l`` for every path on the same op.

Read path and crossbar
~~~~~~~~~~~~~~~~~~~~~~

All rows are read at the same stage and chunk. In each row a one-hot stage multiplexer picks the two
operands of every lane (at most seven sources for lane 0). The crossbar then gives logical path l the
operands of row ``ptr[l][s]``, which is an 8-to-1 multiplexer per operand bit, 1,024 bits per path. A channel
op bypasses the rows and the crossbar, and lane i takes a = ``i_chan_lo[i]`` and b = ``i_chan_hi[i]`` for
s >= 7, or b = ``i_chan_lo[i + 2^(s-1)]`` for s <= 6, where only block 0 is used.

Output register and bypass
~~~~~~~~~~~~~~~~~~~~~~~~~~

The row write is delayed by one cycle so that the f/g outputs drive only the 4,096 flops of the output
register, not the write multiplexers of 32,256 storage bits. The price is a write-to-read hazard, because an op in
cycle t+1 that reads the stage written in cycle t would find stale rows. kal_tree resolves it itself.

- When the op reads the stage that the previous op wrote, path l takes the affected operands from its own
  output register instead of the crossbar. kal_list has set ``ptr[l][s] = l`` by then, so the own
  register holds exactly what row ``ptr[l][s]`` is about to receive.
- For stages of 128 or fewer LLRs both operands come from the output register, with the b operand taken
  from lane i + 2^(s-1). This is the normal chain of dependent f and g ops, which therefore issues back to
  back and never waits on the deep read path.
- For stages 7 and 8 only the operand whose entry equals the chunk just written is forwarded. The other
  operand was written two or more cycles earlier and is already in the row.
- Any op two or more cycles later reads the row, which has been written by then.

Ops issued while ``rst_n`` is low are dropped and raise no ``o_leaf_valid``. A row write pending from the
cycle before reset still completes. The op register is not reset, so an op can issue in the first cycle after
reset when its fields were driven in the last cycle of reset.

Interface timing
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Event
     - Cycle
   * - op fields on ``i_pre_op``
     - t-1
   * - op issue with ``i_op_valid``, ``i_ptr``, ``i_beta``, channel data
     - t
   * - output register loaded
     - end of t
   * - ``o_leaf_valid`` and ``o_leaf_llr`` (op at stage 3)
     - t+1, held until the next op
   * - row written
     - end of t+1
   * - first op that may read the result
     - t+1

kal_tree assumes that an op in cycle t+1 that reads the stage written in cycle t sees ``ptr[l][s] = l`` for
every path, which kal_list guarantees because a survivor update never coincides with an op write. An
assertion checks it, together with the stage and chunk range of every op and the timing of
``o_leaf_valid``.

Timing and size
~~~~~~~~~~~~~~~

We synthesize with Yosys (``read_slang``, ``synth -flatten``, ``abc -D 10400``) against the slow-corner
library ``sg13g2_stdcell_slow_1p08V_125C``, buffer high-fanout nets with OpenROAD ``repair_design
-pre_placement`` and time with OpenSTA at 10.4 ns. The constraints were the former unit constraints
(1.0 ns input and output delay, 0.3 ns clock uncertainty, no wire parasitics), so the slack below is a
pre-placement figure, and its port paths are about 1 ns better than with the 2.0 ns port delays that
``syn/constraint.sdc`` now gives in the commands below.

.. list-table::
   :header-rows: 1

   * - Configuration
     - Cells (before buffering)
     - Cell area
     - Flops
     - Worst setup slack
   * - ``kal_fg``, one element
     - 131
     - 1,364 um2
     - 0
     - 8.06 ns (2.34 ns port to port)
   * - ``kal_tree``, L = 2, LOG_N_MAX = 9
     - 80,542
     - 1.14 mm2
     - 9,095
     - 4.08 ns
   * - ``kal_tree``, L = 8, LOG_N_MAX = 6
     - 103,128
     - 1.25 mm2
     - 5,639
     - 3.93 ns
   * - ``kal_tree``, L = 8, LOG_N_MAX = 9 (full size)
     - 342,395
     - 5.13 mm2
     - 36,359
     - 3.59 ns

The reduced configurations separate the two deep multiplexers. L = 2 keeps the full stage multiplexer
(stages 3 to 8 with both chunk reads) behind a 2-to-1 crossbar, and LOG_N_MAX = 6 keeps the full 8-to-1
crossbar behind stages 3 to 5. In the RTL of that table the op came straight from kal_dec's op register on
``i_op``, and in every configuration the critical path started there and ended at the output register: stage
decode, the buffer tree of the decoded selects, the stage multiplexer, the crossbar, the operand select and the
f/g element. At full size it had 33 levels and arrived at 6.3 ns including the 1.0 ns input delay. The row write from the output register has about 8 ns of slack. The mapped full-size count
is well above the 200,000 to 260,000 cells that the architecture estimates for this unit, and buffering
adds another 56,782. About 36,000 of the mapped cells are flops and 22,000 are the write multiplexers in
front of them.

Under the 2.0 ns port delays of ``syn/constraint.sdc`` that path lost slack with both L and N, down to
+2.16 ns at full size. kal_tree therefore takes the op fields one cycle ahead on ``i_pre_op`` and registers
them, so the stage decode and its buffer tree start at a flop. The critical path now starts at ``i_ptr``: the
pointer multiplexer of the op's stage, the buffer tree of the crossbar selects, the crossbar, the operand
select and the f/g element. The table gives the worst setup slack at the slow corner with the present
constraints (``make synth-unit TOP=kal_tree PARAMS="..."``). The full size was not synthesized again after the
change.

.. list-table::
   :header-rows: 1

   * - Configuration
     - Cells
     - Op on ``i_op``
     - Op on ``i_pre_op``
   * - L = 4, LOG_N_MAX = 6 (layout size)
     - 34,673
     - +3.40 ns
     - +3.95 ns
   * - L = 8, LOG_N_MAX = 6
     - 73,985
     - +3.09 ns
     - +3.79 ns
   * - L = 2, LOG_N_MAX = 9
     - 64,969
     - +3.25 ns
     - +3.90 ns

The op register loads ``i_pre_op`` with no logic in between, so before clock-tree synthesis it misses hold
by 0.04 ns and relies on the layout's hold repair.

The commands, from the repository root, with ``LIBERTY`` set to the slow-corner Liberty file of the PDK and
``TECH_LEF`` and ``CELL_LEF`` to the technology and standard-cell LEF of the layout flow's platform:

.. code-block:: sh

   TOP=kal_tree FILE_LIST=rtl/kal_tree.f PARAMS="L=2 LOG_N_MAX=9" OUT_DIR=build/tree yosys -c syn/synth_tree.tcl
   TOP=kal_tree NETLIST=build/tree/kal_tree.v OUT_NETLIST=build/tree/kal_tree_buf.v PERIOD=10.4 \
     openroad -exit syn/repair_tree.tcl
   TOP=kal_tree NETLIST=build/tree/kal_tree_buf.v SDC=syn/constraint.sdc sta -exit syn/sta_unit.tcl
   TOP=kal_fg FILE_LIST=rtl/kal_fg.f OUT_DIR=build/tree yosys -c syn/synth_tree.tcl
   TOP=kal_fg NETLIST=build/tree/kal_fg.v PERIOD=10.4 sta -exit syn/sta_comb.tcl

Verification
~~~~~~~~~~~~

``dv/tests/test_tree.py`` drives complete SC schedules for N = 32 to 512 and compares every leaf output
with a Python model of f, g and the lazy-copy memory. Pointer vectors follow lazy copy. After a leaf each
survivor copies a random parent's vector, and every op sets the writing path's own pointer. The tests cover
back-to-back dependent ops, leaves issued without a gap, chunks of one node op in random order (so a
stage-7 or stage-8 read meets the entry written in the previous cycle), g saturation at 127, zero
magnitudes and -0 inputs, ``beta_zero`` with random partial-sum bits, and a reset in the middle of an
attempt followed by an op in the first cycle after reset. The op fields of every cycle are driven on
``i_pre_op`` in the cycle before, and random values in every other cycle. It runs at L = 8 with N up to 512
and at L = 2 with N up to 64.

Leaf metrics and survivor sort
------------------------------

A mixed or all-information leaf goes through two units. kal_leaf forms the extension metric of every pattern of every
path, and kal_sort picks the best L extensions and ranks them. The pair takes LEAF_LATENCY + SORT_LATENCY = 4 cycles
from the leaf LLRs to the survivors, and a new leaf can enter every cycle.

Leaf metrics (kal_leaf)
~~~~~~~~~~~~~~~~~~~~~~~

Each of the 8 x 16 extensions has its own adder tree. A pattern's penalty addends are the four leaf magnitudes whose sign
disagrees with the pattern's codeword bit, and a -0 input adds nothing because its magnitude is zero. The four addends and
the parent's path metric are reduced by three 3:2 carry-save rows to a sum and a carry, and one 13-bit adder resolves
them. This follows the balanced carry-save tree of the separated-sign FIR paper (section II.B). Bit 12 of the result
selects 4095, so the metric saturates without a comparator.

- The codeword of each pattern is an elaboration constant, so a penalty addend is an XOR of the LLR sign with a constant
  and an AND with the magnitude.
- An extension is valid when its parent is active and the pattern sets no frozen bit.
- The outputs are registered (LEAF_LATENCY = 1). Only o_valid and o_ext_valid are reset.

Survivor sort (kal_sort)
~~~~~~~~~~~~~~~~~~~~~~~~

A flat sort of 128 keys needs about 22 compare levels, which does not fit 3 cycles at the slow corner. We therefore prune
inside each path first and merge across paths afterwards. The key within one path is the saturated extension metric and
the pattern index, so each path's best eight patterns are exact, and the global best L are always among them.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
     - Register
   * - 1
     - 120 pairwise comparisons per path, per pattern the count of valid patterns ahead of it (its rank), and the
       pattern of each rank 0 to 7 of each path. The 16 metrics of each path are registered as they arrive.
     - g_path[l].picks_r, g_path[l].metric_r
   * - 2
     - The metric of each picked pattern (a 16:1 select), then four merges of two ranked lists into the best eight
     - g_merge[1].merged_r
   * - 3
     - Two merges, then one merge of their results, then the list size mask
     - g_merge[2].merged_r (the outputs)

The comparisons of stage 1 are 10 bits wide. Every pattern metric of a path lies between its path metric and the path
metric plus 508, and saturation only pulls values down to 4095, so two extensions of one path never differ by more than
508. The top bit of the 10-bit difference then orders them, ties included, because a tie goes to the lower pattern. An
assertion checks this window on every valid input.

The rank is counted in thermometer code and saturates at L, because only ranks below L are picked. Two such counts
add in one AND-OR level per bit, so a tree of four levels counts the 15 comparisons of a pattern without a binary
adder and without a compare against each rank. An invalid pattern counts every other pattern as ahead of it, so it
never reaches a rank below L and needs no gate of its own after the count.

Stage 1 registers the picked patterns, not the picked metrics. A metric selected in stage 1 would put two paths from
the ports on one flop, the long one through the ranks and a short one from the metric's own port, and a hold buffer
for the short path would also delay the long one. In the first layout of kal_sort such a buffer took 0.60 ns from
the rank path. The metric flops see only their ports, and the pick flops see the ports only through the
comparisons and the count, so each gets its own hold repair. The cost is the 192 metric flops of every path.

A merge takes two ranked lists whose parents are all lower on one side. A metric tie therefore goes to the lower side,
and the merge compares metrics only, never parent or pattern. Output position k takes the entry that has exactly k
entries of the other list ahead of it. Because both lists are ranked, this is one comparison matrix of at most 36 12-bit
comparators and a one-hot multiplexer per position, without a chain of compare-exchange steps.

Invalid extensions rank after every valid one in both steps, so they never displace a valid one. A rank is valid when
its entry is valid and the rank is below L = 2^i_list_log2, which gives min(L, number of valid extensions) survivors with
the valid ranks packed from rank 0.

Timing of a leaf:

- i_ext_metric, i_ext_valid and i_list_log2 are sampled with i_valid in cycle t, and o_valid and the survivors appear
  in cycle t + SORT_LATENCY.
- i_flush in cycle c drops the leaves that entered in cycles c - 2 to c. The result that is on the outputs in cycle c
  is not withdrawn.
- Survivor fields of ranks that are not valid carry no meaning, and o_surv_valid is low whenever o_valid is low.

The parameter L (2, 4 or 8) sets the paths, the list length and the merge levels for reduced builds. The merge levels
are spread over the SORT_LATENCY - 1 stages after the first, and a later stage never takes fewer than an earlier one,
because stage 2 also selects the metrics. At L = 4 stages 2 and 3 take one level each, and at L = 2 stage 2 only
selects the metrics. Every build therefore delivers its survivors at SORT_LATENCY without a delay stage.

Figures
~~~~~~~

We synthesized both units with yosys and abc on the IHP SG13G2 slow-corner library (1.08 V, 125 C) and timed the netlists
in OpenROAD at 10.4 ns with 0.3 ns setup uncertainty, after the pre-placement buffering of high-fanout nets. The figures
are before placement and carry no wire load, so some of the slack will go to wires. The kal_sort rows use the 2.0 ns
port delays of the layout constraints (``make synth-unit TOP=kal_sort``, and ``PARAMS="L=4"`` for the layout size). The
kal_leaf row was taken with the former 1 ns port delays (``make synth-unit TOP=kal_leaf``), so its port paths are about
1 ns better than a run today.

.. list-table::
   :header-rows: 1

   * - Unit and stage
     - Cells
     - Worst setup slack (ns)
   * - kal_leaf
     - 18,511
     - 4.57
   * - kal_sort stage 1 (ranks and picks)
     - 60,969 for the unit
     - 3.47
   * - kal_sort stage 2 (metric select and one merge level)
     -
     - 5.78
   * - kal_sort stage 3 (two merge levels and mask)
     -
     - 4.53
   * - kal_sort at L = 4, stage 1
     - 19,608 for the unit
     - 4.15
   * - kal_sort at L = 4, stages 2 and 3
     -
     - 6.26 and 7.13

Flops take 32 % of the area of kal_leaf (254,000 um2) and 16 % of kal_sort (787,000 um2). Every stage keeps more than
3.4 ns for wires. Before the metric select moved to stage 2, when stage 1 selected the metrics after a binary count and
stage 2 took two merge levels, the same runs gave 2.43 ns for stage 1 at L = 8 (59,741 cells, 655,000 um2) and 2.79 ns
at L = 4 (18,791 cells, 207,000 um2). The new stage 1 is 1.0 ns faster at L = 8 and 1.4 ns at L = 4, and the unit
grows by about a fifth in area, most of it the metric flops and the 16:1 selects of stage 2.

With the former 1 ns port delays, the five-stage sorter that this one replaces gave 4.70 ns for the ranks, 8.31 ns for
the selection and 6.75 to 6.83 ns for the merges, so joining ranks and selection cost about 1.3 ns and chaining two
merges about 2.3 ns. With all three merge levels in one stage (SORT_LATENCY = 2) the worst slack was 2.18 ns, with
1.6 ns of buffers on that path, and we keep the cycle as margin for wires.

Verification
~~~~~~~~~~~~

dv/tests/test_leaf.py and dv/tests/test_sort.py compare the units with their own Python statement of the rules (G4 as a
Kronecker product of G2 for the leaf, and a plain sort of (metric, parent, pattern) tuples for the sorter). They run on
fixed seeds with directed cases for metric ties, all-equal and saturated metrics, saturation that reorders a path,
invalid extensions, fewer valid extensions than L, L of 2, 4 and 8, back-to-back leaves, flush at every stage and reset in
traffic. kal_sort also runs as a reduced build with L = 4. The concurrent assertions of both units run in every test.

List manager
------------

kal_list holds the state of the list between leaves: a 12-bit path metric and an active bit per logical
path, the 20-bit absolute offset, and one 3-bit pointer per logical path and stage (stages 2 to 8). It
instantiates kal_psum for the partial sums and decided bits and kal_crc for the distributed CRC. All three
apply a leaf in the cycle of ``i_leaf_valid``, so the new state is on ``o_ptr``, ``o_pm`` and ``o_active``
in the next cycle, and a beta read requested from then on sees the new partial sums.

Leaf update
~~~~~~~~~~~

A non-frozen leaf takes the survivors of kal_sort. New logical path r copies everything of its parent
``i_surv_parent[r]`` and appends ``i_surv_pattern[r]``. Its metric is ``i_surv_metric[r] - i_surv_metric[0]``,
because rank 0 is the minimum, and the offset grows by ``i_surv_metric[0]`` with saturation at 2^20 - 1.
The active mask is ``i_surv_valid``, so the list holds exactly min(L, valid extensions) paths and stays a
thermometer from path 0.

An all-frozen leaf keeps the path order. Each active path takes its pattern-0 metric from
``i_frozen_metric``, and the minimum over the active paths is subtracted. Inactive paths get metric 0.
We find that minimum as a one-hot vector from one level of pairwise compares rather than a compare tree.
Every pairwise difference and the sum of the offset with every metric are formed beside the compares, and
the one-hot minimum only selects among them in the last AND-OR before ``pm_r`` and ``offset_r``. The
frozen-leaf path is therefore one comparator, the AND of the compares and one select. A metric only reaches
the low 12 bits of the offset, so the upper 8 bits take the carry from an increment of the registered offset.

The information bits of a leaf are its unfrozen u bits in decoding order. Slot s is the s-th of them, and
every path takes the same slots, so the slot positions come from ``i_leaf_frozen_bits`` alone.

Pointers and lazy copy
~~~~~~~~~~~~~~~~~~~~~~

Each logical path has one pointer per stage that serves both the tree LLRs and the partial sums. The
pointers change in three ways:

- A tree op that writes stage t (``i_op_wr``) sets ``ptr[l][t] = l`` for every path.
- A leaf store at stage t (``i_leaf_store_stage``) sets ``ptr[r][t] = r`` for every path.
- A survivor copies its parent's whole pointer vector in the cycle of the leaf, before the store above.

Lazy copy is safe because every write to a stage is made by all paths in the same cycle, each into its
own row. After such a write no pointer at that stage names another row, so no path can lose data that it
still needs. Between two writes of a stage the rows are only read, and a survivor that points at its
parent's row reads exactly what the parent would read. Active paths only point at rows below the active
count, because the count never falls within an attempt and pointers only come from ancestors.

A frozen leaf and the g at stage 3 may fall in the same cycle. Both set ``ptr[l][2] = l``, so the order of
the two updates does not matter. A tree write never meets a non-frozen leaf.

Partial sums
~~~~~~~~~~~~

kal_psum keeps 2^t bits per physical row at stage t (508 bits per row at N = 512) in register arrays
(kal_regarray). At a leaf, path r forms the codeword of its pattern (zero for an all-frozen leaf) and
combines it upward over trailing_ones(q) levels. Level t reads the left codeword at stage t - 1 through the
parent's pointer, XORs it into the left half and writes the result to stage 2 + trailing_ones(q) of row r.
The last leaf combines into the root and stores nothing. Frozen leaves store too, so a later combine never
reads a codeword left by an earlier non-frozen leaf.

A beta read selects the stage and 64-bit chunk of every row and then routes row ``ptr[l][stage]`` to
logical path l. The output is registered, so ``o_beta`` is valid in the cycle after ``i_beta_rd``. Stages of
64 bits or fewer read as a zero-extended chunk 0.

The decided bits of a path are a 164-bit vector in natural CRC-chain order. It is copied from the parent
at every survivor application, and the slot bits are written at their chain indices in the same cycle.
Positions that are not decided yet are 0 on every path, so two paths have equal vectors only if they
decided the same bits.

Distributed CRC
~~~~~~~~~~~~~~~

kal_crc keeps per path a 24-bit syndrome, an 8-bit RNTI alive mask, a failed flag and an unmasked-ok flag.
A payload bit at chain index i with value 1 XORs in ROW(A - 1 - i). A CRC bit k is checked against syndrome
bit 23 - k, after the payload bits of earlier slots of the same leaf have been added.

- For k < 8, and for every CRC bit of PBCH, a mismatch sets failed, clears unmasked-ok and clears the mask.
- For k >= 8 of PDCCH, RNTI r stays alive only if the bit equals the expected bit XOR RNTI bit 23 - k, so the
  RNTI MSB lands on CRC bit 8. An empty mask sets failed.
- In NOCRC mode nothing is checked and nothing fails.

The PDCCH seed is the contribution of the 24 ones that precede the payload, the XOR of ROW(A) to ROW(A + 23).
We fold it into a 141-entry constant table indexed by A at elaboration, so the seed is one table lookup in
the ``i_init`` cycle and needs no extra cycles. PBCH and NOCRC start from zero, since the PBCH CRC has no
prefix. The mask starts as ``rnti_valid`` for PDCCH and as entry 0 alone for PBCH and NOCRC.

The chain indices of the next four information bits are fetched from ``i_crc_idx`` two cycles ahead, and
their rows, check flags and RNTI bits one cycle after that. The survivor cycle therefore sees registered
constants only. The syndrome bit that each slot checks is reduced per parent from registers before the
parent select, and an earlier payload slot of the same leaf flips it through one precomputed row bit. All
four slots are then resolved in parallel, so the survivor cycle holds an 8:1 select and a few XOR and AND
levels rather than four chained 24-bit reductions. The lookahead is valid 3 cycles after ``i_init`` or after a non-frozen leaf, before the next
non-frozen leaf update, which comes at least 5 cycles later, and an assertion checks it.

Status and winner
~~~~~~~~~~~~~~~~~

``o_status_valid`` follows ``i_leaf_valid`` by exactly 2 cycles. ``o_all_failed`` is set when every active path
has failed. ``o_gate_exceeded`` is set when every unfailed active path has an absolute metric above the gate,
which includes the case of no unfailed path. We compare each metric with ``gate - OFFSET`` instead of forming
each absolute metric, and a gate of 2^20 - 1 is never exceeded because the absolute metric saturates there.

Frozen leaves add each path's own penalty after the last sort, so the path order is not the metric order at a
stop or at the end. We rank the paths in the cycle after every leaf with one 12-bit compare per pair of paths (28
at L=8), path i ranking ahead of path j on a smaller metric or on an equal one with i < j. Each path's rank row
is then ANDed with the paths of interest, which gives two one-hot selects without a second compare:

- the best unfailed path, whose index, lowest alive RNTI, MULTI and absolute metric are registered as ``o_stop``
  beside ``o_all_failed`` and ``o_gate_exceeded``. The absolute metrics of all paths are formed in parallel with
  the compares, so the select only picks one. With every path failed it names path 0.
- the winner, the best path that has not failed and has a non-empty mask.

After the last leaf the winner logic runs in two register stages, and ``o_final_valid`` follows the last
``i_leaf_valid`` by 3 cycles (1 cycle after its ``o_status_valid``). The ranking sits in the first stage, ahead of
the select of the winner's decided bits, so the latency is unchanged.

- The winner's RNTI index is the lowest set bit of its mask.
- The attempt is shadowed (NO_HIT with ``shadowed``) if a path that ranks ahead of the winner passed every
  unmasked CRC bit, lost its whole mask, has the winner's decided bits at every chain index below A + 8 and meets
  the margin.
- Otherwise the attempt is GATED if the winner's metric has saturated at 4,095, because the order of the
  saturated paths is lost and the absolute metric understated.
- Otherwise the attempt is HIT if the winner's absolute metric is within the gate, else GATED.
- ``multi`` is set when more than one path passed or the winner's mask holds more than one RNTI.
- Without a winner the result is NO_HIT and reports path 0 with its absolute metric.

The payload is the winner's decided bits below A. The payload mask and the shadow compare mask depend on A alone,
so they are registered at ``i_init`` and the attempt port stays off the paths into the final outcome. An ``i_init``
cancels any status or final pulse still in flight.

======================================================  ============================
Output                                                  Cycle after ``i_leaf_valid``
======================================================  ============================
``o_ptr``, ``o_pm``, ``o_active``, ``o_trace_valid``    1
``o_status_valid``, ``o_stop``                          2
``o_final_valid`` (last leaf only)                      3
======================================================  ============================

Invariants
~~~~~~~~~~

Concurrent assertions at the end of kal_list check after every leaf that the active count equals
min(L, valid extensions), that active paths have distinct decided bits, that the active mask is a
thermometer and that the normalized metrics of the active paths reach 0. A shadow tag per row and stage
names the write each row holds, and each path carries the tag it expects from its own writes and its
ancestors. Every pointer of an active path must name a row whose tag matches. Two more check that the winner
and the stop path have the smallest metric of their kind, the lower index winning a tie, against a copy of the
metrics taken when they were selected.

The first two invariants, the pointer check and the metric minimum are also proved with SymbiYosys at
N = 32 and L = 4 (dv/formal). The environment drives one attempt of eight leaves in order, with tree writes
at any stage and cycle, and gives survivors as a correct sorter would: the first min(L, extensions) ranks,
distinct valid extensions of active parents. The metric task adds the ascending key order and metrics
between the parent's metric and that plus 508. The chain index of information bit j is j XOR a free 5-bit
key. Three auxiliary invariants make the properties inductive: undecided chain positions are 0 on every
active path, the CRC lookahead registers hold the indices that follow the information bit count, and the
count stays within four bits per leaf. Both tasks pass by k-induction with k = 4, so the result holds at
every depth, and a cover task reaches a full list at the last leaf in 11 steps.

Job queue (kal_jobq)
--------------------

kal_jobq owns the AXI4 manager port. It fetches descriptors from both rings,
checks them, fetches candidate lists and UCI payloads, hands decode jobs to
kal_srch and UCI jobs to kal_enc, and writes one result record per job. It is
split into the modules below, and kal_jobq itself only connects them.

.. list-table:: Modules of the job queue
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Contents
   * - kal_jobq_fetch
     - Ring fetch indices, the descriptor, candidate-list and payload buffers
   * - kal_jobq_desc
     - Descriptor fields, the number of UCI code blocks and the job-level
       checks, combinational
   * - kal_jobq_engine
     - Work order, engine phases, both slots with the bank wait, job
       parameters, abort and the writer's turn
   * - kal_axi_rd
     - Read bursts on the AR and R channels
   * - kal_jobq_wr
     - Result writer with the AW, W and B channels

The engine phases and both slots stay in one module because every phase
changes the slot of its ring in the same cycle, and kal_jobq_engine holds
about 520 lines of logic.

Engine and slots
~~~~~~~~~~~~~~~~

Each ring has one slot that holds the job fetched from it. A job holds the
engine from the cycle its descriptor read starts until its status is final.
The high-ring slot can also hold a decode job that waits for its bank or that
has its bank locked and waits for the engine. Neither of these holds the
engine, so a UCI job can run meanwhile. A job with a final status waits in its
slot until the result writer takes it, and the slot is then free for the
next descriptor of its ring.

When the engine is free, it takes work in the order of the specification: a
high-ring job with its bank locked, then a new high-ring descriptor when the
high slot is empty, then a new low-ring descriptor when the low slot is empty
and kal_enc reports that the previous packet has left ``m_axis_uci``. A
locked job that cannot start because kal_srch or the writer still serves the
previous decode job blocks the other two steps, so the order never changes.
In the same way a high-ring job whose final status still waits for the writer
holds back a low-ring fetch while its ring has another descriptor, because
that descriptor can only be fetched once the slot is free.

The fetch index of a ring is CONSUMER plus the number of jobs of that ring
that kal_jobq holds (in its slot or in the writer, at most two). It therefore
restarts from CONSUMER whenever the ring holds no job, and a change of
PRODUCER counts from the next cycle.

The index and the ring base are kept in registers, so the descriptor address
adder starts from flops. A consumer step lowers the held count in the cycle
CONSUMER rises, so the index moves only at a fetch. Both the held and the
fetched sums are formed ahead of the fetch decision, which only selects one.
BASE and SIZE reach the adder one cycle late, which is safe because kal_regs
takes them only while ENABLE and BUSY are 0.

.. list-table:: Engine phases
   :header-rows: 1
   :widths: 18 82

   * - Phase
     - Work
   * - DESC
     - One 8-beat read of the descriptor into an 8 x 64-bit capture register
   * - CHECK
     - Job-level checks and field decode, one cycle
   * - CAND
     - Candidate list read into the 48 x 64-bit buffer (PDCCH only)
   * - MATCH, DECIDE
     - Lock request to kal_llr_in and, one cycle later, its answer. A granted lock makes the job locked, a later slot ends it STALE_SLOT, otherwise it waits and starts the WAIT_TICKS timer. A grant whose bank's expiry pulse arrives with it is refused
   * - SRCH
     - kal_srch runs the job on the locked bank
   * - PAY
     - UCI payload read (ceil(A / 64) beats) into the 27 x 64-bit buffer
   * - ENC
     - kal_enc encodes until its packet is buffered

A waiting job leaves the wait at the first of a granted lock, an
``o_wait_expire`` pulse, a stale indication or an abort. In one cycle the abort
goes first, then the wait expiry, the grant and the stale indication. DECIDE
has no wait expiry and keeps the same order for the rest. A grant is refused when the expiry pulse of its bank arrives in the same
cycle, which is the cycle after the expiring tick. kal_llr_in releases that
lock in the next cycle, and kal_jobq drops its lock request for one cycle, so
the next request finds the bank EXPIRED and not in use. Only a grant that arrives while the job is not
yet locked can be refused. A locked job keeps its bank and takes the expiry as
its deadline.

A grant reaches a waiting job in the second cycle after the ``tlast``
handshake of its bank, and the job is locked one cycle later. The grant holds
back a low-ring fetch in its own cycle, so the engine stays free for the
locked job. A low-ring fetch can still start one cycle earlier, in the cycle
kal_llr_in makes the match, as the specification allows.

We count CYCLES from ``i_job_start`` of kal_srch for a decode job and from the
start of the payload read for a UCI job, to the final status. A job that ends
before either (MALFORMED, STALE_SLOT, AXI_ERROR on the candidate list, an
empty candidate list, or an abort before the start) reports 0.
STATUS.RUNNING is high while a job holds the engine, descriptor read included.

UCI jobs
~~~~~~~~

kal_jobq_desc decides the number of code blocks C from A and the E field
alone, before the E and N checks, and gives the K of one block with it: A + 6
or A + 11 for one block, and K_r = ceil(A / 2) + 11 for two. The checks then
use K + n_PC or K_r for N, and K + n_PC or 2 K_r for E. A UCI job never ends
with the reserved job status 5.

CHECK registers A, the whole E, C, K and the log2 of an explicit N. For a
descriptor with N = 0 the log2 is 0 until the next cycle, in which N is
selected (section N selection of the specification, n_max = 10) from K and
the E of one block, E_r = floor(E / 2) for two blocks. The selection thus
starts from flops and stays off the descriptor decode. The first payload
beat arrives two cycles after CHECK at the earliest, so N is ready before
``o_uci_start``. An assertion checks this, and the safety task of the proof
proves it.

.. list-table:: UCI job port to kal_enc
   :header-rows: 1
   :widths: 24 76

   * - Signal
     - Meaning, held from CHECK until the next UCI job
   * - ``o_uci_a``
     - A
   * - ``o_uci_e``
     - E of the whole packet
   * - ``o_uci_two_blocks``
     - C = 2
   * - ``o_uci_log2_n``
     - log2 N of each code block

The result header of a UCI job with status OK carries E and K of one block,
N, and BLOCKS = C. Every other status leaves these fields 0.

Deadline and abort
~~~~~~~~~~~~~~~~~~

kal_jobq passes the expiry pulse of the locked bank to kal_srch as
``i_deadline``. A bank can expire after its lock was granted but before the
job starts, so such a pulse is held and given in the cycle after
``i_job_start``. The job's DEADLINE flag is set when a deadline pulse reached
kal_srch before the abort level and the job has at least one SKIPPED or
ABORTED attempt. A pulse in the cycle of the abort or later is ignored for the
flag, because the abort has already stopped the job.

An abort pulse from kal_regs marks every job held in a slot that is not yet
final. Each marked job ends at the end of its current phase as the
specification lists it. A running decode job gets ``i_abort`` as a level until
kal_srch reports it done, and a UCI job in encoding gets one ``o_uci_abort``
pulse. New descriptors are not fetched while the abort is in progress.
``o_abort_done`` pulses once both slots are empty and the writer is idle, so
every job the block held, and every result write already in flight, has its
write response.

Result writer
~~~~~~~~~~~~~

The writer takes one finished job at a time, the high slot's job first, but
the low slot's final job goes first when the writer's previous job came from
the high ring. A UCI result therefore waits behind one high-ring record at
most, even while malformed high-ring jobs end faster than their records are
written. The record is
4 + 2 ATTEMPTS + 4 HITS beats long (at most 292), and it is cut into bursts
of at most 16 beats that end at each 4 KB page. Three copies of the same
split run on the AW channel, on the W channel (for ``wlast``) and on the B
channel (for the address of a failing burst), so the AW channel can run ahead
of the data without a burst queue.

- Header beats are built from the job's entry. Attempt records and hits are
  read from kal_srch, whose read ports return data one cycle after the index.
  Jobs that kal_srch never ran write SKIPPED records (first byte 8, the rest
  0).
- Beats pass through one register stage into a 4-entry FIFO. A beat is issued
  only when the FIFO and the stage hold at most two beats, so ``wready`` has
  no combinational path to the kal_srch read ports and the W channel still
  runs at one beat per cycle.
- After the last write response the writer pulses ``o_job_retire`` and the
  ring's consumer step in the same cycle, with the first failing burst's
  address when a response was SLVERR or DECERR.
- A descriptor read error also passes through the writer as an entry that
  writes nothing. It pulses ``o_fetch_error`` and the consumer step, so
  consumer steps stay in ring order behind a result still being written.

Read and write channels run concurrently. The next job's descriptor,
candidate and payload reads may overlap the previous job's result write. Only
the start of the next decode job waits until the writer has read the last
record and hit from kal_srch.

Verification
~~~~~~~~~~~~

The unit test drives kal_jobq with cocotbext-axi's AXI RAM as memory, with
injected read and write errors and random stalls on all five channels, and
with small stand-ins for kal_srch, kal_enc, the lock port and the kal_regs
side. Expected records and headers are built from the memory formats of the
specification. A SymbiYosys proof by k-induction (four-entry rings, an
abstract memory that answers every handshake within two stall cycles with any
response, and kal_srch and kal_enc abstracted with bounded delays) shows that
every consumer step carries exactly one retired result or one fetch error,
that descriptors are fetched in ring order, each once, and that every held
job retires within a bound (section Job queue proof of the verification
plan). That bursts keep to 16 beats inside a 4 KB page and that handshake
payloads hold until accepted is checked by assertions in the simulations.

Decode job engine (kal_srch)
----------------------------

kal_srch runs one PDCCH or PBCH job on the bank that kal_jobq has locked for it. It walks the candidate list in
order, checks and prepares each attempt, hands it to the decoder core, and keeps the attempt records and the hit
table until the job ends. kal_jobq then reads both through two registered read ports while it writes the result.

The engine is split into four units:

- kal_srch_issue walks the entries, makes the attempt-level checks, derives the attempt parameters and runs the
  prepare pipeline (read-out, rate recovery, construction) up to the core start.
- kal_srch_rec holds the 48 attempt records and counts the final statuses at job end.
- kal_srch_hits holds the 48-entry hit table, settles deduplication and serves the hits in attempt order.
- kal_pbch_payload descrambles and de-interleaves a PBCH winner before it enters the hit table.

Attempt pipeline
~~~~~~~~~~~~~~~~

Each entry takes four cycles from its read address to the start of its prepare. The first cycle reads the entry
from kal_jobq's buffer, the second decodes it and makes the checks, the third derives N, the gate and the core
parameters, and the fourth picks the rate matching class. A malformed entry is recorded in the third cycle and the
walk moves on.

The prepare starts the read-out of kal_llr_in and the construction in kal_cons in the same cycle. kal_rrec is started
on an OK verdict, which is always at least eleven cycles before the first LLR beat, so it never has to be aborted for an
ALL_ZERO or ERASED candidate. A prepared attempt waits until the core is idle. Its start swaps the kal_cons and kal_rrec
buffers, and the next entry is read in the following cycle, so the prepare of attempt i+1 runs while attempt i
decodes. The core is never started in the cycle in which it presents an outcome, which costs one cycle per attempt.

.. list-table:: Prepare and decode, measured with the real front end and core (make test, test_srch.py)
   :header-rows: 1

   * - Case
     - Prepare (read-out start to rate recovery done)
     - Decode
     - Core idle between attempts
   * - AL 8, E = 864, N = 512, L = 8, DCI with A = 64
     - 143
     - 615
     - 1
   * - AL 16, E = 1,728, N = 512, L = 8, noise with A = 140
     - 259
     - 721
     - 1
   * - AL 2, E = 216, N = 256, L = 4, DCI with A = 20 to 24
     - 52
     - 323
     - 1

The construction runs beside the read-out, and the core never waited for it in these runs. The prepare does not
hide behind a decode that is shorter than itself. In the candidate walk test an AL 1 attempt at N = 64
decodes in 105 cycles, and the AL 16 prepare that follows leaves the core idle for 169 cycles. A full list of 48
AL 2 attempts takes 13,871 cycles from job start to ``o_job_done`` (test_srch.py, ``make test``).

Checks and parameters
~~~~~~~~~~~~~~~~~~~~~

The checks are those of the specification, made against the CCE count of the locked bank. E = 0 resolves to
108 x AL, K is A + 24, and an explicit N is taken as given. Otherwise log2 N comes from select_log2_n with n_max = 9.
The gate is (METRIC_THR x E) >> 8. PDCCH attempts take c_init from the scrambling identity that the entry names, and
the core gets the job's RNTIs with a valid mask of RNTI_COUNT bits. A PBCH job is one attempt over eight CCEs with
A = 32, E = 864 and N = 512, descrambled from N_ID_CELL with the offset v x 864, and the core gets a single RNTI 0.

Records
~~~~~~~

The records are a 48-word flop array. Each word is written exactly once, either by the walk (MALFORMED, ALL_ZERO,
ERASED) or by the core outcome of a decoded attempt. A record that was never written reads as SKIPPED, so a job that
stops early needs no sweep over the entries it did not reach. A stored HIT that lost its group reads as
DUPLICATE with DUP_OF from the hit table. The status counts are made in one pass of at most 48 cycles at job end,
and the same pass lists the HIT attempts in order for the hit read port.

Hits and deduplication
~~~~~~~~~~~~~~~~~~~~~~

A hit is stored at its attempt index with its payload (bits past A cleared), A, RNTI value and index, absolute
metric and E. On insertion it is compared with every stored hit at once on A, payload and RNTI value. Every entry keeps
a pointer to the best member of its group, and exactly one member of a group points at itself. The insertion then
takes three more cycles: the group's best is selected one-hot, the two products M_new x E_best and M_best x E_new
are formed, and the group pointers are updated. The new hit is the later attempt, so it takes over the group only
when its product is strictly smaller. Insertions are at least one decode apart, and the job does not end while one
is in flight.

The parameter ATTEMPTS (2 to 48, default CAND_MAX) sets the number of attempt records and hit entries, for reduced
builds. Every entry keeps its own write decode, group comparator, best pointer and count-pass slot, so a reduced build
is the same engine over fewer entries. The candidate walk, the index ports and the record and hit formats keep their
full width. A job of a reduced build must list at most ATTEMPTS candidates, because kal_jobq still accepts 48, and an
assertion checks the count at the job start. At ATTEMPTS = 12 kal_srch synthesizes to 29,107 cells with +1.63 ns of
setup slack at the layout's port delays (``make synth-unit TOP=kal_srch PARAMS="ATTEMPTS=12"``). The metric threshold is
registered in the entry state, so the gate multiply starts from two registers.

Deadline and abort
~~~~~~~~~~~~~~~~~~

The deadline pulse of the locked bank and the abort level stop the job in the cycle they arrive. Nothing starts
from then on. A prepare in progress and a prepared attempt are dropped, and the read-out and rate recovery are aborted.
The decode in flight gets the core abort in the same cycle and ends within 16 cycles as ABORTED, with its E, N,
LEAVES and CYCLES. An outcome that the core presents in the cycle of the stop is also recorded as ABORTED, because
the expiry pulse arrives one cycle after its slot tick. An outcome presented one cycle earlier, in the cycle of the
tick, is kept. Attempts with a status keep it, and every other one reads as SKIPPED.

The job status is ABORTED when the abort arrives before every attempt has its final status, and OK otherwise. With
job status OK, any SKIPPED or ABORTED attempt comes from the deadline, so kal_jobq can derive the DEADLINE cause
from the counts.

Ports
~~~~~

.. list-table:: kal_srch ports besides the job port of kal_jobq
   :header-rows: 1

   * - Port
     - Dir
     - Peer
     - Function
   * - ``o_erase_thr``, ``o_norm_target``
     - out
     - kal_llr_in
     - The job's sampled ERASE_THR and NORM_TARGET
   * - ``o_rd_*``, ``i_rd_*``
     - out, in
     - kal_llr_in
     - Read-out start, candidate, abort, idle and verdict
   * - ``o_rrec_*``, ``i_rrec_*``
     - out, in
     - kal_rrec
     - Attempt start with c_init, offset, E, K, log2 N and class, abort, done, erased, swap
   * - ``o_cons_*``, ``i_cons_*``
     - out, in
     - kal_cons
     - Build with K, E, log2 N (no PC bits, CRC interleaving on), busy, built, swap
   * - ``o_core_*``, ``i_core_*``
     - out, in
     - kal_core
     - Start with core_att_t, idle, abort, done and result
   * - ``o_attempt_end``, ``o_attempt_cycles``, ``o_attempt_watchdog``
     - out
     - kal_regs
     - One pulse per decoded attempt with its cycle count

Top level (kal_top)
-------------------

kal_top only connects the units, and its ports are those of the interface specification. kal_regs feeds kal_jobq
with the configuration, the ring registers and the abort, and takes the job, fetch, attempt and bank events. The
bank expiry pulses go both to kal_llr_in and to kal_jobq, which routes the expiry of the locked bank to kal_srch as
its deadline. kal_jobq drives the bank lock of kal_llr_in and the job port of kal_srch. kal_srch drives the read-out,
kal_rrec, kal_cons and kal_core. The read-out streams straight into kal_rrec, and kal_core reads its channel LLRs
from kal_rrec and its tables from kal_cons.

kal_jobq hands UCI jobs to kal_enc, which drives ``m_axis_uci`` and STATUS.UCI_ACTIVE. kal_cons is shared by kal_srch
and kal_enc, each on its own request port, and kal_cons selects the request. kal_top holds no logic besides its units
and an unused-signal sink that synthesis removes, so every gate of the block is in exactly one layout run.

UCI encoder (kal_enc)
---------------------

kal_enc turns one UCI job from kal_jobq into a buffered packet of E coded bits,
encoded as one code block or as two, and then streams it out on ``m_axis_uci``.
It is split into kal_enc_crc (CRC attach and the bit stream for placement),
kal_enc_polar (u vector with PC bits and the polar transform), kal_enc_rm (rate
matching, channel interleaver and buffer writes) and kal_enc_out (output buffer
and stream). kal_enc holds the job parameters, requests the construction from
kal_cons and sequences the other units. Sizes live in kal_enc_pkg.

A job runs through three phases and a drain. A two-block job runs PREPARE
and ENCODE once for each block, and the rate matching of block 0 overlaps the
PREPARE of block 1 (section Two code blocks). The job retires with
``o_uci_done`` at the end of the last MATCH, and the drain of the packet
overlaps nothing else in the encoder.

.. list-table:: Encoder phases
   :header-rows: 1
   :widths: 18 52 30

   * - Phase
     - Work
     - Cycles
   * - PREPARE
     - CRC pass over the block's payload bits, and for the first block in parallel the kal_cons build and the size of
       the channel interleaver triangle
     - one per 32 payload bits for the CRC, up to 132 for the build
   * - ENCODE
     - Placement of c and the PC bits into u, one chunk of 32 positions per cycle, then log2 N butterfly stages
     - N / 32 + log2 N, plus a few cycles of start-up
   * - MATCH
     - Rate matching and channel interleaving, 16 coded bits per cycle within one column, packed into 32-bit words
     - one per 16 entries of each column, plus 4
   * - Drain
     - Buffer read onto ``m_axis_uci``
     - ceil(E / 32) beats at one per cycle

CRC and bit stream
~~~~~~~~~~~~~~~~~~

The payload buffer of kal_jobq is read one 64-bit word per request. Words go
through a two-entry FIFO into a 96-bit window, and consumers take from the
bottom of the window. The window is filled whenever at most 32 bits remain
in it, so it never starves a consumer taking 32 bits per cycle.

The CRC pass takes 32 bits per cycle. The CRC starts from zero, so leading zeros
leave it unchanged, and we preload the window with zeros so that the block's
last payload bit ends a chunk. The pass then needs no partial step. CRC-6 and
CRC-11 are both unrolled over 32 bits and selected by A. Both come from one tap
function of the generator polynomial and width, so the CRC-6 runs in the low six
bits of the 11-bit state. Each next-state bit is the parity of its taps over the
chunk and the state, because the serial form maps to a chain of about 30 XOR
gates.

The second pass streams c_0 to c_(K-1) for placement. Each payload word is
re-read, bits past the block's last payload bit are replaced by the CRC bits
(CRC bit k, the coefficient of x^(L-1-k), goes to c_(K-L+k)), and bits past K
are zero. The bounds of the block within a word are worked
out when the word's read is issued and are registered with it, so the word is
masked and the CRC bits are shifted in with small decoders when it arrives. With
the position compares in the word's cycle, that path had +1.6 ns of setup slack
at LOG_N_MAX = 9.

Construction
~~~~~~~~~~~~

kal_enc asks kal_cons for the K and E of one code block, log2 N, n_PC, n_PC^wm
and no CRC interleaving. That is K = A + 6 or A + 11 and E for one block, and
K_r and E_r with n_PC = 0 for two blocks, which share one build. The build is
issued once kal_cons is not busy, and the swap follows ``o_built``. Placement
starts in the cycle after the swap, when the new tables are current, and only
after the CRC pass is done. kal_enc uses only the frozen and PC masks, where PC
positions are also marked frozen.

Placement and PC bits
~~~~~~~~~~~~~~~~~~~~~

Placement handles 32 u positions per cycle in three stages. A fetch stage
registers the frozen and PC masks of the next chunk one cycle ahead, chunk 0
in the cycle of the start. The mask stage counts the information bits below
each position of the fetched chunk with a parallel prefix of five adder levels
and registers the counts with the masks. In the next cycle position i of the
chunk takes window bit prefix(i), and the window drops as many bits as the
chunk holds. The chunk waits while the window holds fewer bits than it needs,
and the stages ahead of it wait with it, so a chunk still enters placement in
every cycle the window allows.

The cyclic shift register y0..y4 of 3GPP TS 38.212 clause 5.3.1.2 is kept as
five parities, one per class of the u index modulo 5. An information bit at
index n adds into the parity of class n mod 5, and a PC bit at index n takes
that parity as it stands. A chunk of 32 advances the class of its first
position by 2, so the five parities are rotated by two positions after each
chunk.

Polar transform
~~~~~~~~~~~~~~~

The u vector is one 1,024-bit register. Stage s adds u[i + 2^s] into u[i] for
every i with bit s clear, one stage per cycle for s = 0 to log2 N - 1, which
gives x = u G_N in natural order. Bits at and above N are never read.

Rate matching and channel interleaver
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The output f_j is produced in channel interleaver order, so the buffer is
written strictly in sequence. With T the smallest side with
T (T + 1) / 2 >= E, entry (i, j) of the triangle holds
e_k with k = i T - i (i - 1) / 2 + j, and the output reads column j from row 0
down. T is found by a seven-step binary search on T (T + 1) / 2 < E while the
earlier phases run.

The column walk keeps the column j, the row i, k of row i, T - i and the rows
left in the column. Lane l (l = 0 to 16) computes
k + l (T - i) - l (l - 1) / 2 with constant multipliers, and it is valid while
its row exists and its k is below E. Entries past E are always the last rows of
a column, so the valid lanes form a prefix and the first 16 lanes give up to
16 outputs. Lane 16 only tells whether the column continues in the next cycle.
No cycle spans two columns.

The lane flags are registered and counted in the next stage, so the count does
not follow the lane compares in the walk's cycle.

Each valid lane then maps k to the codeword index. Bit selection gives
n = (k + N - E) mod N under puncturing and k mod N otherwise, which covers
repetition and shortening alike. The sub-block interleaver of clause 5.4.1.1
gives J(n) = P(n div (N / 32)) N / 32 + n mod (N / 32), where the division is
a shift by log2 N - 5. A 1,024-to-1 multiplexer per lane reads x[J(n)]. For
two code blocks, E stands for E_r throughout.

A packer collects the bits of each cycle behind the bits left over from the
previous cycle and writes a 32-bit word whenever one is complete. The last
word is padded with zeros, and a remainder after the last full word is flushed
one cycle later.

Output buffer and stream
~~~~~~~~~~~~~~~~~~~~~~~~

The 8,192-bit buffer is one kal_ram_2p (256 x 32). kal_enc_rm writes it
during MATCH, and kal_enc_out reads it only after ``o_uci_done``, so the two
ports never meet on one word. The drain issues a read whenever the two-entry
stream FIFO has room for the word once the pops up to its arrival are counted,
which sustains one beat per cycle and keeps ``tdata`` stable under
backpressure. ``tlast`` and ``tkeep`` come from the beat count.

``o_uci_idle`` stays low from ``i_uci_start`` until the last beat has been
accepted, and kal_jobq dispatches the next UCI job only then. A stalled
consumer therefore holds only the buffer, and the decode jobs keep running.

Two code blocks
~~~~~~~~~~~~~~~

kal_jobq raises ``i_uci_two_blocks`` with ``i_uci_start`` for a job that is
segmented, and gives the packet's E and the log2 N of each block. kal_enc
derives the block sizes itself.

.. list-table:: Code block sizes
   :header-rows: 1
   :widths: 30 30 40

   * - Value
     - One block
     - Two blocks
   * - K of each block
     - A + 6 or A + 11
     - ceil(A / 2) + 11
   * - E of each block
     - E
     - E_r = floor(E / 2)
   * - Payload of block 0
     - a_0 to a_(A-1)
     - a filler 0 for odd A, then a_0 to a_(floor(A/2)-1)
   * - Payload of block 1
     -
     - a_(floor(A/2)) to a_(A-1)
   * - CRC and PC bits
     - CRC-6 with n_PC = 3, or CRC-11
     - CRC-11 per block, n_PC = 0

Block 0 runs PREPARE and ENCODE as a one-block job does. When its butterfly
ends, the encoder goes back to PREPARE for block 1 and starts the CRC pass of
block 1 while block 0 is rate matched. Both blocks use the one u register of
kal_enc_polar, so the placement of block 1 starts only once the rate matcher
has read the last codeword bit of block 0 (``o_x_busy`` of kal_enc_rm low) and
the CRC of block 1 is done. An assertion checks that the u register is never
written while the rate matcher still has bits of it to read. The tables of
block 0 stay current, so block 1 needs no build.

The filler of block 0 is one zero preloaded at the bottom of the window for
the stream pass. The CRC pass needs no filler, because a leading zero leaves
the CRC unchanged. Block 1 starts inside the payload word that holds
a_(floor(A/2)). Its CRC pass reads from that word with the bits below the
block cleared, and its stream pass first drops those bits from the window, up
to 32 per cycle, before placement takes from it. Placement may meanwhile pass
a chunk that is all frozen.

The rate matcher is sized once per job from E_r, and it walks the triangle
once per block. The packer is not flushed after block 0, so the word that
holds packet bit E_r carries the last bits of block 0 and the first of block 1.
For an odd E the last cycle of block 1 counts one extra zero bit, f_(E-1), and
the flush writes it also when it starts a word of its own. The packet is E
bits long in every case.

The largest job, A = 1,706 and E = 8,192, is buffered 806 cycles after its
start without backpressure (10.2 coded bits per cycle). Each block's column
walk over a triangle of side 91 takes 295 cycles, and the placement and
butterfly of block 1 add about 45 cycles between the two walks.

Abort and reset
~~~~~~~~~~~~~~~

``i_uci_abort`` stops every phase of every block before the last MATCH ends and
returns the encoder to idle without ``o_uci_done``, so no beat is sent. An abort
in the cycle of ``o_uci_done`` is ignored and the packet is sent. A build that
kal_cons still runs at that point completes and is overwritten by the next
build.

A reset clears every control register. ``m_axis_uci_tvalid`` is gated by
``rst_n``, so no beat is offered in a reset cycle, and a packet cut by reset
ends without ``tlast``.

Measured figures
~~~~~~~~~~~~~~~~

Without backpressure, a one-block job is buffered 118 to 200 cycles after its
start for E up to about 1,100, mostly waiting for the construction. E = 4,096
takes 398 cycles and E = 8,192 takes 679 cycles, of which 576 are the column
walk (14.2 coded bits per cycle). Small E falls below 8 bits per cycle in
MATCH, because the columns are shorter than 16 entries.

.. list-table:: Two-block jobs without backpressure
   :header-rows: 1
   :widths: 14 14 14 26 32

   * - A
     - E
     - N
     - Cycles to ``o_uci_done``
     - Coded bits per cycle
   * - 1,706
     - 8,192
     - 1,024
     - 806
     - 10.2
   * - 1,013
     - 8,192
     - 1,024
     - 759
     - 10.8
   * - 1,013
     - 4,096
     - 1,024
     - 489
     - 8.4
   * - 361
     - 2,000
     - 1,024
     - 301
     - 6.6
   * - 1,706
     - 1,728
     - 1,024
     - 390
     - 4.4
   * - 360
     - 1,088
     - 512
     - 247
     - 4.4
   * - 1,013
     - 1,036
     - 1,024
     - 331
     - 3.1

Unit synthesis at the slow corner (``make synth-unit TOP=kal_enc``) gives
44,715 cells and 0.642 mm2 without the buffer macro. Timed before placement at
96 MHz, the worst setup slack is +2.62 ns, from the packer's stage valid of
kal_enc_rm through the end of MATCH and the placement start into the mask fetch
of kal_enc_polar. The hold paths from the packer into the buffer macro inputs
fail by 0.74 ns before layout and are left to hold repair in layout.

The parameter LOG_N_MAX of kal_enc (6 to 10, default 10) sets the largest code
length it encodes. It sizes the u register and the butterfly, the chunk select
of the mask fetch (2^LOG_N_MAX / 32 chunks) and the 2^LOG_N_MAX-to-1 codeword
select of each of the 16 rate-matching lanes. kal_enc_crc, kal_enc_out and the
ports of kal_enc keep their size, and an assertion flags a job with log2 N above
LOG_N_MAX. At LOG_N_MAX = 9 kal_enc has 28,075 cells with +3.74 ns of setup
slack, from ``i_uci_two_blocks`` into the puncturing offset of kal_enc_rm
(``make synth-unit TOP=kal_enc PARAMS="LOG_N_MAX=9"``). Before the lane count
moved out of the walk's cycle, the step counter of kal_enc_rm had +2.41 ns
there, and the first layout of kal_enc missed setup on it by 0.04 ns after
global routing. A Yosys equivalence run proved the default build equal to the
one without the parameter.
