# Kalmia-SCL

Kalmia-SCL is a polar codec IP block for the control channels of a 5G NR non-terrestrial terminal. It decodes PDCCH
by blind search and PBCH with a CRC-aided successive-cancellation list decoder (list size 8, 4 or 2, 4-bit leaves),
and it encodes uplink UCI. The RTL is hand-written SystemVerilog for IHP SG13G2 at a single 96 MHz clock.

```
 s_axil ──► kal_regs ── config, counters, slot tick, irq
 m_axi  ◄─► kal_jobq ── job ──► kal_srch ── attempt ──► kal_cons ── tables ─────────────┐
               ▲                   │  └───────────────► kal_llr_in ─► kal_rrec ─┐       │
               │ records, hits     │                    ▲ s_axis_llr            ▼       ▼
               └───────────────────◄── outcome ── kal_core (kal_dec, kal_tree, kal_leaf, kal_sort, kal_list)
               └── UCI job ──► kal_enc ──► m_axis_uci
```

## Features

- PDCCH blind search of up to 48 candidates per job against up to eight RNTIs, with per-candidate checks, duplicate
  hits from nested candidates settled at the end of the job, and a shadow rule against DCIs of other terminals whose
  RNTI is close to ours.
- PBCH decode with payload descrambling and de-interleaving, and UCI encode (CRC-6 with PC bits or CRC-11, rate
  matching with the channel interleaver) into an 8,192-bit buffer drained onto a 32-bit AXI4-Stream.
- List size 8, 4 or 2 per job, N from 32 to 512 for decode and up to 1,024 for encode, repetition, puncturing and
  shortening, all selected at run time in one design.
- Slot ingest into two SRAM banks with per-CCE erasure flags and per-candidate normalization to 6-bit sign-magnitude.
- Early stop when every path has failed its CRC, an exact metric gate, slot-tick deadlines, stale-slot handling and a
  software abort that ends every fetched job with a result.
- AXI4-Lite registers with a level interrupt and per-cause saturating error counters (`include/kal_regs.h`).

The ports, registers, memory formats and the exact arithmetic are specified in `doc/interface.rst`. The
microarchitecture is in `doc/design.rst`, the test plan in `doc/verification.rst`, and the findings of the plan
reviews in `doc/design_review.rst`.

## Build and test

The test command, which CI runs through `.ci/run`, is:

```
make ci
```

`make ci` runs the tests once, on coverage builds (cocotb on Verilator through pytest), and checks the merged coverage
of that run (`coverage`). Beside it, at a lower priority, it runs `lint` (format check, Verilator `-Wall` and slang on
every file list in `rtl/`), `elab` (Yosys with `read_slang`, failing on a latch, combinational loop, undriven or
multiply driven net), `formal` and `mutants`, and it fails when any of them fails. `make test` runs the same tests on
plain builds. `.ci/run` installs the pinned Python packages of `dv/requirements.txt` into a virtual environment and
ccache when it is missing. Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys and Verible must be on `PATH`.
On a fresh clone, with the virtual environment and the ccache folder created from scratch, `.ci/run` passed in
11 min 56 s on an 8-core machine of 24 GiB that was also running a gate-level run (241 pytest nodes in 10 min 52 s,
one of them skipped, `make ci` done after 11 min 39 s). The last run, on the same RTL beside two layout runs of 4
cores each that had priority over it, passed in 40 min 49 s. Without other load an earlier version with 180 nodes
took 14 min 50 s.

Outside CI, `accuracy` and `false-detection` run the statistical measurements on the model, `synth-unit TOP=<unit>`
(with `PARAMS="NAME=VALUE ..."` for a reduced size) synthesizes one unit against the slow-corner library of the PDK,
`synth` does the same for the whole block, `pnr` lays out every unit with OpenROAD-flow-scripts (`FLOW_HOME` names
its flow directory, `UNIT=<unit>` runs one), and `gls` runs the gate-level checks on the unit netlists of `synth-unit`
(`gls-reset` from X on Icarus, `gls-top` with unit netlists in kal_top).

| Folder | Content |
|---|---|
| `rtl/` | RTL, one file list per top (`rtl/kal_top.f` is the whole block), and `gen_kal_tables.py`, the generator of `kal_tables_pkg.sv` |
| `dv/model/` | bit-exact reference model `kal_model` and the floating-point CA-SCL peer |
| `dv/tests/` | unit and top-level tests; `dv/tb/` test harness tops; `dv/sim_models/` our models of the SRAM macros |
| `dv/formal/`, `dv/coverage/`, `dv/mutants/` | proofs, coverage points and exclusions, and the table of deliberate test bugs |
| `dv/gls/` | gate-level reset testbench and netlist runners |
| `doc/` | specification, design, verification plan and design review |
| `syn/` | synthesis and layout scripts |
| `include/` | register header |

py3gpp 0.6.0 is the independent peer for the construction tables, CRC, polar encoding, repetition rate matching and
PBCH (`nrBCH`, `nrBCHDecode`). It has no puncturing, shortening, channel interleaver or PC bits, and its
`nrRateMatchPolar` and `nrRateRecoverPolar` stop the process outside repetition, so the model implements those from
3GPP TS 38.212 clause 5.4.1 and never calls py3gpp there. Its `nrPolarDecode` is a min-sum SC decoder that ignores the
list size, so the floating-point CA-SCL peer is the model's own decoder on py3gpp's construction, checked to equal
`nrPolarDecode` bit for bit at list size 1.

## Measured results

Every figure names the make target that measured it. The targets of the requirements are given beside each.

| Figure | Measured | Target | Target of make |
|---|---|---|---|
| Longest attempt, N=512, L=8, eight RNTIs, A from 12 to 140 | 649 cycles | 1,200 | `test` |
| Noise-only average, same settings, A=40 / A=140 | 481 / 579 cycles | 600 | `test` |
| 48 attempts, from the slot's last LLR beat to the first result beat | 31,409 cycles | 67,200 | `test` |
| Gap to the floating-point CA-SCL at 1% BLER, 40-bit DCI, L=8, AL2 / AL8 | 0.02 / 0.17 dB | 0.3 dB | `accuracy` |
| Same gap at AL8 with a quarter of the CCEs erased | 0.17 dB | 0.5 dB | `accuracy` |
| False passes in noise-only, all-zero, saturated-random, wrong-RNTI, near-RNTI and sparse attempts | 0 in 50,004 (8,334 per category) | 1 in 50,000 | `false-detection` |
| RTL line and branch coverage, 47 cover points all hit | 99.8% / 99.5% | 90% | `coverage` |
| Mutants killed (40 rows, two waived as equivalent) | 38 | all but two waived | `mutants` |

The cycle figures are those that the tests of `make test` printed in the last `make ci` run, on its coverage builds.
The winner's metric compare sits in the first of the two winner stages, so the attempt latency did not change. The
capacity figure was 31,407 cycles in the last run before the winner change, and the cause of the two cycles was not
looked into. The accuracy runs use 20,000 frames per point with the reset values METRIC_THR = 512 and SHADOW_MARGIN = 16. The
false-detection run draws its near-RNTI attempts from RNTIs that differ from a listed one in the low four bits. Both
were run again on the model after the winner became the best-metric unfailed path, with the same figures, and so were
the near-RNTI and saturated-random runs of the known issues.

`make formal` proves with SymbiYosys, at N=32 and L=4, that after every leaf kal_list holds exactly min(L, distinct
prefixes) active paths with distinct decision vectors, that every pointer of an active path names a row an ancestor
wrote, and that the best metric is 0 (k-induction, so for every depth). For kal_jobq, with rings of four entries and
the engine and AXI4 peer abstracted with bounded delays, it proves by k-induction that every consumer step carries
exactly one result or one logged fetch error, that results and descriptors are neither lost nor doubled, that a
waiting job ended by an abort gets its result, that a job at the head retires within 267 cycles (high ring) or 177
cycles (low ring, whatever the high ring does), and that a final low-ring job retires within 93 cycles. For kal_core
at N=32 and L=4, with kal_list's outcome cut to free values, it proves by k-induction that every attempt ends within 82
cycles and never by its watchdog (bound 142), and that an abort ends it within two cycles.

Unit synthesis at the slow corner (1.08 V, 125 C) at 96 MHz, before placement and without wire load, after
pre-placement buffering (`make synth-unit TOP=<unit>`). These runs used the former unit constraints with 1.0 ns port
delays. The tables below and in the Layout section use the layout's 2.0 ns.

| Unit | Cells | Worst setup slack |
|---|---|---|
| kal_regs | 3,779 | +4.64 ns |
| kal_jobq | 23,470 | +1.75 ns |
| kal_llr_in | 21,820 | +0.76 ns (SRAM read) |
| kal_rrec | 61,109 | +5.39 ns |
| kal_cons | 88,665 | +2.27 ns |
| kal_tree | 311,204 | +1.77 ns |
| kal_leaf | 18,511 | +4.57 ns |
| kal_list | 78,647 | +3.21 ns |
| kal_srch | 84,071 | +1.42 ns |
| kal_enc | 44,416 | +2.26 ns |
| kal_core | 444,256 | +3.95 ns |
| kal_top (`make synth`) | 762,570 | +0.76 ns |

Six units timed again at full size with the present `syn/constraint.sdc` (`make synth-unit TOP=<unit>`). kal_sort's
worst hold path runs from a port straight into a flop and is left to the layout's hold repair:

| Unit | Cells | Worst setup slack | Worst hold slack |
|---|---|---|---|
| kal_llr_in | 22,625 | +0.76 ns (SRAM read) | -0.60 ns (SRAM inputs) |
| kal_rrec | 61,059 | +5.29 ns | +0.08 ns |
| kal_cons | 87,950 | +4.18 ns | +0.09 ns |
| kal_tree | 280,950 | +2.16 ns | +0.07 ns |
| kal_sort | 60,969 | +3.47 ns | -0.04 ns |
| kal_list | 81,123 | +3.72 ns | +0.05 ns |
| kal_srch | 84,250 | +1.68 ns | +0.01 ns |

kal_list's row predates the path ranking. With the ranking and before its masks were registered it gave 83,344 cells,
+3.63 ns of setup and +0.05 ns of hold slack at full size, and kal_dec without the trace inputs 2,800 cells and
+4.52 ns.

## Layout

`make pnr` lays out every module of kal_top in exactly one run of the stock OpenROAD flow, from `syn/config.mk` and
`syn/constraint.sdc` at 96 MHz with the slow corner (1.08 V, 125 C) and the fast corner (1.32 V, -40 C for the
standard cells, -55 C for the SRAM macros), and `syn/pnr_report.py` prints one line per unit: cells, area, router DRC
count, unrouted nets, antenna violations, and the worst setup and hold slack at each corner from the parasitics
extracted from the routed design. A unit passes with every net routed, no router DRC violation and no negative slack
at either corner. Antenna violations are reported beside these and do not fail a unit. kal_top itself holds no logic
besides its units. Placement density is 0.55, global routing keeps a fifth of every routing layer free, and after
global routing the antennas are repaired again with a 30% ratio margin (`syn/antenna.tcl`). kal_dec has 5,544 ports
and little logic, so its die is sized for its pins (10% utilization, pins one track apart), and its clock pin sits
alone in the middle of the left edge with no other pin within 10 um (`syn/clk_pin.tcl`). The flow's memory guard
counts kal_srch's hit table, a flop array, five constant tables of 256 x 24 bits in kal_list's kal_crc and a constant
table of 8 x 961 bits in kal_rrec's kal_gold, which map to logic, so those three units have a larger
SYNTH_MEMORY_MAX_BITS.

The SDC measures every port delay against the clock pin of one of the unit's flops, so after clock-tree synthesis the
ports see the clock as the flops do. Every unit boundary has one hold budget. An output changes no earlier than the
clock edge (0.1 ns minimum output delay against the 0.1 ns hold uncertainty), and an input is assumed to change no
earlier than that edge (0 ns minimum input delay), so a path between two units pays its hold guard once, in the
receiving unit. The maximum port delays are 2.0 ns and the setup uncertainty 0.3 ns. Every unit repairs hold to a
0.1 ns margin (HOLD_SLACK_MARGIN) except kal_llr_in and kal_enc, the two units with an SRAM macro, which repair to
0.2 ns. The flow repairs hold for the last time after global routing, and in kal_llr_in's second run two address pins
of the SRAM macro lost 0.15 ns of hold slack between that repair and the routed design.

`syn/cts_report.tcl` prints the clock insertion delay and skew of each unit after clock-tree synthesis, and
`make hold-cause UNIT=<unit>` splits the hold endpoints below the margin on the tree before hold repair into those
that the clock skew makes (they would meet the margin if launch and capture clocks arrived together) and those that
short logic makes. At the fast corner:

| Unit | Insertion delay min / median / max | Endpoints below the margin | Made by the tree | Made by the logic | Hold buffers |
|---|---|---|---|---|---|
| kal_dec | 0.28 / 0.35 / 0.39 ns | 809 | 64 (64 from input ports) | 745 (741 from input ports) | 816 |
| kal_jobq | 0.71 / 0.84 / 1.06 ns | 703 | 304 (53 from input ports) | 399 (201 from input ports) | 802 |
| kal_llr_in | 0.87 / 0.95 / 1.13 ns | 4,177 | 53 (2 from input ports) | 4,124 (138 from input ports) | 4,444 |
| kal_srch | 0.65 / 0.80 / 1.09 ns | 550 | 352 (266 from input ports) | 198 (192 from input ports) | 398 |
| kal_sort | 0.32 / 0.36 / 0.44 ns | 93 | 11 | 82 (5 from input ports) | 109 |
| kal_leaf | 0.61 / 0.70 / 0.80 ns | 111 | 87 | 24 (24 from input ports) | 95 |
| kal_cons | 0.82 / 0.90 / 0.99 ns | 48 | 4 (4 from input ports) | 44 (2 from input ports) | 54 |

The margin is 0.1 ns, and 0.2 ns for kal_llr_in, whose row comes from its passing run with that margin. Its second run
at 0.1 ns had 414 endpoints below the margin, 380 of them made by the logic, and 427 hold buffers. The hold buffers are
those that the flow inserted after clock-tree synthesis and after global routing together.
kal_dec's row comes from its passing run on its present RTL, and kal_sort's from its RTL before stage 1 stopped
selecting the metrics. The logic makes most endpoints in kal_dec, kal_jobq, kal_llr_in, kal_cons and
kal_sort, so the clock-tree settings stay at the flow's defaults. In kal_leaf and kal_srch the tree makes most of them,
but they cost only 95 and 398 hold buffers, and both units pass. On kal_jobq's tree of an earlier run the same count
at the former 0.2 ns margin gave 7,081 endpoints, 7,035 of them made by the logic, most of them a flop that feeds its
own D input. That margin, and not the tree, gave the 7,887 delay cells of that run. A trial on the placement of that
run with a clock buffer every 300 um (CTS_BUF_DISTANCE) cut the skew from 0.26 to 0.09 ns and the hold buffers from 556
to 438, and it was not taken further because the runs had started with the default tree.

A unit over 40,000 cells at full size is laid out at a reduced size set by its top parameters, which keeps the same
circuit with fewer paths, entries or code positions:

| Unit | Size laid out | Cells at that size (`synth-unit`) | Full size |
|---|---|---|---|
| kal_tree | L=4, LOG_N_MAX=6 | 34,673 | 311,204 |
| kal_sort | L=4 | 19,608 | 60,969 |
| kal_list (with kal_psum, kal_crc) | L=4, LOG_N_MAX=8 | 35,848 | 81,123 |
| kal_srch | ATTEMPTS=12 | 29,107 | 84,071 |
| kal_rrec | LOG_N_MAX=8 | 34,021 | 61,109 |
| kal_cons | LOG_N_MAX=7 | 35,376 | 87,950 |
| kal_enc | LOG_N_MAX=9 | 27,860 | 44,416 |

kal_regs, kal_jobq, kal_llr_in, kal_dec and kal_leaf are laid out at full size.

Timing at the layout sizes, with the port delays and uncertainty of the layout SDC, at the slow corner before placement
and after pre-placement buffering (`make synth-unit TOP=<unit> PARAMS="..."`). The kal_srch and kal_rrec runs came before the port delays were
referenced to a flop clock pin, which changes no setup figure before clock-tree synthesis:

| Unit | Size | Cells | Flops | Worst setup slack | Worst path |
|---|---|---|---|---|---|
| kal_tree | L=4, LOG_N_MAX=6 | 34,673 | 2,832 | +3.95 ns | `i_ptr` to the output register, 16 levels |
| kal_sort | L=4 | 19,608 | 1,079 | +4.15 ns | `i_ext_metric` to the picks of path 3, 17 levels |
| kal_list | L=4, LOG_N_MAX=8 | 35,848 | 3,139 | +3.88 ns | `i_att` to the RNTI bits of kal_crc's lookahead, 19 levels |
| kal_srch | ATTEMPTS=12 | 29,107 | 4,848 | +1.63 ns | hit weight multiply, `new_e_r` to `best_weight_r`, 37 levels |
| kal_rrec | LOG_N_MAX=8 | 34,021 | 5,701 | +5.39 ns | channel buffer block to block, 17 levels |
| kal_cons | LOG_N_MAX=7 | 35,376 | 3,076 | +4.06 ns | `crc_count_r` to the CRC-chain order in the table words, 20 levels |

Before the metric threshold of kal_srch was registered, its job-port path into the gate multiply had +0.83 ns.

Layouts under the present `syn/config.mk` and `syn/constraint.sdc` (`make pnr UNIT=<unit>`):

| Unit | Size | Cells | Area (um2) | Slow setup / hold | Fast setup / hold | DRC | Unrouted | Antenna | Result |
|---|---|---|---|---|---|---|---|---|---|
| kal_regs | full | 5,964 | 83,274 | +3.359 / +0.347 ns | +5.559 / +0.078 ns | 0 | 0 | 0 | pass |
| kal_jobq | full | 39,621 | 702,111 | +1.446 / +0.285 ns | +4.454 / +0.085 ns | 0 | 0 | 0 | pass |
| kal_llr_in | full | 37,610 | 617,411 | +0.605 / +0.084 ns | +4.378 / +0.028 ns | 0 | 0 | 0 | pass |
| kal_srch | ATTEMPTS=12 | 41,000 | 597,409 | +0.971 / +0.295 ns | +4.675 / +0.058 ns | 0 | 0 | 0 | pass |
| kal_leaf | full | 27,937 | 343,196 | +1.425 / +0.259 ns | +5.480 / +0.053 ns | 0 | 0 | 0 | pass |
| kal_dec | full | 6,654 | 88,737 | +3.357 / +0.322 ns | +5.054 / +0.071 ns | 0 | 0 | 0 | pass |
| kal_cons | LOG_N_MAX=7 | 47,734 | 607,858 | +0.825 / +0.368 ns | +5.712 / +0.093 ns | 0 | 0 | 0 | pass |

kal_llr_in passes in its third run, the first with the 0.2 ns hold margin. Hold repair inserted 4,444 buffers, where
its second run with the 0.1 ns margin needed 427 and missed fast-corner hold by 0.043 ns on two address pins of the
SRAM macro (33,575 cells, slow +0.609 / +0.034 ns, fast +4.387 / -0.043 ns). After global routing the third run had
+0.592 ns of setup slack. Its worst fast-corner hold path now ends on a data pin of the SRAM macro, from
`u_bank.beat_data_r[5]`. kal_jobq's run is its first on its RTL
after the deadline and bank-lock fixes. Its run before those fixes had also passed (39,905 cells, slow +1.068 /
+0.287 ns, fast +5.216 / +0.079 ns). kal_dec passed (6,831 cells, slow +2.425 / +0.122 ns, fast +5.289 / +0.055 ns)
on its RTL before it gave kal_tree the op fields one cycle ahead, so that run no longer counts, and neither does a
later run that was still in detailed routing when it was stopped.

kal_list and kal_dec changed again with the best-metric winner, which moved the stop outcome from kal_dec into
kal_list. kal_dec's first run on that RTL, at 14% utilization, stopped in global routing (GRT-0232) after the antenna
repair had placed 313 diodes at its ports, where its 5,543 pins took 6,051 pin slots. Its second run, at 10%, passes.
It had +2.574 ns of setup slack after global routing with 816 hold buffers, and detailed routing reached 0 violations
in 11 iterations from 5,183. It took 31 min beside kal_list's run and a CI run. kal_list's first start stopped in
synthesis at the flow's memory guard (see above). In its run after that, global routing left +0.049 ns of setup slack, on the path from `i_att[179]`
through the payload and compare masks, the shadow compare and the status select to `o_final[184]`, after 162 hold
buffers. The masks on that path are now registered, and kal_list's run was stopped in its first detailed-routing
iteration. Its run on the present RTL and the runs of kal_rrec and kal_tree have not routed (Known issues). kal_sort's
earlier run under the present constraints was made on its RTL before the metric select moved to stage 2 and had no
result (Known issues). Its run at 33% on the present RTL had +0.354 ns of setup slack after global routing with 209
hold buffers, and it was in its first detailed-routing iteration when this was written.

kal_cons passes in its second run. That run routed again from the global route of its first run, which the flow had
kept and which is the same on the same input, and its detailed routing repeated the first run's counts exactly before
it went on: 57,888, 39,246, 35,955, 5,449, 243, 61, 27, 27, 3, 3, 3 and 0 violations after its twelve iterations. Two
antenna repair rounds with incremental routing left no antenna or routing violation. It had +0.61 ns of setup slack
after global routing with 54 hold buffers, and its detailed routing took 2 h 51 min with 4 cores beside kal_tree's run
and a CI run.

kal_jobq took 1 h 33 min from synthesis to the final report and kal_srch 2 h 0 min, side by side with 4 cores each and
with simulation and synthesis builds of other work beside them. kal_llr_in's third run took 1 h 50 min beside a run of
kal_enc and simulation, synthesis and gate-level builds. kal_dec's earlier run reached 0 detailed-routing violations in 14 iterations from 5,271, and two antenna repair
rounds removed the 7 antenna violations it left. kal_regs took 32 min, with 183 hold buffers where its former run
needed 993, and 6 detailed-routing iterations from 4,473 violations. kal_leaf's detailed routing reached 0 in 5
iterations from 19,197, and one antenna repair round removed its 2. It took 2 h 47 min beside kal_sort's run and
simulation builds.

Earlier runs under the former constraints (port delays against the ideal clock, a 0.2 ns hold margin, and 0.05 ns
for kal_dec) do not count for sign-off. kal_leaf passed under them (+0.08 / +0.70 ns slow, +4.91 / +0.10 ns
fast). kal_llr_in, kal_sort and kal_enc got through global routing
with +0.02, -0.02 and +0.03 ns of setup slack and were stopped in detailed routing or antenna repair. kal_rrec,
kal_cons, kal_srch, kal_tree and kal_list were not laid out under them.

## Known issues

- Release 1.0 is not named, because five units have no layout result under the present constraints (Layout section,
  `make pnr UNIT=<unit>`). kal_regs, kal_jobq, kal_llr_in, kal_srch, kal_leaf, kal_dec and kal_cons pass. kal_list,
  kal_rrec, kal_tree and kal_enc have been run on their present RTL without a routed result (below). kal_sort's one
  earlier run was on its former RTL, and its run on the present RTL was still going when this was written.
- The runs of kal_list on its present RTL, kal_rrec and kal_tree got through global routing with no overflow and then
  met far more detailed-routing violations than the units that pass:

  | Unit | Cells placed | Setup slack after global routing | Violations after detailed-routing iterations |
  |---|---|---|---|
  | kal_list | 49,328 | +0.25 ns | 75,679, 49,287, 47,111, then stopped |
  | kal_rrec | 48,759 | +0.06 ns | 111,625, then stopped |
  | kal_tree, first run | 41,851 | +0.06 ns | 59,291, then stopped |
  | kal_tree, second run | 41,851 | +0.06 ns | 59,291, 38,127, 35,229, then 12,670 at 80% of the fourth, stopped by the system |
  | kal_cons, first run | 41,360 | +0.61 ns | 57,888, 39,246, 35,955, then stopped |

  kal_tree's second run routed again from the global route of its first run, as kal_cons's did, and its counts
  followed those of kal_cons, which reached 0 in its twelfth iteration. The system stopped it in its fourth iteration
  when the machine ran out of memory beside a CI run and a gate-level build. Its routing was started again from the
  same global route, and it was in its third iteration when this was written. Nearly all violations are Metal2
  spacing faults and shorts (24,542 and 22,665 of kal_list's second iteration). kal_rrec's run was stopped after its
  first iteration so that kal_cons could start, and kal_list's in its fourth so that kal_tree could start, because its
  count had almost stopped falling. In global routing, Metal2 and Metal3 carried 30% to 43% of their tracks in these
  units, against 3% to 18% on Metal4 and Metal5, the pattern of kal_enc's run below. With the present layout settings
  these units route slowly, and kal_list may not route at all. A lower placement density and more of Metal2 and Metal3
  held back in global routing are the likely remedy, and neither is among the present settings.
- kal_list's run before the masks were registered had +0.049 ns of setup slack after global routing, on `i_att[179]`
  to `o_final[184]`, where the attempt's A reached the final status through the payload and compare masks and the
  164-bit shadow compare of the second winner stage. A is constant for the attempt, so both masks are now registered
  at the attempt's start, and the run on that RTL had +0.25 ns after global routing.
- kal_rrec's first start stopped in synthesis at the flow's memory guard, on kal_gold's constant table of Gold-sequence
  jump matrices (8 x 961 bits), which maps to logic. `syn/config.mk` now lets it through, with the reason.
- kal_sort's one run under the present constraints, on its former RTL, left -0.018 ns of setup slack after global
  routing, on the path from `i_ext_metric[16]` to `g_path[0].pruned_r[18]`, which passes through a 0.60 ns hold delay
  cell that it shares with a short path to the same flop. Its first detailed-routing iteration took about 85 minutes
  and ended with 46,611 violations, and the run was cut off with no result. Stage 1 now registers the metrics beside
  the picked patterns, so that no flop ends both a rank path and a short path from a port, and at the layout size the
  worst setup slack before placement went from +2.79 to +4.15 ns (`make synth-unit TOP=kal_sort PARAMS="L=4"`). The
  new RTL has 650 more flops, and the ports drive its 768 metric flops directly, so hold repair is expected to add a
  delay cell to most of them. Its core is now sized at 33% utilization for routing (`syn/config.mk`).
- kal_enc's first run under the present constraints, on its RTL before the rate-matching lane count moved a stage
  later, had -0.039 ns of setup slack after global routing on the step counter of kal_enc_rm into the lane count, and
  it was stopped in detailed routing because that RTL had changed. A run on the present RTL with the 0.2 ns hold
  margin had +0.028 ns of setup and +0.201 ns of hold slack after global routing, with 1,249 hold buffers, and its
  first detailed-routing iteration ended with 48,603 violations. It had no result when the runs were stopped. A run
  with its core at 33% utilization had +0.029 ns of setup slack after global routing, with 1,185 hold buffers, and its
  first detailed-routing iteration ended with 48,537 violations (21,537 Metal2 spacing and 19,321 Metal2 short), as
  many as at 40%. It was stopped in the second iteration so that kal_dec could be laid out. The placement density
  (PLACE_DENSITY 0.55) and not the core size sets how closely the placer packs the cells, so a larger core alone
  leaves the local congestion as it was, and kal_sort's core at 33% is expected to route no better. A read of that
  run's global routing found the congestion in one block of about 750 x 400 um that holds most of the 512-bit
  codeword register, the per-lane 512:1 selects of the rate matcher and the butterfly, where Metal2 and Metal3 carry
  55% and 54% of their tracks against 20% and 24% on Metal4 and Metal5. In that read a global route with a larger
  share of Metal2 and Metal3 held back (0.50 and 0.40 against the 0.20 of `syn/fastroute.tcl`) took 24% of the
  Metal2 demand to Metal4 and Metal5 with no overflow, which, with a lower placement density, is the likely way to
  route kal_enc. Neither is in the present layout settings, and detailed routing was not tried with them. The
  flops that drive the SRAM macro inputs of kal_llr_in and kal_enc miss slow-corner hold by 0.60 to 0.74 ns before
  clock-tree synthesis (`make synth-unit TOP=kal_llr_in` and `TOP=kal_enc`), which the flow's hold repair closes.
- kal_list's metric and offset flops (pm_r, offset_r) end both long paths through the frozen-leaf minimum and short
  paths from `rst_n`, `i_surv_valid`, `i_surv_metric` and `i_frozen_metric`, the mix that cost kal_sort 0.60 ns of
  setup slack in its layout. The frozen-leaf differences and offset sums are now formed beside the compares, so the
  one-hot minimum only selects them, and at the layout size before placement the worst slack of these flops went from
  +2.69 to +3.91 ns (`make synth-unit TOP=kal_list PARAMS="L=4 LOG_N_MAX=8"`). The mix itself remains. Bit 0 of each
  difference and the survivor valid reach the flops through a few gates, and the compare and select cannot be made
  that short. The list update must complete in the cycle of its leaf, so the two cannot be split without a cycle
  more per leaf.
- Coverage exclusions in `dv/coverage/exclusions.txt` still name lines by number. The coverage check compares the
  first line of each range with the text quoted in its entry and fails when they differ, so an RTL edit above a range
  is caught, but the range must be moved by hand. Only the first line is compared, so an edit inside a range that
  changes its length, or one that leaves the reason untrue, is not caught.
- Layout runs are slow whenever they share the machine. In the first runs, beside gate-level builds, the first
  detailed-routing iteration of kal_regs took 34 minutes; alone it took 4 min 40 s. With four layouts at once kal_leaf
  took 2 h 28 min from synthesis to the final report.
- The gate-level checks run on unit netlists, as the sign-off allows, because the netlist of `make synth` flattens
  to 2.3 million gates at 10.5 GB and did not finish in a simulator on this machine. Every unit netlist leaves reset
  from X on Icarus with its checked outputs known (`make gls-reset`), and the PDCCH job at L=8 passes on kal_top with
  every unit netlist in place of its RTL, in six groups (`make gls-top`). doc/verification.rst gives their times and
  memory. For a unit inside the block the checked outputs are its handshakes with other units, such as valids,
  starts, dones and idles, so the check only shows that they are known while the unit is idle after reset.
  test_gls_reset.py counts reset cycles from its own flag rather than from `rst_n`. With the generated functions
  split, the kal_list and kal_rrec group took 5.6 GB in its two compile jobs, and Verilator alone took 5.8 GB on
  kal_tree (`make gls-top GROUP=kal_tree`). The UCI test of `make gls-top` (a CRC-11 job and a CRC-6 job with PC
  bits) has run in the kal_leaf and kal_enc group and in the two groups that hold kal_list and kal_dec, and the other
  groups have run the PDCCH job only. `make gls-unit UNIT=kal_enc` runs test_enc on kal_enc_tb built around the
  kal_enc netlist. `make gls-unit UNIT=kal_srch` has not been run, and it is expected to fail the way kal_enc did,
  because test_srch drives the kal_srch_tb wrapper and gls-unit builds no wrapper for kal_srch.
- `make synth` of the whole block gives 762,570 cells and 11.7 mm2 of standard cells besides the three SRAM macros,
  above the 400,000 to 550,000 cells that the architecture estimates. kal_tree alone is 311,204 cells against its
  estimate of 200,000 to 260,000. At the slow corner before placement the block meets setup with +0.76 ns and misses
  hold by 0.74 ns into the SRAM macro inputs.
- At its default size kal_cons maps to 87,950 cells with 7,683 flops (`make synth-unit TOP=kal_cons`). An
  equivalence run against the build without LOG_N_MAX did not finish, so the two are equal only as far as the tests
  show.
- A reduced kal_srch build (ATTEMPTS below 48) must never see a job with more candidates than ATTEMPTS, because
  kal_jobq accepts 48. Only an assertion checks it. Such builds are used for layout only.
- SHADOW_MARGIN trades accuracy against near-RNTI rejection. Near-RNTI DCIs whose RNTI differs from a listed one in a
  single bit anywhere passed 6 times in 50,000 attempts at the reset value 16 (`python dv/stats.py false-detection
  --categories near-rnti --near-bits 0 --chunk 25 --attempts 50000`). A margin of 0 blocks them all, and in runs of
  `dv/stats.py accuracy` with the margin scanned it cost about 0.3 dB at AL2 and 0.4 dB at AL8.
- In 50,000 saturated-random attempts (`python dv/stats.py false-detection --attempts 300000`) one attempt passed, at
  AL1 with A=15 and a metric of 184 against a gate of 216. That is at the target of one in 50,000. It is replayed with
  `--replay saturated:36308` and the options that the run prints.
- No top-level mode reaches an N=32 code with a single non-frozen leaf (K of 4 or less), because every decode mode
  carries CRC-24. The decoder-core testbench runs that case.
- The prepare of the next attempt does not hide behind a decode shorter than itself. An AL1 attempt at N=64 decodes in
  105 cycles, and an AL16 prepare after it leaves the core idle for 169 cycles (`make test`, test_srch.py).
- The 62-cycle longest attempt at N=32 is proved only to depth 160. The unbounded proof gives 82 cycles, and both hold
  only at N=32 and L=4 with kal_list's outcome cut to free values. The uncut core reached depth 64 before a time-out.
- The kal_jobq proof covers results that do not cross a 4 KB page, compares only the low four bits of the written tag,
  and reaches one whole job of each kind per trace. The fairness case (a final
  low-ring job behind one high-ring record) is reached only by the unit test and the progress proof, not by a cover
  trace.
- The first unit synthesis table was measured with the former unit constraints, whose 1.0 ns port delays make port
  paths about 1.0 ns better than `syn/constraint.sdc` does. At full size with the present SDC kal_srch keeps +1.68 ns,
  only 0.18 ns above the 1.5 ns that placement, wires and hold buffers took from the failing paths so far, on its
  register-to-register hit weight multiply, and that path varied by about 0.2 ns between builds with no change to its
  file. Cell counts of the same RTL differ between builds by up to 10% (kal_tree 280,950 against 311,204), and the
  cause was not looked into.
- The port delays are referenced to the first standard-cell flop that the SDC finds, so the budget at a unit boundary
  holds only as far as the top-level clock tree clocks the reference flops of two neighbouring units together. In
  kal_dec that flop sees 0.34 ns of insertion delay at the fast corner, against 0.29 to 0.40 ns over all its flops.
- `make hold-cause` takes the earliest arrival of each clock pin over both corners as its fast-corner arrival, and it
  has been run on kal_dec, kal_jobq, kal_llr_in, kal_srch, kal_sort, kal_leaf and kal_cons only, and on kal_sort
  before its present RTL.
- Some meeting points are not checked at the top level in CI. A counter at 65,535 is checked only by counter_saturation
  in test_top_meet.py, which needs 738,700 cycles (609 s in the simulator), so it is skipped unless `KAL_MEET_LONG=1` is
  set. The top-level tests take the end of an attempt from the update of the ATTEMPT_CYCLES registers, since the ports
  show it nowhere else. An abort in the cycle in which an attempt's decode ends showed only the order in which the
  attempt keeps its outcome, so the order in which the abort comes first is not seen at the top level. A PRODUCER write
  during a fetch is checked only for the earliest fetch, because no fetch can start in the cycle of the write. The
  later-slot answer of kal_llr_bank in the cycle of a bank's expiry is checked only by the kal_jobq unit test through
  its bank stand-in.
- A bank whose lock is granted in the cycle of its expiry pulse reads READY with IN_USE set in that one cycle,
  although kal_jobq refuses the grant, because clearing it there would put the expiry pulse straight onto `tready`.
  When the WAIT_TICKS-th tick beats a new grant, or a decode ends, the bank lock clears one cycle after kal_jobq drops
  its request, so a packet waiting for that bank can see `tready` low one cycle longer than needed. No data is lost in
  either case. The bank model of the kal_jobq proof still holds a refused lock until the request drops.
- Every Verilator run drives `clk` and `rst_n` low before the first evaluation through a cocotb start-up step
  (`dv/tests/kal_sim.py`), so that no clocked assertion sees an edge on the random initial state. The step list
  repeats cocotb 2.1's own, including two private names, so it must be checked again on a cocotb upgrade.
