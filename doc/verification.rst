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
``dv/tb/ref/bsk_vm_pkg.sv``        translation contexts, test page tables and PMP regions,
                                   expected translation and fault of an access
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
every 64 operations so that the forwarding predictor can train. Some tests add
FENCE operations with random predecessor and successor sets, aligned stores to
the device page at ``0x0100_0000`` in the I/O range, or accesses to lines that
the L2 answers with Error. Uncached loads, LR, SC, AMO and SFENCE.VMA are not
generated, because the unit that performs them is not built yet.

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

Translation tests run the program under a list of contexts (privilege, ``satp``,
MPRV, MPP, SUM, MXR and the PMP registers), and the program switches context now
and then. The core follows core rule 4. It places a checkpoint right before the
first operation of the new context and keeps the horizon in front of it. Once
``lq_commit`` and ``ssn_verify`` reach that checkpoint's mark, it drives the new
context and rolls back to the checkpoint in the same cycle, so that the younger
operations, which may have translated under the old context, are dispatched
again.

The pages are the same in the two roots (ASID 1 and 2) except where the table
says otherwise. Flags are the PTE bits, and every valid page has V set.

======================== ================== ============== ===========================
VA                       PA                 Flags          Purpose
======================== ================== ============== ===========================
``0x1000_0000``          ``0x8001_0000``    D A W R        supervisor page
``0x1000_1000``          ``0x8001_1000``    D A U W R      user page
``0x1000_2000``          ``0x8001_2000``    D A U W R      second page of a crossing
``0x1000_3000``          ``0x8000_3000``    D A U W R      PMP region edges
``0x1000_4000``          ``0x8001_4000``    A U R          stores fault
``0x1000_5000``          ``0x8001_5000``    D U W R        A clear
``0x1000_6000``          ``0x8001_6000``    A U W R        D clear
``0x1000_7000``          none                              walker page fault
``0x1000_8000``          ``0x8001_8000``    D A U X        loads fault unless MXR
``0x1000_9000``          ``0x8001_9000``    D A U W R      leaf PTE read faults
``0x1000_A000``          ``0x8001_A000``    D A G U W R    global page
``0x1000_B000``          ``0x8001_B000``,   D A U W R      other target per ASID
                         ``0x8001_C000``
``0x1000_C000``          ``0x2_0000_0000``  D A U W R      outside every PMP region
``0x1000_F000``          ``0x0100_0000``    D A U W R      device page, stores only
``0x0060_0000``          ``0x8060_0000``    D A U W R      2 MiB page
``0x1_0000_0000``        ``0x1_0000_0000``  D A U W R      1 GiB page
``0x1_4000_0000``        ``0x1_4000_1000``  D A U W R      misaligned 1 GiB leaf
``0x80_0000_0000``       ``0x0``            D A U W R      512 GiB leaf (Sv48 only)
======================== ================== ============== ===========================

The S and U contexts program the same PMP entries. Entry 0 is a 64-byte NAPOT
region at ``0x8000_3000`` with R only, entry 1 a NA4 region at ``0x8000_3048``
with no permission, entry 3 a TOR region from ``0x8000_3100`` to
``0x8000_3180`` with X only, and entry 15 a TOR region from 0 up to
``0x2_0000_0000`` with R, W and X. An S or U access above that range matches no
entry and faults. The contexts are S and U with ASID 1, S with
SUM and ASID 2, U with MXR and ASID 2, M with MPRV and MPP S on ASID 1, and S
with SUM and MXR on ASID 2. The generator draws each access until its expected
outcome matches the fault rate of the test.

A FAULT rollback request is answered in the next cycle with a rollback to
``m_rbq_ckpt``. In the translation and error tests the core sends no rollback of
its own in a cycle in which a request is visible. The core then treats the faulting operation as a trap. It
dispatches again up to the operation, drops the operation and the rest of the
program after it, and continues with newly generated operations in the same
context. No trap handler is modelled.

The CSR port carries the counter reads of every test and the accesses of the
register test. A write is followed by a checkpoint marker with no slot (core
rule 2).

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

Every operation carries the physical address of each of its bytes and its
expected fault, both computed when the operation is generated. For a context
with translation, ``bsk_vm_pkg`` splits the access at the 8-byte boundary,
walks the page tables in the shared memory for each part and checks the leaf
(U against the privilege, SUM, R or MXR with X for loads, W for stores, A, and D
for stores), then PMP and the PMA table. The first part that fails gives the
cause. A device access that is not naturally aligned faults as misaligned, and
a load of a line in the L2's error range faults as an access fault. The
scoreboard and the byte histories use the physical addresses.

A committed store to the L2's error range is expected to be dropped. It
completes without a memory version. Device stores are also kept in program
order, and every WriteNoSnoop that the L2 performs must be the next one.

The L1 may hold the bytes of a committed store before ``ssn_complete`` passes
it (the first half of a line-crossing store, or a drain entry written before
the completion report). When a Writeback, SnoopData or WriteNoSnoop carries
such bytes, they become a memory version at that cycle, so that a later write
of another agent is ordered after them. The store adds no second version when
it completes.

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
FAULT result and FAULT request carry the cause   core model, from ``bsk_vm_pkg``
and tval that the model expects, a FAULT
request names the oldest uncommitted operation
no DATA result, and no commit, for an access     core model
that the model expects to fault
loads behind a FENCE with W or O before and R    core model
after commit only once ``ssn_complete`` reaches
its ``ssn_older`` and the older device writes
are performed
device writes arrive in program order            reference model
a dropped store sets ``BUS_ERROR`` and           ``tb_top``
``m_err_irq``, and a write of 1 clears both
CSR reset values, writes, error on unknown       ``tb_top`` (``top_csr_regs``)
addresses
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
- The tval of a split access whose second part faults may be the address of the
  access or the address of the second part.
- The SSN part of a FAULT request for a store may be its ``ssn_older`` or its
  own SSN.
- A committed FENCE may count in ``cnt_load`` or not.
- The walker walks with ``satp`` as it stood in the first cycle of the request,
  because a walk of a squashed access can wait for ``m_walk_ready`` across a
  context switch.
- PMP follows the privileged architecture: the lowest-numbered entry that
  matches any byte of a part decides, and it must match every byte of the part.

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
``top_stream_store``        6,000 doubleword stores to random doublewords of the 16 KiB region,
                            drain throughput
``top_miss_stream``         480 loads that each open a new line, few enough to fill the L1
                            without an eviction, every fourth operation a store to one far line,
                            L2 latency of 20 to 24 cycles, fill throughput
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
``top_vm_sv39``             2,000 operations in S and U mode under Sv39 with two ASIDs, context
                            switches, faulting pages, page crossing, PMP regions, other agents
``top_vm_sv48``             the same under Sv48, with a 512 GiB leaf
``top_vm_faults``           1,200 operations, one in eight to a faulting page or PMP region, more
                            page crossing and switches, walker often not ready
``top_fence``               FENCE operations with random sets and aligned device stores among
                            the loads and stores
``top_csr_regs``            reset values, counter writes, unknown addresses, ``BUS_ERROR`` write
                            of 1 while clear, mode write and ``status`` after it
``top_mshr_full``           48 independent missing loads with a 300-cycle L2
``top_wbb_full``            12 dirty lines of one set evicted by loads of 12 more, slow
                            WritebackAck, other agents reading and writing the dirty lines
``top_drain_race``          stores and misaligned loads on one line that other agents write
``top_replay_snoop``        old checkpoints kept live, frequent rollbacks behind completed stores,
                            other agents writing the two hot lines
``top_bus_error``           loads and stores to lines that the L2 answers with Error
``top_reset_busy``          reset while most MSHRs wait for a 300-cycle L2, traffic in the first
                            cycle after it
``top_s1_cross``            second review case S1 in six rounds, described below
=========================== ========================================================================

``top_s1_cross`` first owns six lines and reads a flag line. Each round then
issues a store that crosses from one of those lines into a line that the L2
answers after 300 cycles, and a load that reads the store's bytes in the first
line. Once the store has committed, the other agent writes those bytes and then
the flag, and only then may the core issue a second load of the flag, which
lies between the store and the first load. The first load must return the other
agent's bytes.

Measurements
------------

Figures are printed as ``MEASURE:`` lines with PASS or MISS against the target. A
miss does not fail the test.

====================== ======================= ======================================
Line                   Test                    Target
====================== ======================= ======================================
``throughput_stream``  ``top_stream``          2 loads and 1 store per cycle
``throughput_random``  ``top_stream_random``   2 loads and 1 store per cycle
``throughput_store``   ``top_stream_store``    1 store per cycle
``miss_stream``        ``top_miss_stream``     1 line per 2 response beats (0.5 per
                                               cycle)
``load_to_use_cycles`` ``top_load_to_use``     4 cycles
``reexec_rate``        ``top_alias``           under 3% of committed loads
====================== ======================= ======================================

Throughput is counted from commits between 40% and 90% of the committed loads
(of the committed stores in a program without loads), after the warm-up misses.
The stream tests also print, for that window, the loads that lost their data
bank to the drain, the L1 misses and the load replays by wake condition. The re-execution rate is ``cnt_rexe`` over ``cnt_load``,
both read through the CSR port.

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
CSR map, error, ``BUS_ERROR``           ``top_csr_regs``, ``top_bus_error``          ``c_csr_error``
Sv39 and Sv48, every page size, ASIDs,  ``top_vm_sv39``, ``top_vm_sv48``            ``c_ldr_wake`` (TLB), context
global pages, walker                                                                switches (``tb_top`` covers)
page, access and misaligned faults,     ``top_vm_faults``, ``top_vm_sv39``          ``c_ldr_status`` (FAULT),
FAULT request and trap                                                              ``c_rbq_kind`` (FAULT), traps
PMP at region edges, PMA                ``top_vm_faults``                           traps with cause 5 and 7
FENCE and device stores, fence o,r      ``top_fence``                               held loads, device writes
all MSHRs busy                          ``top_mshr_full``                           ``c_ldr_wake`` (MSHR)
writeback buffer full with snoops       ``top_wbb_full``                            most open writebacks,
                                                                                    snoops with the buffer full
drain entry against fills and snoops    ``top_drain_race``                          own bytes shown early
rollback behind completed stores with   ``top_replay_snoop``                        rollbacks behind completed
snoops during replay                                                                stores, snoops during replay
error on a read and on an ownership     ``top_bus_error``                           traps, dropped stores
request
reset with MSHRs busy                   ``top_reset_busy``                          ``a_reset_outputs``
second review S1                        ``top_s1_cross``                            own bytes shown early
======================================= =========================================== =================================

``tb_top`` prints the cover counts of the directed tests in ``[tb] covers:``
lines. A translation test fails when it traps nowhere or switches context fewer
than twice, and each directed test fails when its own count stays at zero
(most open writebacks below 4 for ``top_wbb_full``).

Cover points are collected with ``--coverage-user``. They are not read by the
tests themselves.

Not covered yet
---------------

LR, SC, AMO, SFENCE.VMA and uncached loads are not driven, because the atomics
and ordering unit is not built. Mode changes under traffic, with their SPLIT
rollbacks under DSC off, are not driven either. Spike traces are not replayed
yet.

These cases wait for the atomics and ordering unit, and each becomes a directed
test when it lands:

=========================================== ==============================================
Case                                        Test to add
=========================================== ==============================================
second review S3: an interrupt between a    uncached device load taking 300 cycles, the
performed operation and its commit, and an  core rolling back before it and again after
error result on a performed operation       it; an error result followed by a rollback
second review S5: a walk outstanding across page remapped by a store, SFENCE.VMA while a
SFENCE.VMA                                  younger load's walk is in flight, refetched
                                            load must use the new page
design review R2: forwarding from an AMO    trained amoadd then load loop; SC failing
or SC                                       after a stolen reservation with a younger load
design review R5: SFENCE.VMA refetch        remap, SFENCE.VMA, early load and store
design review R6: performed operations      uncached load with an error response followed
                                            by a store; rollback while an uncached load,
                                            AMO and SC are outstanding
design review R7: mode change latency       each mode with a full store buffer and with
                                            an outstanding miss, and a polling loop
=========================================== ==============================================
