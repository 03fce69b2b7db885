Top-level verification
======================

The top-level testbench drives ``bsk_lsu`` from the core side with a model of an
out-of-order core and serves its cluster and walker ports with the L2 and walker
models. A transaction-level reference model, written from the interface
specification, decides what every committed load may return and what memory
must hold at the end. Everything runs under Verilator from one testbench build,
and a plusarg picks the test.

Structure
---------

================================== ===========================================================
File                               Contents
================================== ===========================================================
``dv/tb/tb_top.sv``                clock, reset, ``bsk_lsu``, L2 and walker models, test flow,
                                   cycle watchdog, measurements
``dv/tb/bsk_tb_pkg.sv``            knobs of each test, the operation record, modulo compares
``dv/tb/core/bsk_core_if.sv``      core-side port bundle used by the core model
``dv/tb/core/bsk_core_pkg.sv``     program generator and core model
``dv/tb/ref/bsk_ref_pkg.sv``       reference model, memory observer, scoreboard
``dv/assert/bsk_lsu_ports_sva.sv`` bound assertions and cover points on the core-side ports
``dv/top/test.mk``                 the registered top-level tests
================================== ===========================================================

The cluster and walker ports are checked by ``bsk_cluster_sva`` and by the L2
model, which are described with the L2 model. Every bound checker under
``dv/assert/`` is compiled into the top-level build.

The core model runs one step per cycle. It drives its inputs at the falling edge
of ``clk``, samples every output shortly after, and takes the transfers that the
next rising edge will make. All randomness comes from ``$urandom`` on a fixed
seed (``+seed=``), and the knobs of a test are drawn once with ``randomize()``.

Running a test
--------------

You run one test with ``make run-<test>``. Its log is
``build/test/<test>/run.log``. To run the binary by hand, add plusargs:

========================== ============================================================
Plusarg                    Effect
========================== ============================================================
``+test=<name>``           program and knobs (the names are in the test list below)
``+seed=<n>``              seed of the program generator
``+ops=<n>``               number of operations on the correct path
``+max_cycles=<n>``        cycle limit of the watchdog
``+trace``                 one line per dispatch, issue, result, rollback, request and
                           memory write
``+l2_*``, ``+walk_*``     knobs of the L2 and walker models
========================== ============================================================

A test prints its progress every 1,000 cycles, then ``TEST PASSED`` and calls
``$finish``. Any failed check prints ``ERROR:`` with the operation and calls
``$fatal``. The watchdog calls ``$fatal`` at the cycle limit (200,000 by default)
and after 20,000 cycles without a commit.

Core model
----------

The program is a list of loads and stores of 1, 2, 4 and 8 bytes in a cacheable
region at ``0x8000_0000``. Addresses come from a small pool of hot lines and
crowd into a few granules of each line, so stores and loads alias heavily. A
share of accesses is misaligned, and some cross a line or a page. PCs repeat
every 64 operations so that the forwarding predictor can train.

The core model dispatches up to three slots per cycle (two LQ, one SQ) in
program order and respects ``s_disp_ready``. It places checkpoint markers at
random slots, and at slot 0 when its own count of the open checkpoint reaches
the limit, and it never holds more than 16 live checkpoints. Loads are issued on
the port of their LQ parity once their prediction is in, in random order and
after random delays. Store address and store data are issued independently.
A REPLAY result puts the load to sleep until its wake condition holds, and a
rollback wakes every sleeping load.

Wrong paths start at a mispredicted branch. The core opens a checkpoint at the
branch, dispatches junk operations, keeps the horizon behind the branch, and
rolls back to that checkpoint 10 to 60 cycles later. Random rollbacks go to any
live checkpoint on the correct path, sometimes twice in two cycles. A rollback
request from the unit is answered in the next cycle with a rollback to the
checkpoint it names. The horizon follows the dispatched correct path with a
random lag, and the oldest checkpoint is retired once ``lq_commit`` and
``ssn_verify`` reach the next mark. After a rollback the core dispatches again
from the mark and expects the unit to flag as silent exactly the operations
behind the commit point.

Reference model
---------------

The reference model keeps, for every byte that the test touches, its memory
versions with the cycle at which each became visible and the committed own
stores in program order with the cycle at which each completed.

=============================== ==================================================================
Event                           Source
=============================== ==================================================================
own store committed             ``ssn_verify`` reaches its SSN
own store completed             ``ssn_complete`` passes its SSN, the cycle is recorded
other-agent write               write report of the shared memory, with the L2 cycle
unit writeback or snoop data    write report, checked against the model (see below)
=============================== ==================================================================

A committed load at program position ``p`` can read, at instant ``t``, the
youngest own store older than ``p`` that had not completed at ``t``, byte by
byte, or else the memory version visible at ``t``. The scoreboard takes committed
loads in commit order and looks for the earliest instant between the instant
chosen for the previous load and the cycle in which ``lq_commit`` passed the load
at which this rule gives the value the core holds. If there is none the test
fails and prints the values that the model allows at both ends of the window.

The value the core holds is the last DATA result. A load named by a MISMATCH
rollback request takes the value that the replay port delivers for it after the
rollback instead. A committed load waits 16 cycles for such a request before its
value is checked.

Checks
------

================================================ ==================================================
Check                                            Where
================================================ ==================================================
committed load values against the ordering rule  scoreboard
replay port gives exactly the committed value,   core model
in dispatch order
LQ pointers, SSNs, ``ssn_older`` and checkpoint  core model, from its own count
ids of every accepted group
``s_disp_silent`` of every slot                  core model
same LQ pointer and SSN for a replayed operation core model
``s_disp_ckpt_full`` against the open checkpoint core model
prediction two cycles after dispatch, and a hit  core model
only for ``ssn_complete < p <= ssn_older``
one result per issue, 4 cycles later (5 split)   core model
no result for an operation squashed by the       core model
rollback of the same cycle
no wake condition that a broadcast had already   core model
satisfied before the result cycle
rollback request held until the core rolls back  core model
to its checkpoint or an older one
stores commit once, in program order, never from core model and reference model
a wrong path, and no wrong-path load commits
commit outputs move forward only, and            core model and ``bsk_lsu_ports_sva``
``ssn_complete`` stays behind ``ssn_verify``
writeback and snoop data equal the model memory  reference model
final memory image equals the model              ``tb_top`` after reading every line back
counters never move back, ``cnt_load`` and       core model and ``tb_top``
``cnt_stor`` equal the committed counts
payload stable while ``valid`` is high and       ``bsk_lsu_ports_sva``
``ready`` low, no transfer in reset
================================================ ==================================================

At the end of a test the core model waits until every operation has committed
and every store has completed. The L2 model then reads back every line that the
test touched as an other agent, so that dirty lines come out of the L1, and the
memory image is compared with the model byte by byte.

Readings of the specification
-----------------------------

Where the interface specification leaves a point open, the testbench takes the
reading below.

- The memory-ordering window starts at the instant chosen for the previous
  committed load. A load can therefore return an old value as long as no earlier
  load has seen a newer one. The own stores of the unit are tracked exactly.
- A squashed load that the core was holding on an issue port is withdrawn in the
  cycle after the rollback. The stability assertions of the issue ports skip the
  cycle of a rollback and the cycle after it.
- A result in the cycle of a rollback is allowed for a load that ``lq_commit``
  already passes in that cycle.
- Replay values still owed for dispatches that a later rollback discarded may
  arrive or not. Each is matched by its LQ index and must carry the committed
  value.
- Core rule 3 is read as "never issues again". Operations behind the commit
  point are dispatched again after a rollback and are silent.
- ``s_disp_silent`` may use the commit point of the same cycle or of the cycle
  before.
- The reset assertion on outputs applies from the second cycle of a reset that
  follows traffic. The state before the first reset is unknown.
- An MSHR freed by a fill can be taken again by the load that is in the pipe, so
  a FILL or TLB wake counts as already satisfied only by a broadcast from the
  third cycle of the access on. A STORE wake is checked against every broadcast
  of that store.
- A rollback request counts as answered by a rollback to its checkpoint or an
  older one, also in the cycle in which the request first appears.
- Checkpoint ids continue in ring order from the checkpoint a rollback goes to.

Tests
-----

=========================== ========================================================================
Test                        Program and conditions
=========================== ========================================================================
``top_smoke``               48 operations on 4 lines, aligned, one checkpoint, no rollback
``top_random``              3,000 operations, misaligned, line and page crossing, wrong paths,
                            random rollbacks, other agents writing
``top_alias``               4,000 operations on 3 hot lines with misses and snoops, re-execution
                            rate
``top_stream``              two unit-stride doubleword load streams and one store stream in the
                            L1, random relative alignment, throughput
``top_stream_random``       the same with random doublewords of a 16 KiB region, throughput
``top_load_to_use``         aligned loads of one line, issue to result of the hits
``top_reset_mid``           reset after a third of the loads, traffic in the first cycle after it
``top_backpressure``        L2 request, writeback, snoop and walker channels mostly stalled,
                            issue ports held back by the core model
``top_fwd_hole``            stores issued 40 cycles late with younger loads to the same bytes
                            in one checkpoint
``top_cross_store``         line- and page-crossing stores whose second line is not in the L1,
                            followed by loads of the second line
``top_replay_rollback``     a rollback during silent replay of earlier rollbacks
``top_double_rollback``     every random rollback followed by a second one in the next cycle
``top_ssn_wrap``            store-heavy program with 10-bit SSNs (``+define+BSK_SSN_W=10``)
=========================== ========================================================================

Measurements
------------

Figures are printed as ``MEASURE:`` lines with PASS or MISS against the target. A
miss does not fail the test.

====================== ======================= ======================================
Line                   Test                    Target
====================== ======================= ======================================
``throughput_stream``  ``top_stream``          2 loads and 1 store per cycle
``throughput_random``  ``top_stream_random``   reported beside the stream figure
``load_to_use_cycles`` ``top_load_to_use``     4 cycles
``reexec_rate``        ``top_alias``           under 3% of committed loads
====================== ======================= ======================================

Throughput is counted from commits between 40% and 90% of the committed loads,
after the warm-up misses. The re-execution rate is ``cnt_rexe``, read through
the CSR port, over the loads the core model saw commit.

Test plan
---------

======================================= =========================================== =================================
Feature                                 Tests                                       Cover points
======================================= =========================================== =================================
dispatch, LQ pointers, SSNs, markers    all                                         ``c_disp_stall``,
                                                                                    ``c_disp_full_group``
checkpoint limit and ``ckpt_full``      ``top_random``, ``top_ssn_wrap``            (core model count)
prediction and indexed forwarding       ``top_fwd_hole``, ``top_alias``             ``c_ldr_wake`` (STORE)
load pipes, split accesses              ``top_random``, ``top_cross_store``         ``c_ldr_status``
replay and wake conditions              ``top_random``, ``top_alias``               ``c_ldr_wake``,
                                                                                    ``c_wake_two_stores``,
                                                                                    ``c_fill_wake``
store address and data ports            all                                         ``c_sta_std_same_ssn``,
                                                                                    ``c_sta_stall``, ``c_std_stall``
SSBF verification and re-execution      ``top_alias``, ``top_fwd_hole``             ``c_rbq_kind`` (MISMATCH)
decoupled completion, store drain       ``top_random``, ``top_cross_store``         (reference model)
silent replay                           ``top_random``, ``top_replay_rollback``     ``c_replay_two``,
                                                                                    ``c_rollback_in_replay``
rollback, wrong paths                   ``top_random``, ``top_double_rollback``     ``c_rollback``,
                                                                                    ``c_rollback_twice``
SSN wrap and SSBF reset                 ``top_ssn_wrap``                            ``c_ssn_wrap``
L1, MSHRs, snoops, other agents         ``top_random``, ``top_alias``,              (L2 model checks)
                                        ``top_backpressure``
reset in mid traffic                    ``top_reset_mid``                           ``a_reset_outputs``
counters and CSR reads                  all but the stream tests                    ``c_csr_error``
======================================= =========================================== =================================

Cover points are collected with ``--coverage-user``. They are not read by the
tests themselves.

Not covered yet
---------------

The core model issues only LOAD and STORE operations in Bare translation at
machine mode. LR, SC, AMO, FENCE, SFENCE.VMA, uncached I/O, translation with the
walker, PMP, faults and their FAULT and REFETCH rollbacks, CSR writes and mode
changes (with SPLIT rollbacks under DSC off) are not driven by these tests. A
FAULT rollback request fails a test. Spike traces are not replayed yet.
