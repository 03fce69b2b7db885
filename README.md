# Bushshrike-LSU

Bushshrike-LSU is the load-store unit of a checkpoint-based RV64GC out-of-order
core. It keeps memory order without an address CAM: store sequence numbers,
predicted indexed store-queue forwarding, an SSN Bloom filter (SSBF) in front of
in-order load re-verification, and decoupled store completion with silent
deterministic replay. It is written in Verilog-2005 for one 333 MHz clock in
ASAP7.

```
                core: dispatch, issue, checkpoints, horizon, CSRs
   |            |              |              |              |
   v            v              v              v              v
+---------+  +---------+  +-----------+  +-----------+  +---------+
| tracker |  | load    |  | load      |  | store     |  | CSRs,   |
| LQ, SQ  |<-| pipe 0  |  | pipe 1    |  | pipe      |  | counters|
| DSC/SDR |  +---------+  +-----------+  +-----------+  +---------+
| pred.   |     |   \         /   |            |
+---------+     |    +-------+    |            |
   |    ^       |    | DTLB  |<---+------------+----> walker port
   |    |       |    | PMP   |
   v    |       v    | PMA   |
+---------+  +-----------------------------------+
| verify  |->| L1 data cache: 2 data copies,     |
| SSBF    |  | 4 tag copies, 32 MSHRs, WB buffer,|
+---------+  | snoop unit                        |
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
- Forwarding predictor with a 512-entry load-PC table and a 128-entry store-PC
  table.
- SSBF of 1,024 stamps (run-time size and hash) with event counts, and an
  in-order verify pipe with re-execution.
- Decoupled store completion through an 8-entry store buffer with two drain
  lanes, and silent replay of committed loads from the load queue.
- 32 KiB 8-way VIPT write-back MESI L1 with two data copies, 32 MSHRs and a
  4-line writeback buffer, on a four-channel cluster protocol.
- 48-entry DTLB for Sv39 and Sv48 with 4 KiB, 2 MiB and 1 GiB pages, 16-entry PMP
  and a fixed PMA table.

The port-level specification is in `doc/interface.rst`, the microarchitecture in
`doc/architecture.rst`, the design review in `doc/design_review.rst` and the
test plan in `doc/verification.rst`.

## Building and testing

The checks run on Verilator 5, slang and Yosys with read_slang, which the
`rtl-flow` machine image provides. `.ci/run` installs the Debian packages it
needs and calls the test command.

| Command | What it does |
|---|---|
| `make ci` | the test command: `make lint`, `make test`, `make elab` and `make mutants` |
| `make lint` | Verilator -Wall and slang on the simulation and ASAP7 builds and on every bound checker |
| `make test` | 20 unit tests and 25 top-level tests, fixed seeds, random initial state, assertions on |
| `make elab` | Yosys elaboration: no latch, combinational loop, undriven or multiply driven net |
| `make mutants` | the 30 deliberate one-line faults of `dv/mutants/table.csv`, each on a copy, against its unit test |
| `make model` | rumur models of the cluster protocol and of the drain pipeline (outside CI) |
| `make formal` | SymbiYosys proofs at small sizes (outside CI) |

Tests listed in `dv/known_issues.txt` may fail without failing `make test`.

## Measured results

Figures from the tests of `make test` (each named below) on the simulation
build, with the targets of the specification.

| Target | Specification | Measured | Measured by |
|---|---|---|---|
| Load-to-use on an aligned hit | 4 cycles | 4 cycles | `make test`, `top_load_to_use` |
| Throughput stream (two unit-stride load streams, one store stream, L1-resident) | 2 loads and 1 store per cycle | 2.000 loads and 1.000 store per cycle | `make test`, `top_stream` |
| Random-address all-hit stream | 2 loads and 1 store per cycle | 0.681 loads and 0.340 stores per cycle, 9 loads lost their bank to the drain | `make test`, `top_stream_random` |
| Random-address store-only stream | 1 store per cycle | 1.000 store per cycle | `make test`, `top_stream_store` |
| Miss stream, 480 new lines with a 20-to-24-cycle L2 | 1 line per 2 response beats (0.5 per cycle) | 0.245 lines per cycle | `make test`, `top_miss_stream` |
| Re-executed loads on the aliasing-heavy random program | under 3% | 14.3% (343 of 2,401) | `make test`, `top_alias` |
| Mode change latency | store-buffer drain time plus 64 cycles | not measured | the reconfiguration sequencer is not built |
| Mutants killed | 30 of 30, at most two waived | 30 of 30, none waived | `make mutants` |
| Protocol and pipeline models | no error | both pass (816,859 and 3,538,777 states) | `make model` |
| Formal proofs | hold at small sizes | SSBF invariant to depth 11, store-buffer order to depth 11 (see known issues), MSHR no-loss to depth 15, all bounded | `make formal` |

Timing at 333 MHz, synthesis and layout have not been run.

## Known issues

| Item | Reason |
|---|---|
| Atomics and ordering unit | Not built. AMO, LR, SC, uncached loads and SFENCE.VMA get a DEFER result and hold verification, `m_cmt_performed` stays low, the L1 has no ReadNoSnoop path and the DTLB flush inputs are tied off. The testbench does not generate these operations. |
| Reconfiguration sequencer | Not built. Mode fields act from the cycle after the CSR write without holding verification, the way-disable flush is missing (disabled ways only stop allocating), `CHANGE_BUSY` and `FLUSH_BUSY` read 0, and `cnt_mode` counts mode writes. |
| SPLIT rollback with DSC off | Not built. With DSC off, verification can wait forever for a store of the operation's own checkpoint. The tests run with DSC on. |
| Re-execution rate | Misses its target at 14.3% (343 of 2,401) on `top_alias`. About 94% of the re-executions are true store-to-load aliases: the alias program draws a new operation and address for every PC, so the PC-indexed predictor cannot learn them. |
| Random-address stream | Misses its target at 0.681 loads and 0.340 stores per cycle. The drain alone sustains one store per cycle (`top_stream_store`), and only 9 loads lost their bank to it in the window. The run has 61 MISMATCH rollbacks from store-to-load aliases of the random addresses and 3,158 silent loads after them. The window holds no L1 miss and no replay that waits for a fill or a free MSHR, so the 882 MSHR-full replays of the run come from the warm-up pass. |
| Spike reference flow | Not built: no RV64 test programs and no replay of `--log-commits` traces. |
| `make coverage`, `make synth`, `make pnr` | Not built. Timing at 333 MHz is not measured. |
| Store-buffer order proof | After the drain change, the bounded check of `dv/formal/sb` passed steps 0 to 10 and did not finish step 11 within 20 minutes on a machine with a load average of about 16. `make formal` gives it 330 seconds, so it fails there until the depth or the harness is cut down. |
| SSBF proof | Bounded (depth 11). The unbounded k-induction held on the filter before it carried line tags, and its helper invariants do not yet cover the row alias stamps. |
| Formal checkers in simulation | The concurrent forms of the three proofs in `dv/formal/` are not bound in any simulation test. |
| CleanUnique against a snoop | A fill whose enabled ways are all pinned by upgrades waits, and a snoop of its line waits for the fill. The interface requires the L2 to answer other lines without waiting for snoop answers. An L2 that does not would deadlock. |
| Walk across a `satp` write | A walk requested in the cycle of the write carries the old ASID. Core rule 4 rolls the younger accesses back, but the reply may still be installed under the old ASID. |
| L1 fills and `cnt_miss` | The L1 installs one fill at a time (about 5 cycles for a clean line), so `top_miss_stream` misses its target at 0.245 lines per cycle, with 998 replays for a full MSHR file in the window. A stream of 6,000 new lines, which evicts, was stopped after 48,000 cycles with about 2,500 loads committed, because every eviction is an SSBF event that sends loads of its row into re-execution. `cnt_miss` counts at most one miss per cycle. |
| `tb_bsk_l1d.sv` | slang reports names used before their declaration. Verilator builds it. |
| CI time | `.ci/run` took 756 s on 8 cores against the aim of ten minutes. `make mutants` takes about 300 s of it. |
