# Bushshrike-LSU

Bushshrike-LSU is the load-store unit of a checkpoint-based RV64GC out-of-order
core. It keeps memory order without an address CAM: store sequence numbers,
predicted indexed store-queue forwarding, an SSN Bloom filter (SSBF) in front of
in-order load re-verification, and decoupled store completion with silent
deterministic replay. It is written in Verilog-2005 for one 333 MHz clock in
ASAP7. The tree is not a release yet. The release status below says which
release checks pass and which do not.

```
                core: dispatch, issue, checkpoints, horizon, CSRs
   |            |              |              |              |
   v            v              v              v              v
+---------+  +---------+  +-----------+  +-----------+  +---------+
| tracker |  | load    |  | load      |  | store     |  | CSRs,   |
| LQ, SQ  |<-| pipe 0  |  | pipe 1    |  | pipe      |  | counters|
| DSC/SDR |  +---------+  +-----------+  +-----------+  | reconfig|
| pred.   |     |   \         /   |            |        +---------+
+---------+     |    +-------+    |            |
   |    ^       |    | DTLB  |<---+------------+----> walker port
   |    |       |    | PMP   |
   v    |       v    | PMA   |
+---------+  +-----------------------------------+
| verify  |->| L1 data cache: 2 data copies,     |
| SSBF    |  | 4 tag copies, 32 MSHRs, WB buffer,|
| atomics |  | snoop unit, atomic engine,        |
+---------+  | way flush walker                  |
   |         +-----------------------------------+
   v                  ^            |
+---------+  drain    |            v
| store   |-----------+     cluster port: request, response,
| buffer  |                 snoop and writeback channels
+---------+
```

## Features

- 256-entry load queue and 128-entry store queue, both indexed, no CAM.
- Dispatch of two loads and one store per cycle, 16 checkpoints with at most
  128 loads and 64 stores each.
- Two load pipes and one store-address pipe, misaligned accesses split at
  8-byte boundaries, including line and page crossings.
- Store-set forwarding predictor: 512 load-PC and 128 store-PC entries with
  set ids in RAM, 64 sets with their two youngest stores, and delayed loads
  that wait for their set's store when it does not cover them.
- SSBF of 1,024 byte-masked stamps (run-time size and hash) in three 1R1W RAM
  copies, with row event stamps, and an in-order verify pipe with re-execution.
  An eviction writes its SSBF row only when a mark of its line slot says that
  an uncommitted load may depend on the line.
- Decoupled store completion through an 8-entry store buffer with two drain
  lanes of four lock slots each, and silent replay of committed loads from the load queue.
- 32 KiB 8-way VIPT write-back MESI L1 with two data copies, 32 MSHRs, a
  8-line writeback buffer and a fill pipeline that installs a line every two
  cycles, on a four-channel cluster protocol. Every snoop is answered within
  160 cycles whatever order the L2 answers in.
- 48-entry DTLB for Sv39 and Sv48 with 4 KiB, 2 MiB and 1 GiB pages (and 512 GiB
  pages under Sv48), ASIDs, SFENCE.VMA, 16-entry PMP and a fixed PMA table,
  with an 8-slot wait table that keeps each walk answer for its requester and
  walks the oldest waiting miss first.
- Atomics and ordering: every RV64A AMO performed in the L1 at the commit point,
  LR/SC with a line reservation watched from the LR's start cycle and a
  64-cycle snoop hold, aq and rl, FENCE,
  uncached loads as ReadNoSnoop at the commit point, uncached stores in program
  order, precise faults on bus errors.
- Run-time modes through machine-mode CSRs, applied by a sequencer in three
  cycles while traffic goes on: speculative store bypass disable, prediction off
  and predictor flush, DSC off with SPLIT rollbacks, SSBF size and hash, L1 way
  disable with a background flush, MSHR cap. Seventeen 64-bit event counters.

The port-level specification is in `doc/interface.rst`, the microarchitecture in
`doc/architecture.rst`, the design review in `doc/design_review.rst` and the
test plan in `doc/verification.rst`. Software sees the CSRs through
`include/bsk_lsu_regs.h`.

## Building and testing

The checks run on Verilator 5 (with verilator_coverage), slang, Yosys with
read_slang and SymbiYosys with bitwuzla, which the `rtl-flow` machine image
provides. `.ci/run` installs the Debian packages it
needs (make, g++, ccache, perl, gcc-riscv64-unknown-elf, device-tree-compiler,
python3 and python3-venv),
installs Spike and calls the test command.

| Command | What it does |
|---|---|
| `make ci` | the test command: `make lint` and `make elab` side by side, then `make coverage` (the tests of `make test`, run once) with the proofs of `make formal` in the same job pool, then `make mutants` |
| `make lint` | Verilator -Wall and slang on the simulation and ASAP7 builds and on every bound checker |
| `make test` | 40 unit tests and 176 top-level tests, fixed seeds, random initial state, assertions on |
| `make elab` | Yosys elaboration: no latch, combinational loop, undriven or multiply driven net |
| `make mutants` | the deliberate one-line faults of `dv/mutants/table.csv`, each on a copy, against its test. It fails on a row not killed that `dv/mutants/known_survivors.txt` does not list, and on an `equivalent` row whose note names no committed proof. `make mutant-proofs` reruns those proofs, outside CI |
| `make spike-install` | Spike from the PyPI package `spike` (0.0.5.dev20) into `build/venv` |
| `make coverage` | every test of `make test`, built with line, branch and cover-point coverage of the RTL and judged as in `make test`, then merged with verilator_coverage. It fails under 90% of lines or branches and on a cover point without a hit that `dv/coverage/known_misses.txt` does not list |
| `make formal` | SymbiYosys proofs of the SSBF invariant, store-buffer order and MSHR no-loss at small sizes, side by side |
| `make model` | rumur models of the cluster protocol and of the drain pipeline (outside CI, needs the Debian package rumur) |
| `make synth` | Yosys with the slang front end and OpenSTA on ASAP7 at 333 MHz (outside CI) |
| `make gls-synth` | Yosys netlist of the whole unit on ASAP7 cells and macros, at the reduced size of the gate-level test (outside CI) |
| `make gls` | gate-level test: reset from X in Icarus, then `top_random` on that netlist in Verilator (each cell written as an assignment of its Liberty function) and a replay of its ports in Icarus on the platform's cell models (outside CI). It refuses a netlist of other RTL |
| `make pnr` | Fails. 8 of the 23 leaf units pass under the budget of this tree. `bsk_sq` misses setup at `WC` by 113.7 ps and hold at `BC` by 0.8 ps, `bsk_l1_lookup` misses setup at `WC` by 34.7 ps, the `bsk_sb` and `bsk_fwd_pred` runs were killed for memory in detailed routing, and the other 11 were not laid out under this budget. `PNR_UNITS` names the units of one run, and `PNR_TARGET` stops the flow at an earlier target for a cheap check of a unit's floorplan or clock tree, which `make pnr` never counts as a pass. The units run side by side within the cores and memory of the machine (`PNR_CORES`, `PNR_LARGE_CORES`, `PNR_MEMORY_GB`). Every port delay of a unit is counted from the clock pin of one of its own registers (or of a macro in `bsk_mshr` and `bsk_l1_banks`), so the skew between the clock trees of two units is not in the unit budget, and the routed units have not been timed together |

Tests listed in `dv/known_issues.txt` may fail without failing `make test` or
`make coverage`.

The Spike tests build RV64 programs from `dv/tests/cases/spike/` with
gcc-riscv64-unknown-elf and run them on the `spike` binary that the PyPI
package `spike` ships. Its wheels exist only for CPython 3.10 to 3.12, so the
Makefile picks such a Python for the virtual environment. Spike runs with the
ISA string `rv64gc_zicclsm`, which makes it perform misaligned accesses instead
of trapping.

## Measured results

Figures from the tests of `make test` (each named below) on the simulation
build, and from the other make targets named, with the targets of the
specification. The test figures are taken from the logs of the `make coverage`
stage of a `.ci/run` on commit 2db1ee9, which runs and judges every test as
`make test` does.

| Target | Specification | Measured | Measured by |
|---|---|---|---|
| Load-to-use on an aligned hit | 4 cycles | 4 cycles | `make test`, `top_load_to_use` |
| Throughput stream (two unit-stride load streams, one store stream, L1-resident) | 2 loads and 1 store per cycle | 1.992 loads and 0.996 stores per cycle (miss, the test fails and is listed in the known issues). It measured 2.000 and 1.000 before the drain word bound of design review CR-2, which is the cost of that bound | `make test`, `top_stream` |
| Random-address all-hit stream, loads from a table and stores to a separate buffer | 2 loads and 1 store per cycle | 1.997 loads and 0.998 stores per cycle (miss, the test fails and is listed in the known issues), 14 loads replayed for a bank or set change, the store stream held 18 cycles at dispatch | `make test`, `top_stream_table` |
| Random-address all-hit stream with store-to-load aliases | reported beside the target | 0.104 loads and 0.052 stores per cycle, with 3,027 replays for wake COMPLETE and 361 for wake NOW in the window. The README of commit 2a953ac gave 0.754 and 0.377. Commit bed765c records 0.104 already on a tree that had only a DTLB change beyond an earlier one, without naming that tree's commit, so the drop came with that change or an earlier one, which was not traced | `make test`, `top_stream_random` |
| Random-address store-only stream | 1 store per cycle | 1.000 store per cycle | `make test`, `top_stream_store` |
| Miss stream, 480 new lines with a 20-to-24-cycle L2 | 1 line per 2 response beats (0.5 per cycle) | 0.500 lines per cycle, counted as ReadShared lines filled on the response channel from the fill of the 192nd line to that of the 432nd (240 lines in 480 cycles). Loads commit at 0.563 per cycle in their own window (240 in 426 cycles) | `make test`, `top_miss_stream` |
| The same miss stream with a core that issues a load again right after a REPLAY with wake NOW | 1 line per 2 response beats (0.5 per cycle) | 0.500 lines per cycle, with 70 REPLAY results with wake NOW in the window and at most 3 in a row of one load. With a random delay before each issue again, 0.500, with 76 and at most 3 in a row | `make test`, `top_miss_stream_now`, `top_miss_stream_skew` |
| The same miss stream of 480 loads alone, with a core that issues the oldest ready load first and a load replayed with wake MSHR again in the cycle after it sees `m_wake_mshr_free` high | 1 line per 2 response beats (0.5 per cycle) | 0.500 lines per cycle. Printed beside it: at most 8 wake-MSHR replays in a row of one load, and a longest commit stall of 59 cycles | `make test`, `top_miss_stream_mshr` |
| The same miss stream with dirty victims | 1 line per 2 response beats (0.5 per cycle) | 0.257 lines per cycle (240 lines in 934 cycles; miss, the test fails and is listed in the known issues). The bounds printed beside it are 0.333 (response channel) and 0.306 (8 writeback-buffer entries held 26.1 cycles). None of the 241 loads committed in the window re-executed | `make test`, `top_miss_stream_dirty` |
| Re-executed loads on the aliasing-heavy random programs, `alias.c` family | under 3% | 0.29%, 0.27% and 0.20%, 0.25% over the family, in 94,666, 94,293 and 94,867 cycles (77,315, 64,693 and 57,216 on commit d588f19, before store sets and delayed loads) | `make test`, `top_spike_alias16`, `top_spike_alias32`, `top_spike_alias64` |
| Re-executed loads on the aliasing-heavy random programs, generated loop family | under 3% | 1.49% over the family, 0.72% to 2.39% per program in 14,608 to 41,396 cycles (14,249 to 45,715 on commit d588f19, without them), 1.15% over all eleven programs of both families | `make test`, `top_spike_loop1` to `top_spike_loop8` |
| Re-executed loads, stress program with a new operation at every PC visit | reported beside the target | 5.54% (133 of 2,402) | `make test`, `top_alias` |
| Mode change latency | store-buffer drain time at arrival plus 64 cycles | 3 to 19 cycles against bounds of 64 to 3,643 cycles, none exceeded | `make test`, `top_mode_latency` and the other mode tests |
| Mutants | every row killed, at most two waived | 128 of the 128 rows run killed, no survivor, M046, M069 and M107 proved equivalent with eqy and two rows waived, 133 rows in all (M210, M215, M216 and M219 to M227 were not drawn but chosen by hand, see `dv/mutants/README.rst`) | `make mutants` (in the `.ci/run` on commit 2db1ee9, 1,187 s on four cores) |
| SSBF invariant, per byte | proved | proved without a bound (k-induction, depth 1), 6-bit SSNs, 2 rows of 8 entries, with stores stamped up to 3 SSNs ahead of `ssn_verify` and squashed, so that a later stamp can lower a squashed store's stamp | `make formal` (in the `.ci/run` on commit 2db1ee9) |
| Store-buffer order | proved | bounded, no failure to depth 10, 5-bit SSNs, 4 entries | `make formal` (in the `.ci/run` on commit 2db1ee9) |
| MSHR no-loss | proved | proved without a bound (k-induction, depth 6, with helper invariants on the entries, the L2 model and the fill engine), 8 MSHRs at an MSHR cap of 2 | `make formal` (in the `.ci/run` on commit 2db1ee9) |
| Protocol and pipeline models | no error within 5 minutes each | both pass (protocol model 2,719,513 states in 174 s, drain pipeline model brought to the lane slots 2,172,639 states in 201 s on two threads). Neither model file has changed since these runs | `make model` (figures recorded in commits c7571d1 and 2a953ac) |
| RTL line coverage | 90% | 96.4% (2,273 of 2,359) | `make coverage` (in the `.ci/run` on commit 2db1ee9) |
| RTL branch coverage | 90% | 93.5% (4,272 of 4,570) | `make coverage` (in the `.ci/run` on commit 2db1ee9) |
| Cover points of the test plan | every point hit | 92 of 92 | `make coverage` (in the `.ci/run` on commit 2db1ee9) |
| Gate-level netlist | passes one top-level random test, and every control output is known after a reset from X | not run on this tree's RTL (miss). It passed on a netlist of commit 9fb16ba (387,926 cells at `BSK_SSN_W=10 BSK_SQ_IDX_W=6 BSK_SSBF_ROW_W=4`, synchronous resets kept as library gates): every control output known in the 200 idle cycles after a reset from X in Icarus, `top_random` in Verilator (15,324 cycles, as on the RTL) and an Icarus replay of 1,000 traced cycles of its ports with no difference in 41,438 fields. The DTLB, MSHR, store buffer and verify pipe have changed since, and `make gls` refuses a netlist of other RTL | `make gls` (commit 9fb16ba) |
| Snoop answer | first beat within 160 cycles of acceptance, writeback-channel stalls not counted | longest 67 cycles (a reserved line), 8 cycles on a draining line, 6 cycles for the others | `make test`, `top_snoop_hold` |
| Load order across an eviction, a way flush or a snoop of a line's Writeback, after another agent's write | a committed load's value is no older than that of the load before it, and an SC fails once its reserved line has left the L1 | every round passes: 24 load rounds of fills and way flushes (dirty, clean, or read from the line's own fill), 10 rounds with a snoop of the Writeback, 10 rounds in which every load forwarded, and 10 LR/SC rounds, each kind and shape reached | `make test`, `top_order_fill`, `top_order_flush`, `top_order_wb_snoop`, `top_order_fwd`, `top_order_resv` |
| Single-hart programs against Spike | every committed load value and the final memory image equal Spike's | all 18 pass (10 programs from `dv/tests/cases/spike/` and 8 generated loop programs) | `make test`, `top_spike_*` |
| Registered tests | every test passes, a failing one listed in `dv/known_issues.txt` | 204 of the 216 registered tests (40 unit, 176 top-level) pass. `top_stream`, `top_wbb_full`, `top_stream_table`, `top_miss_stream_dirty`, `top_atomic_dsc_pressure`, `top_atomic_dsc_ssn10`, `l1d_unit_strike_limit` and five starvation probes (`top_starve_set_one`, `top_starve_set_roll`, `top_starve_set_two_roll`, `top_starve_set_chase_roll`, `top_starve_set_two_chase_roll`) fail and are listed (see known issues) | `make coverage` (in the `.ci/run` on commit 2db1ee9) |
| Lint | no warning from Verilator -Wall or slang on the simulation and ASAP7 builds and the bound checkers, every waiver with a reason | pass, no warning on any of the three builds | `make lint` (in the `.ci/run` on commit 2db1ee9) |
| Elaboration | no unintended latch, combinational loop, undriven or multiply driven net | pass | `make elab` (in the `.ci/run` on commit 2db1ee9) |
| Setup timing at 333 MHz | no negative setup slack (and the 150 ps wire margin that `make synth` sets itself on every path between units) | +264.0 ps worst setup, no failing endpoint and no path between units under 150 ps. Six units miss their own budget files at synthesis (the table below), which layout must meet | `make synth` (a whole run of commit 869027c and runs of the changed units with `SYNTH_UNITS`) |
| Layout | every unit routed with no DRC violation and no negative setup or hold slack at both corners | 8 of the 23 leaf units pass under the budget of this tree. `bsk_sq` misses setup at `WC` by 113.7 ps and hold at `BC` by 0.8 ps, `bsk_l1_lookup` misses setup at `WC` by 34.7 ps, the `bsk_sb` and `bsk_fwd_pred` runs were killed for memory in detailed routing, and the other 11 were not laid out under this budget. (miss, the layout table) | `make pnr` (units named with `PNR_UNITS`, not one whole run) |
| CI time | half an hour for lint, coverage, elab, formal and mutants | 4,926 s for a `.ci/run` on a clean clone of commit 2db1ee9 with an empty HOME, held to four of the eight cores while a layout run and test runs shared the machine (miss). The `.ci/run` of commit af9d9f5, the tree before it, took 3,067 s | `.ci/run` |

The baseline of the re-execution figures, taken before the SSBF kept byte
masks, is in the test plan. The per-program table of both families is printed from the logs
of the last run by `scripts/reexec_table.sh`.

`make synth` synthesizes every leaf unit once at full size (Yosys with the slang
front end through the OpenROAD flow, ASAP7 slow corner), synthesizes the wiring
levels `bsk_lsu` and `bsk_l1d` with every unit as a black box, stitches the
unit netlists under the top and times the whole netlist with OpenSTA at 3.0 ns.
The port delays follow the port timing section of the interface specification,
so every path between units is timed as it is. A path that crosses a unit
boundary must keep 150 ps for its wires. That margin (5% of the period) is set
by the `make synth` flow itself and is not a figure of the specification. The
synthesis README in `syn/` describes the run and gives the worst path of every
pair of units.

The figures below are of this tree's RTL. A whole `make synth` of commit
869027c failed on three paths between units into the SSBF's event count (66.0
to 149.8 ps), which the SSBF now ends at a flop. The changed units were then
synthesized again with `SYNTH_UNITS` on a copy of that run, and the stitched
run passes. The synthesis README in `syn/` gives the steps.

| Figure | Result |
|---|---|
| Worst stitched setup slack at 3.0 ns | +264.0 ps, no failing endpoint (a `pmpaddr` register of the wiring levels into `wait_wb_reg` of the MSHR) |
| Paths between units under 150 ps | none |
| Worst hold slack (slow corner, ideal clock) | -10.0 ps, 280 endpoints, every one a `s_cresp_*` input into the MSHR fill-buffer macro |
| Cells and area of the 23 units and the wiring levels | 572,117 cells, 121,296.5 um^2 |
| RAM macros | 32 fakeram_256x64, 64 fakeregfile_128x64, 36 fakeregfile_64x64 |

The slack of each unit under its budget file follows. The load pipes, the
store buffer, the lookup and the probe were timed on their netlists of this
tree, and the other units by `syn/budget.sh` on the netlists of commit 705c42e,
whose RTL of those units this tree keeps. Six units miss their budget.

| Unit | Cells | Area (um^2) | Macros | Slack under its budget (ps) |
|---|---:|---:|---|---:|
| `bsk_fwd_pred` | 90,208 | 16,459.8 | 20 fakeregfile_128x64 | +56.1 |
| `bsk_dtlb` | 75,527 | 10,302.4 | none | +99.8 |
| `bsk_ssbf` | 69,096 | 14,865.3 | 24 fakeregfile_128x64 | -16.4 |
| `bsk_sb` | 49,056 | 6,201.3 | none | +35.9 |
| `bsk_mshr` | 39,100 | 5,968.5 | 4 fakeregfile_64x64 | -11.1 |
| `bsk_l1_ctrl` | 36,378 | 6,245.2 | 8 fakeregfile_64x64 | -17.7 |
| `bsk_sq` | 36,100 | 7,237.6 | 10 fakeregfile_128x64 | +101.8 |
| `bsk_verify` | 31,799 | 4,163.7 | none | +29.1 |
| `bsk_dsc` | 28,186 | 3,494.1 | none | +11.1 |
| `bsk_wbb` | 24,720 | 3,585.0 | none | +71.0 |
| `bsk_l1_banks` | 24,292 | 24,816.9 | 32 fakeram_256x64 | +61.8 |
| `bsk_csr` | 8,403 | 1,190.1 | none | +19.5 |
| `bsk_lq` | 8,038 | 3,831.1 | 10 fakeregfile_128x64 | +349.9 |
| `bsk_load_pipe` `PIPE=1` | 7,969 | 1,168.4 | none | -53.9 |
| `bsk_load_pipe` `PIPE=0` | 7,969 | 1,168.4 | none | -53.9 |
| `bsk_ssn_tracker` | 6,301 | 763.2 | none | +23.2 |
| `bsk_l1_lanes` | 6,263 | 792.0 | none | +15.6 |
| `bsk_l1_lookup` | 6,065 | 4,537.2 | 16 fakeregfile_64x64 | +9.3 |
| `bsk_store_pipe` | 5,774 | 828.7 | none | +11.5 |
| `bsk_atomics` | 3,260 | 488.3 | none | +57.6 |
| `bsk_l1_probe` | 2,697 | 2,221.0 | 8 fakeregfile_64x64 | +42.3 |
| `bsk_snoop` | 2,534 | 408.4 | none | +19.7 |
| `bsk_l1_flush` | 274 | 36.6 | none | +91.4 |
| `bsk_lsu` wiring levels | 2,108 | 523.2 | none | |

`make pnr` lays out the units side by side through the OpenROAD flow on ASAP7
at 3.0 ns with the slow (`WC`) and fast (`BC`) corners, each under its unit
budget (`syn/unit.sdc` and `syn/budget/<unit>.sdc`). It fails on any unit that
was not laid out, whose own sources or settings have changed since, or that
has negative slack, a router DRC violation or an unrouted net. It also fails
when a row of the table below gives a source digest that the unit's files in
the tree no longer give, or claims a pass that no layout record in
`syn/pnr/runs/` backs. The layout section of the synthesis README in `syn/`
gives the budget, the queue and the details. Slack is in picoseconds and area
in square micrometres.

| Unit | Size | Cells | Area | Utilization | WNS WC | WHS WC | WNS BC | WHS BC | DRC | Unrouted | Run time (s) | Source digest | `make pnr` |
|---|---|---:|---:|---:|---:|---:|---:|---:|---:|---:|---:|---|---|
| `bsk_l1_flush` | full | 261 | 35.3 | 39.3% | 150.5 | 17.4 | 271.0 | 30.3 | 0 | 0 | 216 | `6adfd151596f` | pass |
| `bsk_snoop` | full | 2,362 | 406.6 | 25.1% | 17.8 | 28.6 | 123.4 | 19.8 | 0 | 0 | 992 | `515b4fbed06b` | pass |
| `bsk_csr` | | | | | | | | | | | | | fail, not laid out under this budget |
| `bsk_l1_lanes` | | | | | | | | | | | | | fail, not laid out under this budget |
| `bsk_ssn_tracker` | full | 5,867 | 751.7 | 39.6% | 7.0 | 31.6 | 102.0 | 23.6 | 0 | 0 | 1,613 | `bb7f0803d64c` | pass |
| `bsk_atomics` | full | 3,031 | 482.2 | 39.7% | 32.3 | 22.5 | 174.3 | 25.2 | 0 | 0 | 1,155 | `bf05286cfc5e` | pass |
| `bsk_l1_probe` | | | | | | | | | | | | | fail, not laid out under this budget |
| `bsk_wbb` | full | 23,157 | 3,620.4 | 40.5% | 8.4 | 33.1 | 138.0 | 18.0 | 0 | 0 | 5,345 | `5373edacee63` | pass |
| `bsk_l1_lookup` | full | 6,920 | 4,694.6 | 41.0% | -34.7 | 39.1 | 93.3 | 24.7 | 0 | 0 | 3,293 | `f9515f085fb0` | fail, setup-WC |
| `bsk_store_pipe` | full | 5,634 | 844.7 | 41.0% | 17.7 | 20.0 | 101.7 | 20.0 | 0 | 0 | 2,272 | `f892233c7f19` | pass |
| `bsk_l1_banks` | | | | | | | | | | | | | fail, not laid out under this budget |
| `bsk_dsc` | | | | | | | | | | | | | fail, not laid out under this budget |
| `bsk_ssbf` | | | | | | | | | | | | | fail, not laid out under this budget |
| `bsk_l1_ctrl` | | | | | | | | | | | | | fail, not laid out under this budget |
| `bsk_load_pipe` `PIPE=0` | | | | | | | | | | | | | fail, not laid out under this budget |
| `bsk_load_pipe` `PIPE=1` | | | | | | | | | | | | | fail, not laid out under this budget |
| `bsk_verify` | | | | | | | | | | | | | fail, not laid out under this budget |
| `bsk_mshr` | | | | | | | | | | | | | fail, not laid out under this budget |
| `bsk_sb` | | | | | | | | | | | | | fail, the flow was killed for memory in detailed routing (see below) |
| `bsk_lq` | full | 8,534 | 3,958.1 | 40.9% | 203.9 | 26.7 | 421.8 | 16.2 | 0 | 0 | 3,938 | `f01d90ffc06f` | pass |
| `bsk_sq` | full | 36,288 | 7,591.3 | 41.7% | -113.7 | 15.0 | 287.4 | -0.8 | 0 | 0 | 7,448 | `0b0b5a3e799a` | fail, setup-WC hold-BC |
| `bsk_dtlb` | | | | | | | | | | | | | fail, not laid out under this budget |
| `bsk_fwd_pred` | | | | | | | | | | | | | fail, the flow was killed for memory in detailed routing (see below) |

Every budget file of this tree comes from one derivation (commit 3a3413c), so
every layout made before it no longer counts, and their records are removed.
The rows with figures were laid out under these files by `syn/pnr.sh` with
`PNR_UNITS` naming a few units, on a machine that test builds, unit
syntheses and `.ci/run` shared (a load average of 10 to 24 on 8 cores), so
the run times are long. Each record gives its commit and cores. `make pnr`
has not been run as one whole run on this tree, so its time is not known. The large units took 5,345 s (`bsk_wbb`) and 7,448 s (`bsk_sq`) on
three cores here.

`bsk_sq` misses setup at `WC` by 113.7 ps and hold at `BC` by 0.8 ps. Its
setup path runs from the input `s_fw_rd_ssn[1]` (boundary 1,543 ps) into
`fw_op_reg`: the SSN picks one of 128 slots, and the buffer tree of that
select across the unit takes about 1,100 ps before the slot mux. The hold path
runs from `s_sbf_rd_ssn[2]` to a read address pin of a store-buffer address
macro. It had one attempt under this budget.

`bsk_l1_lookup` misses setup at `WC` by 34.7 ps on the feedthrough from the
input `s_lp_s2_ptag[8]` to the output `s_lp_s2_way[2]`, the tag compare of the
S2 hit way. Its last layout under the earlier files missed by 179.9 ps, and
the tag compares and way select were rewritten since. It had one attempt
under this budget.

The `bsk_sb` run (4 entries, three cores) was killed by the system for memory
in detailed routing at 8.4 GB, while `bsk_fwd_pred` routed beside it and test
builds ran, so it has no figures. The `bsk_fwd_pred` run (reduced tables, two
cores), its first layout, was killed in the same way later at 11.4 GB, in the
fourth pass of detailed routing with 1,558 violations left, while `.ci/run`
ran beside it. A `bsk_l1_probe` run was stopped by hand in detailed routing to
give its cores to `.ci/run`. The units without figures were not laid out
under this budget. Their last layouts under the earlier files are in the
known issues with their figures.

## Release status

This tree makes no release claim. A release needs `make pnr` to pass for every
unit on the RTL that lands, the gate-level test to pass on a netlist of that
RTL, and no known or undecided data corruption or hang.

- `make pnr` fails. 8 of the 23 leaf units pass under the budget of this tree,
  `bsk_sq` and `bsk_l1_lookup` miss it, and the other 13 have no finished
  layout under it (the layout table above).
- The gate-level test has not run on this tree's RTL.
- `make synth` passes on this tree (+264.0 ps, no path between units under
  150 ps), but six units miss their own budget files at synthesis.
- Faults found and fixed in the RTL of this tree: with DSC off, the store
  buffer took the bytes of a squashed store from a freed SQ slot (data
  corruption, design review SQ-1); with DSC off, an LR with rl that held its
  result waited for stores of its own checkpoint and no SPLIT came (a hang, LS-1
  to LS-3); an MSHR woke without its Error answer (ME-1); the walker answer
  code 3 was installed as a leaf (WR-1 to WR-3); load and store-address issues
  of squashed operations that a pipe took after the rollback were executed,
  and so was the data of a squashed store sent after the rollback (data
  corruption, LR-1 and SR-1); FAULT slots of the DTLB wait table could
  close the store-address port for good (a hang); the tval of a split access's
  fault named the wrong part; and a hit load could be replayed with wake NOW
  for hundreds of cycles behind a fill stream; in a miss stream a load could be
  refused an MSHR again and again while younger misses took every freed entry,
  and a drain lane likewise (design review KE and AR rows). Each has a test that passes
  after its fix, and the known issues and the design review say which were
  shown failing before it.
- Three findings of the code review of the L1 bank order are open (CR-2 to
  CR-4): a drain word can wait on a stream of dirty fills for as long as the
  MSHRs and the writeback buffer allow, the fill hold-back has no limit of its
  own while its load is refused again, and the bank address path, now timed
  in `make synth`, has no layout yet. A hang in which an idle load pipe kept
  renewing its mark, and with it the hold, was found on one seed and fixed.
- `top_atomic_dsc_pressure` and `top_atomic_dsc_ssn10` run to their end
  without a failed check of the unit or of the models, and then fail their own
  checks of what the stimulus reached (the known issues), so no fault of the
  unit is known from them.
- Two throughput targets are missed, and their tests fail and are listed in
  `dv/known_issues.txt`: `top_stream_table` and `top_miss_stream_dirty` (the
  results table).

The RTL holds every feature of the specification, and every feature of the
interface specification has a top-level test (the feature table of the test
plan). The targets met and missed are in the results table.

## Known issues

| Item | Reason |
|---|---|
| Re-execution rate | Meets its target on all eleven Spike aliasing programs with the store-set predictor and delayed loads (0.20% to 2.39% on this tree, printed by `scripts/reexec_table.sh`). The per-program table in the test plan is of commit 5794131. The delay costs cycles: on that commit the `alias.c` programs ran 24% to 67% longer and the loop programs between 5% shorter and 72% longer than without it, 28.7% more cycles over all eleven. The largest remaining cause on the loop family is SSBF row and tag aliasing (275 of the re-executions that the monitor saw start), then loads with an untrained PC and restart stamps (227), which no longer train the predictor but are still re-executed, because the filter keeps no older stamp for the bytes. A load that is rightly delayed is never trained again, so the decay costs about one re-execution per colliding load PC every 24,576 committed loads |
| Random-address streams | `top_stream_table` misses the target of two loads and one store per cycle at 1.997 loads and 0.998 stores per cycle, so the test fails and is listed in `dv/known_issues.txt`. Each store of the stream takes its own store-buffer entry, and every entry needs one control-pipe lookup, so the drain starts at most one entry per cycle, which is the demand. The store buffer also takes at most one store per cycle from the SQ. A cycle in which no lane can take its turn in the control pipe, or in which the buffer is full, is lost for good. No test measures a stream of stores to two alternating lines, which the drain now queues in one lane. `top_stream_random` keeps its aliases as a stress figure, where MISMATCH rollbacks and the replay behind them set the rate |
| Fills with dirty victims | `top_miss_stream_dirty` misses the target at 0.257 lines per cycle (line fills on the response channel) against the 0.5 of the specification, so the test fails and is listed in `dv/known_issues.txt`. A stream whose every fill evicts a dirty line cannot reach the target. The response channel carries two Data beats and a WritebackAck per line (0.333 per cycle), and the 8 writeback-buffer entries, held 26.1 cycles on average, allow 0.306. The limit before was that every fill eviction wrote an SSBF row, so loads that had waited long behind the setup stores met events of other lines on their row and were re-executed one at a time at commit. The line marks (design review DV-1 to DV-3) leave the rows alone for lines that no uncommitted load can depend on. A mark can outlive its load by up to two turns of the LQ, and while any load that forwarded from a store already in the L1 is uncommitted, every eviction writes its row. `bsk_l1_marks_sva` watches L1 reads only, and forwarded loads are checked by the model of `l1d_unit`. The proof script `dv/mutants/eqy/bsk_l1_ctrl_split.ys` of an earlier split no longer reads the current files |
| Timing at 333 MHz | `make synth` passes on this tree: +264.0 ps worst setup, no path between units under the 150 ps wire margin. The last whole run was of commit 869027c, and the units changed since were run again with `SYNTH_UNITS` on a copy of it. The stitched pass does not carry over to the units laid out alone: six units miss their budget files at synthesis (`bsk_l1_ctrl`, `bsk_mshr`, `bsk_sb` at full size, `bsk_ssbf` and both load pipes), and layout lost 50 to 330 ps more on the units routed so far |
| Hold in `make synth` | The stitched run reports hold slack without failing on it, because with an ideal clock and no wires the fix belongs to layout. Every failing hold endpoint (280, at -10.0 ps) is a `s_cresp_*` input that reaches the write address or data pin of the MSHR fill-buffer macro with no logic between. `bsk_mshr`'s layout now times its ports from a fill-buffer clock pin with a hold margin of 20 ps, and a one-core run to clock tree synthesis repaired those paths before routing. The routed `bsk_mshr` of commit 345b742 keeps +26.2 ps (WC) and +20.6 ps (BC) of hold at sign-off |
| Bounded proofs | Store-buffer order is bounded (depth 10), because k-induction does not close on it without helper invariants for the entries, the drain lanes and the watched byte's data, and a bounded check of 14 cycles had not passed cycle 11 after 10 minutes. The MSHR proof is unbounded at an MSHR cap of 2. At a cap of 4 its bounded run found the lost wake error (ME-1, now fixed), and after the fix a bounded run at that cap holds through 8 steps and then fails on a progress bound of the harness that was sized for a cap of 2, so no proof at a larger cap exists. The SSBF harness now stamps stores ahead of `ssn_verify` and squashes them, but lets stamps run at most 3 SSNs ahead |
| `make coverage` | CI runs it in place of `make test`. Every cover point of the test plan was hit in the last `.ci/run`, and `dv/coverage/known_misses.txt` lists none. `c_corner_ssbf_replay_sb_full` is reached by `top_ssbf_resize_replay_slow` and `top_ssbf_resize_replay_first`. The store-data stall point left the plan, because the store pipe asserts that port ready in every cycle outside reset. `dv/coverage/coverage.vlt` excludes the lines that no legal stimulus reaches (state-machine defaults, a function that is never called, the DTLB victim fallback), each with a reason. The exclusions are by line number, so an edit of `bsk_atomics.v`, `bsk_dtlb.v`, `bsk_l1_atomic.v`, `bsk_sb.v`, `bsk_snoop.v`, `bsk_verify_rx.v`, `bsk_l1_ctrl.v`, `bsk_verify_decide.v`, `bsk_load_pipe_tag.v` or `bsk_load_pipe_fwd.v` must move them. Nothing checks that an exclusion still points at its line. The DTLB and store-buffer changes before commit bed765c moved three of them by two lines, so the coverage figures of the pre-flight run of that tree were taken with those three on the wrong lines, which commit bed765c moved back onto the default arms and the victim fallback. The figures in the results table come from the later run on commit 49be53d. `bsk_dsc.v` line 123 (`ssn_verify` behind the DSC head) and the all-zero way enable of `bsk_l1_victim` stay unreached |
| `make pnr` | Fails. 8 of the 23 leaf units pass under the budget of this tree. `bsk_sq` misses setup at `WC` by 113.7 ps and hold at `BC` by 0.8 ps, `bsk_l1_lookup` misses setup at `WC` by 34.7 ps, the `bsk_sb` and `bsk_fwd_pred` runs were killed for memory in detailed routing, and the other 11 were not laid out under this budget. Units not laid out under this budget, with their last layouts under the earlier budget files (not comparable, kept in the git history of `syn/pnr/runs/`): `bsk_mshr` -407.4 ps setup at `WC` (commit 345b742), `bsk_verify` -217.1 at `WC` and -47.5 at `BC` (fcc07c2), `bsk_dtlb` -69.0 at `WC` (fcc07c2), `bsk_ssbf` -68.6 at `WC`, -2.4 at `BC` and -2.3 of hold at `BC` (af9d9f5), both load pipes -65.6 at `WC` (f079d74), `bsk_l1_probe` -64.4 at `WC` (49be53d), `bsk_dsc` -62.4 at `WC` (b9ce542), `bsk_l1_lanes` -26.1 and `bsk_csr` -7.5 at `WC` (0deed0e). `bsk_l1_ctrl`, `bsk_l1_banks`, `bsk_sb` and `bsk_fwd_pred` have never been routed to the end. Six units already miss their budget files at synthesis (`bsk_l1_ctrl` -17.7 ps, `bsk_mshr` -11.1, `bsk_ssbf` -16.4, `bsk_sb` -17.0 at full size, both load pipes -53.9), and layout lost 50 to 330 ps more than synthesis on the units routed so far (`bsk_sq` +101.8 ps at synthesis and -113.7 after routing), so the units that pass at synthesis with less than about 100 ps are expected to miss too. `bsk_ssbf` cannot meet its file, because its input `s_rw_valid` takes the end of the period. The fixes need shorter paths in the RTL (the SQ forwarding slot select, the MSHR match, the long store-buffer to SSBF event path and the others named in the synthesis README) and then a new derivation of the budget of the changed units. A large unit needed up to 13.7 GB in detailed routing, and a run beside another large one and test builds was killed for memory |
| Gate-level test | `make gls` passed on a netlist of commit 9fb16ba and was not run on this tree's RTL, in which the DTLB, MSHR, store buffer and verify pipe changed. Its first run on an earlier netlist failed the Icarus replay on an X from the DTLB wait table, where a rollback compared the never-reset fields of a free slot, and the match now takes only busy slots. The reset check passes with every synchronous reset kept as a library gate outside ABC, and may pass only because of that setting (an earlier netlist without the gates kept `s_ld_ready` X after reset, and `GLS_RESET_GATES=0 make gls-synth` makes such a netlist). Verilator builds a copy of the netlist with each cell as an assignment of its Liberty function, and the Icarus replay compares that copy with the platform's models. Cells are simulated without delays, and the bound checkers are left out of the netlist builds |
| Mutant survivors | None are listed in `dv/mutants/known_survivors.txt`. M107 (the reset value of the predictor's rollback-pending flag) is proved equivalent with eqy (`dv/mutants/eqy/M107.eqy`, 1,188 of 1,188 partitions, 1,681 s), and `make mutants` checks that every row marked `equivalent` names a committed proof, which `make mutant-proofs` reruns. M130 (the lock and grant terms of the atomic engine's lane-idle test joined with `||`) is killed by the new `l1d_unit_atomics`, in which atomics arrive while drain lane 0 still holds slots whose words are written but not yet released. An sby proof (`dv/mutants/eqy/M130.sby`) had shown the row equivalent under a reading of the L1 atomic port rule in which the store buffer has released every slot when an atomic arrives. That stimulus breaks it, so the proof is kept but does not decide the row. The sentence "The store buffer is then empty" of that rule does not say whether held slots count, and a bound checker of the rule was written and left out of this tree, because it fired on `l1d_unit_atomics` and, through its request-hold property, on a top-level test in a cycle where the port values met the rule, which points at the checker rather than the RTL. M065 left the table with the fill's drop-mark register (proved equal with `dv/mutants/eqy/bsk_l1_fill_drop.eqy`). M062 is waived, which with M039 uses both waivers |
| LR/SC at the top level | `top_resv_refetch` evicts the LR's line by set pressure and by a way disable, has another agent write it and lets it be fetched again between the LR's result and its commit. The ports do not show when the LR is verified, and the test does not reach the span between the LR's start cycle and its commit. Only `atomics_unit` drives events into that span and places two LRs in one verify group. The re-execution watch starts at the issue, a cycle or two before the L1 read, so an event in that gap fails the SC without need. |
| Atomics without write permission | `top_atomic_random` (Sv39) and `top_atomic_random_sv48` run short translated phases in which AMO and SC go to the test page whose PTE has R without W, or to the page with D clear, and each trap is checked against the reference model. The locked read-only PMP region stays in machine mode. An LR to the read-only page is drawn with an SC behind it, but the test does not count how often that SC faults with the reservation still held. |
| Event counters | `top_counters` compares every counter with the test's count at each mid-test read and at the end, with FAULT requests from faulting atomics and with cycles that carry two REPLAY results, two replay values, two commits and two prediction misses. Two counters cannot be predicted exactly from the ports. `cnt_rexe` is checked between the MISMATCH requests and the pipe cycles with `s_ld_ready` low outside the second part of a split issue, because a re-execution that matches shows only as such a cycle, which performed operations and operand reads can also take. `cnt_pmis` is exact up to the issues that a rollback squashed before their result, which its rule does not decide, and the issues whose predicted store was issued under another context, and every mode test checks it. `cnt_miss` is compared with a 6-cycle window in mid-test reads and exactly at the end. `cnt_dlay` is checked exactly at the end of `top_counters`, which fails unless its random program delays at least one load. On its seed (68) the counter and the test both count 1,279 delayed loads, 159 cycles with two. |
| SPLIT with DSC off | A load that waits on wake COMPLETE for a store of an older checkpoint is split by the rule on `ssn_older`, although it would go on once that checkpoint retires. This costs a rollback and a silent replay, never a hang. Testing the wake target instead changes the specification's rule and has not been reviewed. |
| Eviction ordering tests | The `top_order_*` tests read the L1's line event and the SSBF's row write through internal signals, which the gate-level builds leave out. A planted fault that turned the SSBF row writes off in the testbench (a single run, whose change and logs were not kept) failed `top_order_fill`, `top_order_flush` and `top_order_wb_snoop` in their first round, but the load-load shape was not shown failing on its own, and `top_order_resv` passed with it, because the reservation ends on the line event and not on the row write. Each test runs one seed, and the LQ pointer wraps about once per test, so the generations of the line marks are exercised lightly. The port-only `top_order_random_1` to `_4` add loads and stores over four crowded sets with fill evictions, other agents' writes, way flushes, LR/SC, AMOs and DSC-off mode writes, and check every load and the final image against the reference model, about five LQ wraps each, and `top_reset_error_1` to `_3` reset the unit on an open Writeback, snoop, Error answer and line answer. All seven pass on this tree |
| Snoop answer bound | `top_snoop_hold` times every snoop answer under `+l2_withhold`, on lines whose stores are draining and on reserved lines whose SC waits for the answer, against the 160 cycles of the specification. The ports do not show the drain lock, so the test counts snoops taken while a committed store of their line has not completed, and cannot tell how many of them met the lock itself. `l1d_unit` drives the answer from the fill buffer. |
| Translation fault progress | Each part that misses the DTLB waits in an 8-slot wait table that keeps its own walk answer (a fault, or a pinned translation) until the core issues it again, and the walker serves the oldest waiting part first (design review F-1, TF-1 to TF-6, TW-1 to TW-3). The wait table squashed stores over a range one SSN off the specification's, which left a store kept by a rollback waiting for a wake that never came and a split store's first part holding its slot (TW-1, a hang, now fixed). `dtlb_unit` and `top_vm_cross_first` fail before the fix and pass after. `top_vm_fault_group3` and `top_vm_fault_group6` issue three and six loads to faulting pages of their own while the core holds every woken load for 150 cycles, `top_vm_cross_first` crosses out of pages that walk slowly or fault into pages that translate under the same hold, and `top_vm_reset_mid` resets the unit under that traffic. The progress argument is reasoned and tested up to 12 waiting parts, not proved. An extra wake pulse wakes every load waiting on the DTLB, which costs some replays. `dtlb_unit` rewrites a page table without SFENCE.VMA and checks the overlap invalidation (TF-4) and the answer to a part that holds a walk fault (TF-6). The interface specification now reserves the walker answer `s_walkr_fault` = 3, which the walker must not send, and the DTLB takes it as an access fault, so it installs nothing (design review WR-1 to WR-3). `dtlb_unit` fails on the RTL before the change, where such an answer over a good PTE was installed as a leaf, and passes after it. `top_vm_walk_reserved` answers every walk of one 4 KiB page with code 3 and checks each trap against the reference model (18 access faults on that page), and it fails on the RTL before the change as well |
| Squashed store written with DSC off | Fixed in this tree (design review SQ-1). The store buffer's fill walks the SQ by SSN and looked at a slot's operation to skip an AMO or SC, but the tracker frees a slot once `ssn_complete` reaches it, and an AMO or SC completes its SSN at commit. With DSC off the fill waited at that SSN while its checkpoint was live, dispatch gave the slot to a store 128 SSNs later, and once a SPLIT rollback had squashed that store the fill took its bytes into the L1. The fill now skips every SSN that `ssn_complete` has reached. The port-only `top_order_random_*` tests found it (wrong load values, Writebacks carrying bytes no committed store wrote, and `a_cmp_forward`). `sb_unit`, `sb_slot_reuse` (a failed SC and a squashed device store) and `top_amo_slot` fail before the fix and pass after, and the new check `a_fill_not_complete` fires on the old RTL. A reading audit of every table freed by one unit and read by another by index or sequence number (test plan, Slot reuse audit) found no other fault of this kind, and left the LQ entries of silent loads, which are protected only by ordering |
| Hang with DSC off at an LR | Fixed in this tree (LS-1 to LS-3). With DSC off an LR with rl that held its DATA result waited for stores of its own checkpoint, which cannot complete before it commits, and the verify pipe reported it as a plain load wait, so no SPLIT came. The SPLIT list of the interface specification now names such an LR, and the verify pipe records it like a FENCE W,R. `verify_wait` fails before the fix and passes after, and `top_order_random_1` and `_3`, which hung, pass. No directed top-level test of the case was written |
| Issues kept over a rollback | Fixed in this tree (design review LR-1 and SR-1). A load or store-address issue that the core still held when a rollback squashed its operation, and that the pipe took in a later cycle, was executed. A load looked up the DTLB, gave a DATA result and wrote the LQ entry that the core would dispatch again. A store wrote the SQ slot of its SSN once that SSN was dispatched again and was broadcast as a store wake. The store-data port had the same fault: data of a squashed store that the core still sent in the cycle after the rollback was written into the SQ slot of its SSN and credited to the store dispatched there next, which was then broadcast before its own data was sent. The load pipes now drop every issue and re-execution whose LQ index lies outside `[lq_head, lq_tail)`, and the store pipe drops an address or data issue whose SSN is not dispatched, which the store pipe checker asserts at its SQ write ports. The interface specification lets the core withdraw such an issue in the cycle after the rollback and forbids dispatching its LQ index or SSN again while the issue is held. `pipe_load` and `pipe_store` fail before the fix and pass after. `top_kept_random`, `top_kept_drain` and `top_kept_vm` keep squashed issues on the ports until they are taken, and passed on commit 7beb4fb. `top_kept_std_late`, `top_kept_std_next` and `top_reset_random_short` send the data of squashed stores after the rollback, and fail before the store-data fix and pass after |
| Wait-table slots | Fixed in this tree. A FAULT slot of the DTLB wait table was kept until a rollback squashed its owner. When faulting loads and stores younger than a store not yet issued held every slot, that rollback needed verification to pass the store, while held stores without a slot kept `s_sta_ready` low, so the store-address port closed for good. The DTLB now frees the slots of a load or store once its LQ result or SQ address is written, which also frees the slot that a split store's second part took after its first part faulted. `dtlb_unit` fails before the fix and passes after, and `top_sta_hang` and `top_sta_hang_random` send an older store address late while younger faulting parts hold the table, and passed on commit 7beb4fb |
| Split-access tval | Fixed in this tree. A page or access fault of the second part of a split load or store reported the address of the first part or of the whole access. It now reports the first byte of the faulting part, as the interface specification gives, and an uncached split keeps the access's address for its misaligned fault. For a split inside one page this differs from the reference ISA simulator, which reports the access's address (design review LR-2 and SR-2). The Spike programs take no traps, so they do not meet the difference. `pipe_load` and `pipe_store` check the tval of each case, and `top_split_tval` checks it at the ports for loads and stores across faulting pages, and passed on commit 7beb4fb |
| Loads behind a fill stream | Fixed in this tree (design review FB-1 to FB-5 and CR-1 to CR-6). The fill's write stage took every bank of both data copies every other cycle during a fill stream, and fills went before loads, so a hit load that the core issued again at once after a REPLAY with wake NOW met the write stage each time (84 NOW replays of one load in a row in `top_miss_stream_now`). Loads now read the other data copy and take banks from a clean fill write, whose copy 0 is written a cycle later, and fills are held back while a marked load is kept out of both copies. `l1d_unit_fill_stream` fails before the change and passes after, and `top_miss_stream_now` meets the target |
| MSHR error wake | Fixed in this tree (ME-1). An Error answer that met the wake of a lower MSHR and, in the cycle between, a new request of its line woke without its error, so a drain lane waiting on that ownership request would look the line up again instead of dropping its store. Each MSHR now keeps the error of its wake apart from the error record that loads look up. `mshr_unit` and the checker property `a_wake_error` cover it. `mshr_unit` also binds the MSHR no-loss checker, which matches a failed MSHR by the error of its wake until the wake, and a bounded run of the MSHR harness at an MSHR cap of 4, where the fault first showed, holds through 8 steps on the fixed RTL. No top-level test reaches the case, because the L2 model answers Error by address, so the new request also ends in Error. Before the fix, `a_wake_filled` of the MSHR no-loss checker had failed once in an earlier, heavier form of `top_reset_error` (seed 311) with Error answers running, which is the signature of this fault, but that run was not repeated on the fixed RTL |
| Atomics mode tests | `top_atomic_modes`, `top_atomic_dsc`, `top_atomic_dsc_pressure` and `top_atomic_dsc_ssn10` run the atomics mix with L2 Error lines under mode writes of every kind, paired rollbacks, rollbacks during replay and stalled channels. `top_atomic_modes` passes. On an earlier tree of this work it failed with `cnt_pmis` below the range that the mode model counted, and the fault was in the model: it judged a predicted store by its translation in the load's context, while the store had been issued under the context before a mode switch, faulted, and so is not counted by the rule of `cnt_pmis`. The model now leaves such an issue undecided, which raises only the upper bound of the range. `top_atomic_dsc` passes. `top_atomic_dsc_pressure` and `top_atomic_dsc_ssn10` reach their end with every check of the unit and of the models met, and fail their own end checks: no cycle had the open checkpoint full in either (not traced further). `top_atomic_dsc_pressure` and `top_atomic_dsc_ssn10` each committed one failed SC. Under SSBD the mode model takes a REPLAY with wake TLB, or NOW after a walk, for a load that went through the DTLB, as the specification allows |
| Predictor training | `fwd_pred_random` binds an independent model of the set tables beside its own checks and compares every prediction and wait-mark read. The interface specification now gives the three same-cycle orders of the set tables that it left open. The design dropped the slot-table entries of a group accepted in a predictor-flush cycle, which the rule keeps because that group lies after the flush, and now keeps them (the test failed before the change and passes after, and mutant M210 covers it). Its stimulus reaches no reused slot-table entry, so that drop rule is not exercised. `top_pred_sets` checks set merges, a delayed load and its candidate, a covering candidate, prediction off, DSC off, speculative store bypass disable, a predictor flush and the decay after two and three periods. The other rules that drop a training request and the rollback invalidation of last-store instances are checked only at the unit's ports |
| Predictor size | `bsk_fwd_pred` has 90,208 cells on its own in `make synth` of commit d4de3ed (an earlier run, recorded in commit 2a953ac, gave 90,030 cells with 8,342 flops and 20 RAM macros), past the 40,000 cells at which a unit is laid out at full size, so it is laid out at a quarter of its tables (36,547 cells, `syn/pnr/bsk_fwd_pred.mk`). Its set-id tables are in RAM, but the last-store table, the 256-entry stamp table, the confidences and the wait marks are flop arrays with several write ports, and which of them takes the logic was not broken down |
| File sizes | `bsk_mshr.v` and `bsk_l1_ctrl.v` are split (`bsk_mshr_alloc.v` and `bsk_l1_state.v`), each proved equal to the file before with Yosys `equiv_*` (`dv/mutants/eqy/bsk_mshr_split.ys`, 1,685 of 1,685 cells, and `dv/mutants/eqy/bsk_l1_ctrl_split.ys`, 4,669 cells in three selections), because eqy's partitions did not finish within 20 minutes. `bsk_verify.v` gave the record decode, consume order and SSBF accesses to `bsk_verify_issue.v` (proved with `dv/mutants/eqy/verify_split.ys`) and has 701 lines, 179 of them its port list, because the monitor and bound checkers refer to the signals left in it. `bsk_l1d.v` (735 lines, most of them ports and instance connections) is not split |
| Size overrides | The size defines of `rtl/bsk_defines.vh` can be overridden for reduced builds, but not every value works. The open-load and open-store counters of `bsk_ssn_tracker` are 8 and 7 bits wide, which fits the default checkpoint limits of 128 loads and 64 stores and would overflow under larger overrides. An SQ below 64 entries has a verify-address array too large for flops and too shallow for a macro. `BSK_SB_W=1` and `BSK_SB_W=2` elaborate and pass `sb_unit` (`sb_unit_small` runs at `BSK_SB_W=1`). `fwd_pred_random` runs at the full predictor size only, because its model holds the full table sizes |
| Port timing | The port timing rules of the interface specification are a contract on the core and the L2. Only the LSU's side is checked, by `make synth`. |
| `tb_bsk_l1d.sv` | slang reports names used before their declaration. Verilator builds it. |
| L1 bank order | The drain word bound and the strike limit of design review CR-2 and CR-3 are in the RTL (microarchitecture, Drain and fill progress), checked by `a_drain_word_bound` and `a_strike_limit`. `l1d_unit_drain_progress` passes (at most 4 cycles lost, 9 before). `l1d_unit_strike_limit` holds no strike past the limit but fails its own end check and is listed in `dv/known_issues.txt`. The review of the change left CR-8 (a drain word behind a load stream on its own bank has no bound), CR-9 (strikes of the two pipes share one age count), CR-11, CR-12 and CR-14 open, with no test for CR-8 and CR-9. A hang in which an idle load pipe kept renewing its mark was fixed, and `a_mark_freed_0` and `a_mark_freed_1` bound a mark that no refusal renews. The load read address of every bank now follows the S3 grants, which has not been timed (CR-4). The copies are compared at every written word in `l1d_unit` and its variants only, not in the top-level tests |
| Miss stream larger than the L1 | `top_miss_stream_now` meets the target at its registered size (640 operations). A seed sweep of it with 1,024 to 1,536 operations, a stream larger than the 32 KiB L1, fell as low as 0.234 lines per cycle in 7 of 10 runs, with many loads re-executed once fills evict clean lines of the stream (137 of 432 in the window of one run). The target is stated for a stream of 480 new lines, and the drop was not traced further |
| Starved loads behind dirty fills | The bank order gives one load per pipe the mark that holds fills back. In a trace of `top_miss_stream_dirty` one load was replayed with wake NOW six times in a row while other hit loads of its pipe competed for banks, so the bound of the third or fourth try holds for the marked load only |
| Seed-dependent end checks | Two tests end with a check of what their random stimulus reached, which their registered seeds meet and a few other seeds miss with every data check met. `top_snoop_hold` on seed 5018 lost a reservation round to the L2 model's own random snoop of the round's line before the round was armed, and `top_vm_pma_gap` on seed 1012 committed no misaligned device store that trapped. `top_vm_pma_gap` run by hand on seed 1233 for both the test and the core model misses the same check, because each of its four device stores was drawn in supervisor mode without SUM and took a store page fault first |
| Misaligned access inside a PMP-denied device word | The interface specification does not give the order of the misaligned fault and the access fault for an access that lies inside one word of a device region that PMP denies, so `top_split_io` leaves that shape out. Without translation the I/O range borders only the PMA gap, so no bare access crosses between device and memory |
| Copied helper functions | The sequence-number and LQ-range functions are written out in each file that uses them (`ssn_older` in 11 files, `lq_in_range` in 5, `store_woken` in 3, `ssn_in_range` in 2). The copies are the same today, and an earlier SSN-range fault came from two copies that differed |
| CI time | Each test simulator is built once in the make job pool before its tests, through ccache, longest first, with the proofs in the same pool and the mutant rows in one pool. The pre-flight `.ci/run` on commit 1bf8b8b took 1,752 s, 949 s of it in `make mutants`, with a layout run on the machine for part of it. The `.ci/run` of commit af9d9f5 took 3,067 s, over the half-hour aim, and where the time went was not traced |
| MSHR kept entry | One free MSHR is kept for the oldest refused load or drain lane (microarchitecture, MSHR allocation). A load waits for at most two kept entries per older refused load, beside the drain and uncached requests, and the kept entry stays free for a turn of its holder around the core, or up to 16 counted cycles when the holder does not come back. A load whose S3 miss is blocked by a set change gets wake MSHR and waits on the level like a refused one. Both entries of one cycle come from one pool (the entries without an error record while there are any), so with one clean entry and others free with an error record the level counts one entry. `top_miss_stream_mshr` shows a commit stall of 59 cycles at LQ entry 1 early in the stream, which was not traced |
| Other refused requesters | An audit of the RTL for requesters that are refused and then meet newer ones first-come found four that the kept MSHR entry does not cover, all open and listed in the design review (AR-3 to AR-6): a fill deferred for a full writeback buffer, a line evicted before the load woken by its fill reads it with one or two ways enabled, a load refused while another word holds its pipe's refused-read mark, and the oldest part waiting for a DTLB slot. The first two have top-level probes (`top_starve_wbb*` and `top_starve_set_*`). A fill deferred for the full buffer was installed up to 3,481 cycles after its data, behind 208 later lines, and every run ended. With one way enabled the oldest load of a set stream outlasted the watchdog's 20,000 cycles on two of five seeds. With rollbacks that send younger loads of the set again it was still waiting after 298,170 cycles in a run by hand, and two ways behave alike. Five of these tests fail and are listed in `dv/known_issues.txt`. The other two cases have no test |
| L1 marks checker | `a_unmarked_no_reader` watches a line for an LQ entry only once the load took a value from its read, a DATA write of its entry or a MATCH or MISMATCH answer of its re-execution, and a row write of the line in any cycle from the grant up to that result leaves the read out. A read that the lookup cancels, or that ends in REPLAY, FAULT, DEFER or a squash, is not watched (`l1d_unit_marks_watch`, `l1d_unit_marks_cancel`, which fails with the checker that watched every granted read). No test shows a read after a row write that gives a value and is then watched, because in these shapes every such read is cancelled until the line is fetched again |
| Seed-dependent premises | `top_kept_std_next` reaches its store-data premise on purpose (`+keep_std_rollback`) but fails its premise on squashed issues on Verilator seed 2, as it does without that knob. `top_atomic_dsc` fills a checkpoint on purpose (`+ckpt_fill`) and passes on its seed, but fails its goal of a failed SC on two of four other seeds. Every data check passes in these runs. A seed sweep of this tree (4,274 runs of 33 rows with new seeds from 3001 and 4001) found no data error, checker failure or hang of the unit. It found `top_kept_random` missing its premise of a squashed issue taken after its rollback on 64 of 195 seeds, `top_reset_random_short` missing its premise of squashed store data on 4 of 195, and `top_vm_pma_gap` committing no misaligned device store on 8 of 68 |
| Testbench faults found by the seed sweep | Two faults of the testbench stop runs on other seeds than the registered ones, and neither is mended in this tree. The core model opens no checkpoint behind an SFENCE.VMA that is the last operation of the program, against core rule 2, so the unit's REFETCH request names a checkpoint the model never opened (`top_atomic_random_sv48` seed 4011, `top_atomic_random_withhold` seed 4027). The reference model takes a byte of an AMO's line that a snoop answered with the old data for the AMO's early write when it happens to equal the new value, and reports an atomicity error although the unit returned the value memory held (`top_order_random_1` seed 3002). In both the unit's ports agree with the interface specification |
