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
On a fresh clone, with the virtual environment and the ccache folder created from scratch and no other load on an
8-core machine of 24 GiB, `.ci/run` took 14 min 50 s, of which the 180 pytest nodes took 9 min 3 s.

Outside CI, `accuracy` and `false-detection` run the statistical measurements on the model, `synth-unit TOP=<unit>`
(with `PARAMS="NAME=VALUE ..."` for a reduced size) synthesizes one unit against the slow-corner library of the PDK,
`synth` does the same for the whole block, `pnr` lays out every unit with OpenROAD-flow-scripts (`FLOW_HOME` names
its flow directory, `UNIT=<unit>` runs one), and `gls` runs the gate-level checks on the netlist of `synth`.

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
| 48 attempts, from the slot's last LLR beat to the first result beat | 31,407 cycles | 67,200 | `test` |
| Gap to the floating-point CA-SCL at 1% BLER, 40-bit DCI, L=8, AL2 / AL8 | 0.02 / 0.17 dB | 0.3 dB | `accuracy` |
| Same gap at AL8 with a quarter of the CCEs erased | 0.17 dB | 0.5 dB | `accuracy` |
| False passes in noise-only, all-zero, saturated-random, wrong-RNTI, near-RNTI and sparse attempts | 0 in 50,004 (8,334 per category) | 1 in 50,000 | `false-detection` |
| RTL line and branch coverage, 44 cover points all hit | 99.3% / 98.8% | 90% | `coverage` |
| Mutants killed (31 rows, one waived as equivalent) | 30 | all but two waived | `mutants` |

The accuracy runs use 20,000 frames per point with the reset values METRIC_THR = 512 and SHADOW_MARGIN = 16. The
false-detection run draws its near-RNTI attempts from RNTIs that differ from a listed one in the low four bits.

`make formal` proves with SymbiYosys, at N=32 and L=4, that after every leaf kal_list holds exactly min(L, distinct
prefixes) active paths with distinct decision vectors, that every pointer of an active path names a row an ancestor
wrote, and that the best metric is 0 (k-induction, so for every depth). For kal_jobq, with rings of four entries and
the engine and AXI4 peer abstracted with bounded delays, it proves by k-induction that every consumer step carries
exactly one result or one logged fetch error, that results and descriptors are neither lost nor doubled, that a
waiting job ended by an abort gets its result, and that a job at the head retires within 267 cycles (high ring) or
284 cycles (low ring, counted from the last high-ring fetch). For kal_core at N=32 and L=4, with kal_list's outcome
cut to free values, it proves by k-induction that every attempt ends within 82 cycles and never by its watchdog (bound
142), and that an abort ends it within two cycles.

Unit synthesis at the slow corner (1.08 V, 125 C) at 96 MHz, before placement and without wire load, after
pre-placement buffering (`make synth-unit TOP=<unit>`):

| Unit | Cells | Worst setup slack |
|---|---|---|
| kal_regs | 3,779 | +4.64 ns |
| kal_jobq | 23,470 | +1.75 ns |
| kal_llr_in | 21,820 | +0.76 ns (SRAM read) |
| kal_rrec | 61,109 | +5.39 ns |
| kal_cons | 88,665 | +2.27 ns |
| kal_tree | 311,204 | +1.77 ns |
| kal_leaf | 18,511 | +4.57 ns |
| kal_sort | 59,741 | +3.39 ns |
| kal_list | 78,647 | +3.21 ns |
| kal_srch | 84,071 | +1.42 ns |
| kal_enc | 44,026 | +1.26 ns |
| kal_core | 444,256 | +3.95 ns |
| kal_top (`make synth`) | 762,570 | +0.76 ns |

## Layout

`make pnr` lays out every module of kal_top in exactly one run of the stock OpenROAD flow, from `syn/config.mk` and
`syn/constraint.sdc` at 96 MHz with the slow (1.08 V, 125 C) and fast (1.32 V, -55 C) corners, and
`syn/pnr_report.py` prints one line per unit (cells, area, DRC count, unrouted nets, worst setup and hold slack per
corner). A unit over 40,000 cells at full size is laid out at a reduced size set by its top parameters, which keeps
the same circuit with fewer paths, entries or code positions:

| Unit | Size laid out | Cells at that size (`synth-unit`) | Full size |
|---|---|---|---|
| kal_tree | L=4, LOG_N_MAX=6 | not yet synthesized | 311,204 |
| kal_sort | L=4 | 18,791 | 59,741 |
| kal_list (with kal_psum, kal_crc) | L=4, LOG_N_MAX=8 | 33,471 | 78,647 |
| kal_srch | ATTEMPTS=12 | 29,284 | 84,071 |
| kal_rrec | LOG_N_MAX=8 | 34,021 | 61,109 |
| kal_cons | LOG_N_MAX=7 | 36,034 | 88,665 |
| kal_enc | LOG_N_MAX=9 | 27,858 | 44,026 |

kal_regs, kal_jobq, kal_llr_in, kal_dec and kal_leaf are laid out at full size.

The first layout runs were stopped in detailed routing because they could not finish in the time available, so no
unit has a finished layout yet and `pnr_report.py` has no figures to read. After global routing (`make pnr`, worst slack over both corners with estimated parasitics, which
includes the flow's hold repair):

| Unit | Size | Cells after clock tree | Area (um2) | Hold buffers | Setup slack | Hold slack | Stage reached |
|---|---|---|---|---|---|---|---|
| kal_regs | full | 6,756 | 96,058 | 1,004 | +2.88 ns | +0.20 ns | detailed route, iteration 1, 5,865 violations after iteration 0 |
| kal_leaf | full | 28,363 | 349,834 | 615 | +0.61 ns | +0.24 ns | detailed route, iteration 1, 21,618 violations after iteration 0 |
| kal_jobq | full | 48,084 | 831,915 | 5,290 | -0.13 ns | +0.20 ns | detailed route, iteration 0 |
| kal_llr_in | full | 41,403 | 637,460 | 4,580 | -0.17 ns | +0.20 ns | detailed route, iteration 0 |

The hold repair of the flow closes the hold shortfall into the SRAM macro inputs of kal_llr_in. Most hold buffers sit
on paths from input ports, whose minimum input delay of 0.3 ns is measured against the ideal clock at the port.

## Known issues

- Release 1.0 is not reached, because the layout and gate-level sign-off are not complete. `make pnr` has been
  started for kal_regs, kal_leaf, kal_jobq and kal_llr_in and stopped in detailed routing (table above), and the other
  eight units have not been laid out. The flops that drive the SRAM macro inputs miss slow-corner hold by 0.60 to
  0.74 ns before clock-tree synthesis (`make synth-unit TOP=kal_llr_in` and `TOP=kal_enc`). The flow's hold repair
  closed it in kal_llr_in, and kal_enc has not been laid out.
- After global routing kal_jobq misses setup by 0.13 ns from the ring-size input port (2.0 ns input delay) to the
  AXI read address register, which is still to be fixed in the RTL. kal_llr_in missed by 0.17 ns from the candidate
  CCE register through the CCE sum read to the magnitude sum of kal_llr_norm. Its read address is now a counter,
  which takes the adder out of that path, and the unit has not been laid out again.
- Detailed routing on this flow starts every unit with thousands of Metal2 spacing and short violations (5,865 after
  the first iteration of kal_regs, 21,618 of kal_leaf), and each iteration takes tens of minutes on a loaded 8-core
  machine, far slower than the expected 30,000 cells an hour. The cause has not been found.
- The gate-level checks (`make gls`) have not completed. `make synth` wrote the 762,570-cell netlist and `make
  gls-netlist` flattened it to 2.3 million gates in 12 minutes at 10.5 GB, but neither the Verilator build of that
  netlist nor the Icarus compile with the PDK cell models finished beside the layout runs. No unit netlist has been
  simulated either.
- The construction request multiplexer that lets kal_srch and kal_enc share kal_cons sits in kal_top, so it is in no
  layout run. Giving kal_cons two request ports would move it there.
- `make synth` of the whole block gives 762,570 cells and 11.7 mm2 of standard cells besides the three SRAM macros,
  above the 400,000 to 550,000 cells that the architecture estimates. kal_tree alone is 311,204 cells against its
  estimate of 200,000 to 260,000. At the slow corner before placement the block meets setup with +0.76 ns and misses
  hold by 0.74 ns into the SRAM macro inputs.
- At its default size kal_cons now maps to 89,725 cells instead of 88,665 with the same 7,651 flops. An equivalence
  run against the build without LOG_N_MAX did not finish, so the two are equal only as far as the tests show.
- A reduced kal_srch build (ATTEMPTS below 48) must never see a job with more candidates than ATTEMPTS, because
  kal_jobq accepts 48. Only an assertion checks it. Such builds are used for layout only.
- A final low-ring job yields the result writer to every high-ring job that becomes final first, so a steady stream of
  high-ring jobs that end at once (malformed or failed descriptors) while write responses are slow can delay a UCI
  result and its CONSUMER step without bound. The kal_jobq proof bounds the low ring only from the last high-ring
  fetch.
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
  129 cycles, and an AL16 prepare after it leaves the core idle for 142 cycles (`make test`, test_srch.py).
- In the decoder core's no-CRC test mode, a code at N=512 with more than about 120 non-frozen leaves would exceed the
  1,200-cycle watchdog bound. No top-level mode can start such an attempt.
- The 62-cycle longest attempt at N=32 is proved only to depth 160. The unbounded proof gives 82 cycles, and both hold
  only at N=32 and L=4 with kal_list's outcome cut to free values. The uncut core reached depth 64 before a time-out.
- The kal_jobq proof covers results that do not cross a 4 KB page, compares only the low four bits of the written tag,
  and reaches one whole job of each kind per trace.
- In `dv/tests/kal_sim.py` the seeds of one build run one after another in one pytest node, and only the last seed's
  simulation log is kept. test_top.py::reset_cases leaves a stale read response in the register master's queue, which
  is harmless because the test ends right after it.
