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
``dv/tb/core/bsk_core_atomic.svh`` atomics, uncached loads and SFENCE.VMA in the generator and
                                   the core model, directed atomics programs
``dv/tb/ref/bsk_vm_pkg.sv``        translation contexts, test page tables and PMP regions,
                                   expected translation and fault of an access
``dv/tb/ref/bsk_ref_pkg.sv``       reference model, memory observer, scoreboard
``dv/tb/core/bsk_mode_pkg.sv``     mode writes of the core model, status polling, change
                                   latency
``dv/tb/ref/bsk_mode_ref_pkg.sv``  checks of the modes in force, event counts, counter reads
``dv/tb/ref/bsk_atomic_ref.svh``   AMO results and the LR/SC reservation rule
``dv/assert/bsk_lsu_ports_sva.sv`` bound assertions and cover points on the core-side ports
``dv/tb/core/bsk_spike_trace.svh`` Spike image and trace reader, replay program, Spike checks
``dv/top/tests.txt``               the registered top-level tests, one row each
``dv/tests/cases/spike/``          RV64 programs for Spike, start-up code and linker script
``scripts/spike_trace.sh``         builds one program and records its Spike trace
================================== ===========================================================

The cluster and walker ports are checked by ``bsk_cluster_sva`` and by the L2
model, which are described with the L2 model. Every bound checker under
``dv/assert/`` is compiled into the top-level build.

The core model runs one step per cycle. It drives its inputs at the falling edge
of ``clk``, samples every output shortly after, and takes the transfers that the
next rising edge will make. The program and its timing come from ``$urandom``
on a fixed seed (``+seed=``), and the knobs of a test are drawn once with
``randomize()``. Note that the knob object takes its generator from
``+verilator+seed+<n>`` when it is created, before ``+seed`` is applied, so rows
of one test that differ only in ``+seed`` share one knob draw, and a seed sweep
must change both.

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
``+reset_mid``             a reset in mid-traffic, as in ``top_reset_mid``, on top of any
                           test other than the mode tests
``+reset_one_cycle``       every reset in mid-traffic lasts one cycle, and the one of
                           ``+reset_mid`` waits for a rollback request that the core has
                           not yet answered while a line request is open
``+fault_pct=<n>``         share of translated accesses drawn to fault, in the tests with
                           translation
``+cross_holes``           two neighbouring unmapped pages (``0x1000_D000`` and
                           ``0x1000_E000``) in the test space, so that a page-crossing
                           access can fault at the walk in both pages
``+mode_first=<hex>``      a mode write of this value ahead of the first operation, in
                           the mode tests. A test with its own write there takes the
                           way mask and MSHR cap of the value into that write instead
``+l2_withhold``           the L2 holds back every response while a snoop is shown or
                           unanswered
``+walk_stale``            the walker reads the PTE at the request, and can hold a reply
                           until after a flush or a ``satp`` change
``+pmis_trace``            one line per issue with a prediction hit, with the reason the
                           ``cnt_pmis`` rule counts it or not
``+l2_slow_*``             a range of ``base`` and ``size`` (hex) whose line requests
                           take ``lat`` cycles, plus 100 for each 4 KiB page into it
``+l2_fill_snoop_pct=<n>`` share of line responses that another agent's write of the same
                           line follows, so that its snoop comes right behind the last beat
``+vm_pma_gap``            a page at ``0x1000_D000`` mapped to ``0x4000_0000``, outside
                           every PMA region
``+vm_device_misalign``    every device store 1 to 6 bytes past a doubleword boundary
``+vm_walk_reserved``      a page at ``0x1003_0000`` mapped to ``0x8004_0000``, whose walks
                           the walker answers with the reserved code 3 and the good leaf
``+vm_many_pages``         64 more user pages at ``0x1100_0000``
``+wake_hold=<n>``         the core holds every woken load for ``n`` cycles before it
                           issues it again
``+issue_delay_max=<n>``   each operation is first issued up to ``n`` cycles after its
                           dispatch, in place of the test's own value
``+cross_first``           one in three address draws of two or more bytes crosses out of a
                           page whose walk succeeds, faults or finds no A bit
                           (``0x1000_1000``, ``0x1000_5000``, ``0x1000_7000``,
                           ``0x1000_9000``) into the page above it
``+fault_group=<n>``       ``n`` loads to unmapped pages of their own (from
                           ``0x1002_0000``) in each round of ``top_vm_fault_group*``
``+ckpt_fill=<n>``         in the atomics mix, a burst of 256 aligned cached accesses in
                           machine mode after every ``n`` operations, one store in four,
                           which lengthens the program by 256.
                           While the core dispatches a burst it opens no checkpoint,
                           starts no mispredicted branch and sends no random or replay
                           rollback of its own, so that the open checkpoint reaches its
                           LQ or SQ limit unless a trap, request or mode write cuts it
``+l2_sc_error``           the L2 answers with Error the ReadUnique or CleanUnique of the
                           line of an SC that is performed at the commit point, once per
                           line
``+order_set=<name>``      kind of round of ``order_evict``: ``fill``, ``flush``, ``snoop``,
                           ``fwd`` or ``resv`` (see Eviction ordering below)
``+order_rounds=<n>``      number of rounds of ``order_evict``, at most 13
``+resets=<n>``            resets under cluster traffic (see Crowded sets)
``+<knob>=<n>``            in the crowded-set tests, sets that knob of the mix
                           (``pool_sets``, ``crowd_lines``, ``crowd_pct``, ``pool_lines``,
                           ``hot_pct``, ``rollback_permille``, ``wrong_path_permille``,
                           ``lrsc_pct``, ``amo_pct``)
``+rollback_issue=<n>``    share of rollback cycles in which the core also picks new load,
                           store-address and store-data issues, which the rollback may
                           squash
``+cluster_trace``         one line per transfer on the cluster port and per fill wake
``+sv48``                  Sv48 in place of Sv39, in the tests with translation
``+vm_spread=<n>``         ``n`` more user pages (at most 256) from ``0x1200_0000``, on
                           frames in reverse order from ``0x8200_0000``. Half of the
                           translated draws (``+vm_spread_pct=<n>``) take one of them
``+vm_ctx_more``           six more contexts (ASIDs 3 to 8 in U and S mode over both
                           roots), and at least 25 context switches per 1,000 operations
``+<knob>=<n>``            in the tests with translation, sets ``ctx_switch_permille``,
                           ``cross_page_pct`` or ``rollback_permille`` in place of the
                           test's own value
``+walk_rollback_pct=<n>`` share of the cycles next to a walker reply (the cycle before,
                           the reply cycle and the cycle after) in which the core rolls
                           back to a random live checkpoint
``+tlb_squash_permille``   chance per cycle, in 1,000ths, that the core rolls back over an
                           operation whose translation may be in flight (a load waiting for
                           ``m_wake_tlb`` or up to two cycles after its issue, a store
                           address up to eight cycles after it was taken or while it is
                           refused). ``+tlb_squash_cross`` picks page-crossing ones only
``+keep_std_rollback=<n>`` share of cycles in which the core rolls back to a live checkpoint
                           whose first store has its data ready but not yet sent. With
                           ``+keep_std`` that data then goes out in the cycle after the
                           rollback. A store dispatched again after such a rollback is not
                           chosen before its own data is sent
``+walk_hold_pct=<n>``     share of walks whose reply the walker holds for a random time of
                           up to ``+walk_hold_max`` cycles, or until a flush or a
                           ``satp`` change
``+stall_limit=<n>``       the test fails when the oldest uncommitted operation stays the
                           oldest for ``n`` cycles. It prints what the core model waits for
                           and whether the core model or the unit holds the operation
``+commit_limit=<n>``      cycles without a commit before the watchdog stops the run (20,000)
``+way_en=<hex>``          ``WAY_EN`` written before the first operation. Dispatch is held until
                           the flush of the other ways has finished
``+watch_prog=<n>``        the load at this program index is watched, and its wait is printed
``+set_lines=<n>``         lines of the one set that ``starve_set`` loads from (64)
``+store_gap=<n>``         ``starve_wbb`` stores to a new line every ``n`` operations (8)
``+l2_chase_wait=<n>``     the L2 model holds the fill of the oldest load that has no value for up
                           to ``n`` cycles past its latency, until a request for another line of
                           the same set waits, and sends that line right behind it
``+rollback_young``        random rollbacks go only to checkpoints younger than the oldest live one
``+l2_*``, ``+walk_*``     other knobs of the L2 and walker models
========================== ============================================================

A test prints its progress every 1,000 cycles, then ``TEST PASSED`` and calls
``$finish``. Any failed check prints ``ERROR:`` with the operation and calls
``$fatal``. The watchdog calls ``$fatal`` at the cycle limit (200,000 by default),
after 20,000 cycles without a commit (``+commit_limit``), and when the oldest snoop has gone 5,000
cycles without an answer. A hang therefore ends in the watchdog with a message,
never in the time-out of the test script.

Core model
----------

The program is a list of loads and stores of 1, 2, 4 and 8 bytes in a cacheable
region at ``0x8000_0000``. Addresses come from a small pool of hot lines and
crowd into a few granules of each line, so stores and loads alias heavily. A
share of accesses is misaligned, and some cross a line or a page. PCs repeat
every 64 operations so that the forwarding predictor can train. Some tests add
FENCE operations with random predecessor and successor sets, aligned stores to
the device page at ``0x0100_0000`` in the I/O range, or accesses to lines that
the L2 answers with Error. The atomics tests add AMOs, LR/SC pairs and loops,
uncached loads and SFENCE.VMA, which are described in their own section below.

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
``ssn_verify`` reach the next mark, unless a rollback request is visible. After a rollback the core dispatches again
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
cause, and the tval is the virtual address of the first byte of that part. A
split part that translates to I/O makes the whole access fault as misaligned
before its own PMP and PMA checks, and that fault carries the access's own
address. Any other device access that is not naturally aligned also faults as
misaligned, and a load of a line in the L2's error range faults as an access
fault. The tval of a FAULT result and of a FAULT request must equal the
model's exactly. The scoreboard and the byte histories use the physical
addresses.

A committed store to the L2's error range is expected to be dropped. It
completes without a memory version. Device stores are also kept in program
order, and every WriteNoSnoop that the L2 performs must be the next one.

A reset in mid-traffic empties the store buffer and makes the L2 drop every
transaction of the unit, and the program goes on after it with new operations.
The reference model therefore keeps only the device writes that the L2 has
performed before the reset, and drops the rest, committed or not. It also drops
the bytes of performed AMOs and SCs still waiting for their results, because
the reset takes those results away. A FENCE after
the reset needs those kept writes plus the device stores that lie ahead of it
in the program since the reset. The count is taken when the FENCE gets its
place in the program, because an operation requeued after a trap was drawn
earlier.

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

Atomics, uncached loads and SFENCE.VMA
--------------------------------------

The generator draws AMOs of every function in W and D form, LR/SC pairs, device
loads of every size from the page at ``0x0100_0000``, and SFENCE.VMA with random
flags. Atomics use aligned addresses in the hot lines, so that other agents
write the reserved lines. The acquire and release flags are drawn at random and
sent in ``s_disp_aux`` bits 5 and 4. ``top_atomic_random`` also draws atomics
that fault: misaligned LR, SC and AMO in the hot lines, AMO and SC to a 4 KiB
region at ``0x8006_0000`` that a locked PMP entry of the machine context makes
read-only, and LR, SC and AMO to the device page. It runs with
``quiet_on_request``, and the core model handles each fault as a trap. Half of
the LR/SC pairs are loops. A loop SC
holds the horizon until its result arrives, and a failed SC sends the core back
to the checkpoint that it opens right after the SC. The program then runs the
LR and SC again before the rest of the program. The core also opens a
checkpoint right after every SFENCE.VMA (core rule 2) and answers a REFETCH
request with a rollback to the checkpoint it names.

The program of ``top_atomic_random`` runs in machine mode and now and then
switches, under core rule 4, to a translated phase of 8 to 32 operations in a
context that reaches the user pages of the translation tests (Sv39, or Sv48
with ``+atomic_sv48``). In such a phase the atomics use the user pages at
``0x1000_1000`` and ``0x1000_2000``, and device accesses use the device page at
``0x1000_F000``. The read-only pick then sends AMO and SC to the page at
``0x1000_4000``, whose PTE has R without W, or one time in four to the page at
``0x1000_6000``, whose PTE has D clear. An LR drawn for that pick reads its
page and is followed by an SC to the same address, which faults whether or not
the LR's reservation still holds. During a phase, two in three of the faulting atomics take
the read-only pick. The test fails unless some AMO or SC to the page without W
trapped with a store/AMO page fault. ``top_atomic_random_sv48`` runs the same
mix under Sv48.

An AMO, SC or LR is issued on the load port of its LQ parity with its address in
``s_ld_base`` and a zero immediate. The AMO or SC operand goes to the store-data
port. SFENCE.VMA carries rs1 in ``s_ld_base`` and rs2 in ``s_ld_asid``. These
operations take no prediction. The core expects a DEFER result for an AMO, SC,
SFENCE.VMA and uncached load, and a later DATA or FAULT on the same port.

In ``top_sc_error`` the L2 answers with Error only the ownership request of the
line of an SC that is performed at the commit point. When it does, the testbench
expects that SC to trap with a store/AMO access fault (7) whose tval is the SC's
address, with nothing written, as the interface specification gives for a bus
error on the CleanUnique or ReadUnique of an SC. The reference model notes the
FAULT request as a clear of the reservation, so a later SC of the line without a
new LR fails the test if it succeeds. The test fails unless every round's SC
was answered with Error and trapped, and the six SCs behind them failed.

In ``top_vm_fault_group3`` and ``top_vm_fault_group6`` every load of a group
faults at the walk on a page of its own. A trap drops the loads behind it, and
they come back in order, so each load must in turn trap with the page fault
that ``bsk_vm_pkg`` gives it. The test fails unless every load of every group
trapped. The first issues are spread over 40 cycles, so that a load can issue
and walk while the others are held, because loads woken by one walk and held
alike would issue again together. The interface specification sets no limit on
how late the core issues a woken load.

The core follows ``m_cmt_performed``. An operation that a rollback squashes after
it was performed is kept aside. Its value may then arrive on the load-result
port or on the replay port of its silent copy, and both must agree. The core
treats its commit as if no rollback had happened.

The reference model adds these rules:

======================================= ==========================================================
Operation                               Expected behaviour
======================================= ==========================================================
AMO                                     returns the old value (sign-extended for W) and writes the
                                        function of the old value and the operand (low 32 bits for
                                        W). The old value is checked like a load. When the write
                                        becomes memory, memory must still hold the old value. An
                                        Error on its line gives a FAULT with cause 7 and no write.
LR                                      checked like a load. Its commit sets the reservation on its
                                        64-byte line.
SC                                      returns 0 or 1. A success needs a reservation on the same
                                        line, no FAULT request or bus error after the LR's commit
                                        and before the SC is performed, and no
                                        other-agent write to that line between the LR's read and
                                        the cycle the SC's bytes became memory. The LR is taken to
                                        read at the last instant up to its commit at which its
                                        committed value holds, so a write to its bytes that the
                                        value does not show takes the reservation even before the
                                        commit. Every SC clears the
                                        reservation. A failed SC completes its SSN and writes no
                                        byte. Evictions also clear the reservation unseen, so only
                                        successes are checked.
faulting LR, SC or AMO                  a FAULT result and a FAULT request with tval the address.
                                        A misaligned one has cause 4 (LR) or 6 (SC, AMO) before
                                        any other check, one in
                                        the device page cause 5 (LR) or 7, an AMO or SC in the
                                        read-only region cause 7, and an AMO or SC in a page
                                        without W or with D clear cause 15. It is never performed
uncached load                           checked like a load against device memory. Exactly one
                                        ReadNoSnoop, sent while ``lq_commit`` sits at the load, with
                                        its address and size.
SFENCE.VMA                              result 0, then a REFETCH request to the checkpoint whose mark
                                        follows it. Younger accesses must use the new translation.
======================================= ==========================================================

The L1 can show the bytes of an AMO or SC in a SnoopData or Writeback before its
result reaches the core. The reference model holds such a write until the result
is known, and the write must then carry the new bytes. It becomes a memory
version at the cycle it was seen, ahead of any later other-agent write. When a
rollback has passed a performed AMO or SC, its value can reach the replay port
after its SSN has committed and completed. The model then enters its bytes at
the completion cycle.

Interrupts are modelled as rollbacks. They are never sent while
``m_cmt_performed`` is high (core rule 5). In ``top_uc_irq`` one interrupt comes
when a device load sits at ``lq_commit`` with its DEFER result but is not yet
performed, and another in the cycle after ``lq_commit`` has passed a performed
device load. Each goes to the youngest checkpoint at or before the load.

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
AMO old value, AMO written value and atomicity   reference model and scoreboard
SC success only when the reservation allows it,  reservation model
and a failed SC writes nothing
DEFER only for operations performed at commit,   core model
and a final result for each
performed only at ``lq_commit`` with every older core model
store complete, and seen performed before commit
exactly one ReadNoSnoop per uncached load, only  core model and ``tb_top``
at the commit point
no store younger than a performed operation      core model
commits before it
REFETCH names the checkpoint and position right  core model
after SFENCE.VMA
LR with rl commits only once ``ssn_complete``    core model
has reached its ``ssn_older``
``ssn_complete`` reaches an AMO or SC when       core model
``ssn_verify`` does
``cnt_load`` counts every LQ operation that      ``tb_top``
``lq_commit`` passes (atomics tests)
a snoop of a reserved line is answered in time   ``tb_top`` (``top_sc_stolen``,
                                                 ``top_snoop_hold``)
every snoop answered within 160 cycles, on a     ``tb_top`` (``top_snoop_hold``) and
drain lock and at the end of the reservation     ``bsk_l1d_sva`` in every test
hold
LR/SC loop succeeds within 8 attempts            core model
no eviction without an SSBF row write while a    ``bsk_l1_marks_sva`` in every test
live LQ entry has taken a value from an L1 read
of the line (a DATA write of the entry or a
MATCH or MISMATCH answer for that read) and no
row write for the line has come in the cycle of
that read or after it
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
- A squashed load or store-address issue that the core was holding on its port
  is withdrawn in the cycle after the rollback. With ``+keep_squashed`` it is
  kept with its payload until the unit takes it instead. The stability
  assertions of the issue ports skip the cycle of a rollback and the cycle after
  it.
- A store-data issue is taken in its own cycle, but the core can still send the
  data of a squashed store in the cycle after the rollback, because it chose
  that issue before the rollback was known. With ``+keep_std`` the testbench
  sends such an issue only for a store whose data was not yet sent, since each
  store sends its data once.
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
- ``s_disp_ready`` may be low in the cycle of a rollback, in which the core does
  not dispatch. The core therefore sends no rollback in the first cycle after a
  reset, so that this cycle carries a dispatch group.
- Checkpoint ids continue in ring order from the checkpoint a rollback goes to.
- The SSN part of a FAULT request for a store may be its ``ssn_older`` or its
  own SSN.
- A committed FENCE may count in ``cnt_load`` or not.
- The walker walks with ``satp`` as it stood in the first cycle of the request,
  because a walk of a squashed access can wait for ``m_walk_ready`` across a
  context switch.
- PMP follows the privileged architecture: the lowest-numbered entry that
  matches any byte of a part decides, and it must match every byte of the part.
- The acquire and release flags of atomics change no result.
- A snoop of a reserved line is answered at most 80 cycles after it is
  accepted, which is the specification's 64 cycles plus 16 for the lookup and
  the writeback channel.
- A FAULT request or a bus error is taken to clear the reservation only when it
  comes at least one cycle after the LR's commit is seen and two cycles before
  ``m_cmt_performed`` is seen for the SC.
- A ReadNoSnoop carries the physical address of the first byte and the size of
  the load.
- A misaligned LR, SC or AMO is not performed, so it is not a split access, and
  its FAULT result comes four cycles after the issue even when it crosses an
  8-byte boundary.
- A pipe that takes the second part of a split access in a cycle takes no
  re-execution in that cycle, and a re-execution of a split load may take two
  cycles of ``s_ld_ready`` low.

Modes and counters
------------------

The mode tests add a mode agent to the core model and a mode checker beside
the scoreboard. The agent places each mode write at a point of the program and
follows core rules 1 to 3. It opens a checkpoint at slot 0 right before the
point and keeps the horizon behind the point until the write is accepted.
Dispatch and issue of younger operations go on. The write is sent when
``lq_commit`` and ``ssn_verify`` equal that checkpoint's mark and no rollback
request is visible. A write that has been accepted is never sent again, also
after a rollback behind it.

Some writes are placed in special ways:

- A polled write holds dispatch at its point until ``status`` shows the change
  done, so the core runs a polling loop with no memory operation.
- A replay write first makes the core roll back to the oldest live checkpoint
  behind it. The write is then sent while the core dispatches the silent
  operations before it again.
- A write right behind another is queued on the CSR port as soon as the first is
  accepted, at the same program point. It must be accepted exactly when the
  first change completes, at most two cycles after it is presented, and its
  acceptance counts as the completion of the first.
- A quiet write holds dispatch until ``FLUSH_BUSY`` has fallen and the stores
  before it have completed, and 300 more cycles after each. The Writebacks of
  the flush, and of the evictions that the pending drains cause, can then be
  counted alone.
- A write under the walk is queued at the same program point as a way disable,
  once that change is complete and while ``FLUSH_BUSY`` is still set. The
  horizon stays behind the point until it is accepted, so it also arrives under
  core rules 1 and 2. Because ``CHANGE_BUSY`` is clear, it must be accepted in
  the cycle it is presented.

From the cycle after the write arrives, the agent reads ``status`` every cycle.
A read accepted before the third cycle after the arrival must show
``CHANGE_BUSY`` set, and a read accepted from then on must show the new mode with
``CHANGE_BUSY`` clear. The latency of a change is the cycle of the first read
that shows it done minus the arrival cycle, so it is never below the true
latency. The store-buffer drain time at arrival is the number of cycles from the
arrival until ``ssn_complete`` reaches the ``ssn_verify`` of the arrival cycle.
Each change must complete within that drain time plus 64 cycles, and the test
prints the raw latency beside the bound. After each change the agent reads
``mode`` back.

Random mode values also carry the values that the specification stores
differently (an empty ``WAY_EN``, an ``MSHR_CAP`` of 0 or above 32) and ones in
the bits that read 0. The expected ``status`` and ``mode`` follow the stored
values.

The checker takes a mode as in force for the work of every cycle after the
cycle in which its write was accepted. SSBD applies to a load whose S3 cycles
(two and, for a split access, three cycles after the issue) both lie under it.
Prediction off applies to every group accepted in the cycle of the write or
later.

================================================ ==================================================
Check                                            Rule
================================================ ==================================================
commit outputs during a change                   ``lq_commit`` and ``ssn_verify`` do not move while
                                                 a status read still shows the change busy
status during and after a change                 busy until exactly 3 cycles after the arrival,
                                                 then the new mode. ``FLUSH_BUSY`` set in the two
                                                 cycles after a write that clears a bit of
                                                 ``WAY_EN``, never after any other write, and it
                                                 falls. Bits 31:22 and 63:35 read 0
``mode`` after a change                          the value written, as stored
write under the walk                             accepted in the cycle it is presented, with
                                                 ``FLUSH_BUSY`` seen set just before
SSBD                                             a DATA result comes with ``ssn_complete`` at or
                                                 past the load's ``ssn_older``, and its value is one
                                                 that an in-order read gives between 2 cycles
                                                 before the issue and the result. A REPLAY result
                                                 while ``ssn_complete`` is older carries wake
                                                 COMPLETE and ``ssn_older``
prediction off                                   no prediction hit
DSC off                                          a store that commits after the write completes
                                                 only after its checkpoint has retired
SPLIT request                                    raised only with DSC off, at the oldest
                                                 uncommitted operation, whose ``ssn_older`` is
                                                 younger than its checkpoint's mark and than the
                                                 last store committed when DSC went off, and it
                                                 names that checkpoint
MSHR cap                                         once the open line requests have fallen to the
                                                 cap after the change, they never exceed it
way disable (``top_way_dirty``)                  at least ``d - k`` lines of each watched set are
                                                 written back by the end of the quiet period (see
                                                 below), and at most ``e`` lines of each set answer
                                                 the final read-back with SnoopData, where ``e`` is
                                                 the number of enabled ways
way enabled again under its walk                 no Writeback of the 32 dirty lines of the
(``top_way_overlap``)                            watched sets, which lie at the end of the walk,
                                                 from the disabling write to the end of the quiet
                                                 period
more ways disabled during a walk                 at least ``d - k`` lines of each watched set
(``top_way_overlap``)                            written back, counted from the first write
SC after a way flush of its reserved line        the SC fails, and the load after it reads the
(``top_way_resv``)                               value that the reference model gives, so the SC
                                                 stored nothing. In a control round the way stays
                                                 enabled and the SC must succeed
SSBD line request (``top_ssbd_miss``)            a line that only one load touches is not
                                                 requested while ``ssn_complete``, sampled one
                                                 cycle after the request, is older than that
                                                 load's ``ssn_older``
SPLIT timing                                     ``m_rbq_valid`` rises at most two cycles after
                                                 the first cycle in which the ports show every
                                                 condition (see below)
every change                                     completes, within its bound
================================================ ==================================================

The reference model takes a line of a watched set as dirty when a store has
completed into it and no message of the line has come on the writeback channel
since. Let ``d`` be the number of such lines at the first write of the window
and ``k`` the number of ways enabled both before that write and after every
write of the window. Each dirty line lies in a way that was enabled, and a kept
way holds at most one line of the set, so at least ``d - k`` of them must leave
as Writebacks. The check used to expect ``8 - e`` lines, which assumes that all
eight ways held a dirty line. That does not hold when only way 0 was enabled
before the write (``top_way_dirty_first``), where a set holds at most one line
and the loads of the round can replace it before the write. The stimulus is
unchanged. The test fails unless some way disable must write back a dirty line,
and ``top_way_dirty_first`` still needs 48 such Writebacks (none at its first
write, 20 and 28 at the next two).

A rule of the specification that is broken in a way that leaves the rest of the
test meaningful (a counter value, ``FLUSH_BUSY`` late by a cycle) is reported
at once, and the test fails after its other checks have run.

The core model answers a SPLIT request as it answers the others. It rolls back
to ``m_rbq_ckpt`` and opens a checkpoint right before the named operation when
it dispatches it again. With DSC off at the end of the program, the core opens
one more checkpoint so that the last one can retire and its stores complete.

The ports show the SPLIT conditions only in part. A re-execution and an
operation performed at the commit point give no sign at the ports, and a FENCE
is not timed either, so the request is timed only for a load at the commit
point whose last result was
REPLAY with wake COMPLETE, or which has no DATA or FAULT result while SSBD is
set. The checker skips every cycle in which a rollback request is open, a
rollback is taken, or a change is busy. The conditions are taken to hold from
the latest of these cycles: DSC off in force, ``m_cmt_lq_ptr`` and
``m_cmt_ssn_verify`` at the load, the REPLAY result, the completion of the last
mode change, the cycle after the last skipped one, and the third cycle after the
first horizon past the load that the core has sent since the last rollback. The
specification raises the request in the next cycle. The test allows one more
cycle, because the ports do not show which cycle the unit takes as the first
one of a waiting load.

An LR with rl that holds its DATA result and waits for ``ssn_complete`` is not
timed at the ports either. The unit test ``verify_wait`` drives
``bsk_verify_wait`` directly. It checks that such an LR (on either consume port,
and after it was first recorded from the dispatch slot without a result), a
FENCE W,R, a re-executed LR and an SC or AMO in the atomics unit are reported as
waits for ``ssn_complete``, that an LR without rl or without a result is
reported as a load wait, and that ``split_now`` follows ``split_req`` there.

The checker used to start the conditions four cycles after any rollback. After
a rollback to a checkpoint younger than the load, the horizon is back at the
commit point, so the unit cannot wait at the load before the core sends a
horizon past it (the DSC off and SPLIT rules of the interface specification).
In ``top_mode_random_split`` that horizon came two cycles after the rollback,
so the conditions hold from the fifth cycle after it, and the request came in
time.

The store buffer itself is not visible. A mode write counts as arriving with a
full store buffer when the stores that have committed but not completed need at
least 8 line entries. The checker keeps those stores in SSN order with their
lines and counts one entry for each run of stores to one line, and a second
entry for a store that crosses a line boundary, because only neighbouring
stores to one line coalesce. This is a lower bound on the entries in use only
if each of those stores has left the store queue. The directed tests make that
likely by sending 20 stores to missing lines, whose drain waits for the L2.
``top_ssbf_resize_replay`` and ``top_way_disable_replay`` fail unless at least
one write arrives during replay with 8 or more such entries.

The write goes out only once every older operation has committed, and a
rollback comes first. In the plain program the 20 stores are followed by 10 to
19 random operations, and the write waits for those to commit as well. With the
pipelined drain lanes the drain kept up with that program. No write of
``top_ssbf_resize_replay`` found more than 5 entries, and in
``top_way_disable_replay_first`` only the last write of the test found 8 or more
during replay. You can get the full buffer in one of two ways:

- ``top_ssbf_resize_replay_slow`` and ``top_ssbf_resize_replay_first`` have the
  L2 answer the lines of the 20 stores after 1,500 cycles or more.
- ``top_ssbf_resize_replay`` and ``top_way_disable_replay_first`` keep the L2
  latencies of 200 to 400 cycles and set ``+replay_burst``. The random
  operations of each round then come before the 20 stores, and a gate holds the
  stores until every older operation has committed and the previous change is
  complete. The stores then issue, commit and are followed by the rollback and
  the write while their ownership requests are still open. In the two tests 17
  of the 20 writes landed 43 to 82 cycles after their gate opened, 19 found all
  20 stores still to drain, and 12 of those landed during replay. Slow answers
  alone did not help ``top_way_disable_replay_first``. With the lines of the 20
  stores answered after 1,500 cycles it found no such write during replay.

``top_way_disable_replay`` and ``top_way_disable_replay_withhold`` run the plain
program and reach the case without help. The check itself is the same for
every variant.

Every counter is read through the CSR port each 900 cycles (250 in
``top_counters``) and at the end of the test, and compared with the test's own
count. A read accepted in cycle ``t`` must return the events of the ports up to
cycle ``t - 1``, where a commit counts in the cycle before the commit output
moves. This holds for the final reads too, so events that come after a final
read are not compared.

Every mode test checks the counters of the table below, so the random programs
of ``top_mode_random``, ``top_way_random`` and ``top_counters`` check each of them
against the test's count. The program of ``top_counters`` also carries
SFENCE.VMA and the faulting atomics of ``top_atomic_random``, so that
``cnt_rref`` and ``cnt_rflt`` have REFETCH and FAULT requests to count. The test
fails unless some cycle carried two REPLAY results, two replay values, two
loads committed and two prediction misses, and unless both kinds of request
were raised. Two L1 misses never meet in one cycle at the ports, because the
request channel takes one request per cycle.

Two counters cannot be predicted exactly from the ports:

- A re-execution that matches its LQ value shows nothing at the ports. What
  the ports do show is that ``s_ld_ready`` of its pipe is low in the cycle the
  pipe takes it. ``cnt_rexe`` is therefore checked between the MISMATCH
  requests and the pipe cycles with ``s_ld_ready`` low, less those in the
  cycle after an accepted split issue, which the second part of the split
  takes. The upper end is loose where the pipes also give cycles to performed
  operations and operand reads.
- The rule of ``cnt_pmis`` decides by the load's result. An issue that a
  rollback squashes before its result is not decided by it, so the count is
  exact up to those issues, and their number is the width of the range.

============== ===================================================================
Counter        Count kept by the test
============== ===================================================================
``cnt_load``   LQ operations passed by ``lq_commit`` (only loads in the mode tests)
``cnt_rply``   load results with REPLAY status
``cnt_rexe``   MISMATCH requests up to ``t - 1`` to pipe cycles with ``s_ld_ready`` low
               outside the cycle after a split issue, up to ``t + 6``, and at
               the end at least ``cnt_mism``
``cnt_mism``   MISMATCH requests, checked at the end only, because a mismatch may
               count a cycle before its request rises
``cnt_slnt``   values on the replay port
``cnt_pmis``   issues of a LOAD or LR with a prediction ``p`` in (``ssn_complete``,
               ``ssn_older``] at the issue and still not complete two cycles later,
               whose store is a STORE in one word, broadcast by the issue cycle,
               with no byte of the load under it, when the load is not split and
               its result is DATA or a REPLAY with wake NOW, FILL or MSHR. Issues
               that a rollback squashes before their result widen the range,
               checked at the end. A store that has committed counts as in the
               SQ until ``ssn_complete`` passes it, also after its checkpoint
               has retired
``cnt_dlay``   issues that meet the conditions of ``cnt_pmis`` up to its result, with
               ``SSBD`` and ``DSC_OFF`` clear two cycles after the issue, whose result is
               a REPLAY with wake COMPLETE on the predicted SSN, or with wake NOW once
               ``ssn_complete`` has reached it three cycles after the issue. The count is
               exact, checked at the end, and ``top_counters`` fails without a delayed
               load
``cnt_splt``   SPLIT requests
``cnt_srst``   writes that change ``SSBF_SIZE`` or ``SSBF_HASH``, from two cycles
               after the arrival, and crossings of ``ssn_verify`` over a multiple of
               2^(SSN-2)
``cnt_miss``   ReadShared, ReadUnique and CleanUnique requests, within 6 cycles of
               the read in the middle of traffic
``cnt_mode``   mode writes, from three cycles after the arrival
``cnt_stor``   SQ operations passed by ``ssn_verify``
``cnt_rmis``   rises of ``m_rbq_valid`` with kind MISMATCH
``cnt_rflt``   rises with kind FAULT (faulting atomics in ``top_counters``)
``cnt_rref``   rises with kind REFETCH
``cnt_roll``   cycles with ``s_ckpt_rb_valid`` high
``cnt_flsh``   64 for every way that a write disables, at most that in the middle.
               A way enabled again under its walk lowers the low end by 64
============== ===================================================================

The specification leaves these points open, and the mode tests take the
readings below.

- The store-buffer drain time at arrival is measured as above.
- A write that changes ``SSBF_SIZE``, ``SSBF_HASH`` or both makes one
  conservative reset.
- The flush has no bound of its own, so the tests only wait for it to end. Apart
  from a write under the walk, the agent sends no further write until
  ``FLUSH_BUSY`` has fallen.
- A walk that a later write stops may have sent any number of its requests, so
  ``cnt_flsh`` is checked against a range in that case.
- A write sent while the core dispatches silent operations before it again
  follows rules 1 and 2, because every older memory operation has committed and
  the checkpoint is opened when dispatch reaches the write.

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
``top_stream_table``        two loads of random doublewords of an 8 KiB table and one store to a
                            random doubleword of a separate 8 KiB buffer per cycle, all
                            L1-resident, throughput with the loads that lost a bank or waited
                            for an MSHR and the cycles the store stream waited
``top_stream_store``        6,000 doubleword stores to random doublewords of the 16 KiB region,
                            drain throughput
``top_miss_stream``         480 loads that each open a new line, few enough to fill the L1
                            without an eviction, every fourth operation a store to one far line,
                            L2 latency of 20 to 24 cycles, fill throughput
``top_miss_stream_dirty``   512 stores that make every line of the L1 dirty, then the miss stream
                            of ``top_miss_stream``, so that every fill evicts a dirty line
``top_miss_stream_now``     the miss stream of ``top_miss_stream`` with a core that issues a
                            load again two cycles after each REPLAY with wake NOW, ahead of the
                            other ready loads of its pipe (``+now_reissue=2``), so that a load
                            refused again and again returns every six cycles. It reports the
                            longest run of NOW replays of one load
``top_miss_stream_skew``    the same on another seed, each such load issued again one to four
                            cycles after its REPLAY (``+now_reissue=1 +now_reissue_skew=3``)
``top_miss_stream_mshr``    480 loads alone, each to a new line (``+miss_loads_only``), with a core
                            that issues the oldest ready load of each pipe first
                            (``+issue_oldest``) and a load replayed with wake MSHR again in the
                            cycle after it sees ``m_wake_mshr_free`` high (``+mshr_reissue=1``).
                            It reports the longest run of MSHR replays of one load and the
                            longest commit stall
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
``top_fill_snoop``          ``top_random`` on another seed, where another agent writes three lines
                            in ten while the L1 fills them, and every queued snoop is shown at
                            once, so that the snoop follows the last beat of the fill. It fails
                            unless such a snoop was shown
``top_ssn_wrap``            store-heavy program with 10-bit SSNs (``+define+BSK_SSN_W=10``)
``top_vm_sv39``             2,000 operations in S and U mode under Sv39 with two ASIDs, context
                            switches, faulting pages, page crossing, PMP regions, other agents
``top_vm_sv48``             the same under Sv48, with a 512 GiB leaf
``top_vm_sv39_stale``       ``top_vm_sv39`` with every walk held for up to 60 cycles and the PTE
                            read at the request, so that a walk across a context switch
                            returns a stale reply after the ``satp`` change. It fails unless a
                            held walk is released by a ``satp`` change
``top_vm_faults``           1,200 operations, one in eight to a faulting page or PMP region, more
                            page crossing and switches, walker often not ready
``top_vm_pma_gap``          ``top_vm_faults`` on another seed with a page at ``0x1000_D000``
                            mapped to ``0x4000_0000``, between the I/O range and cacheable
                            memory, and every device store placed 1 to 6 bytes past a
                            doubleword boundary. It fails unless an access to that page traps
                            with an access fault and a device store traps as misaligned
``top_vm_pma_gap_s1012``    ``top_vm_pma_gap`` on seed 1012 for both the test and the core model,
                            in which pipe 1 idles on the word of its marked load. It hangs unless
                            an idle pipe leaves its refused-read mark to age
``top_vm_walk_reserved``    ``top_vm_faults`` on another seed with ``+vm_walk_reserved``. Every
                            access to that page must trap with an access fault, and the test
                            fails unless one did
``top_vm_many_pages``       ``top_vm_sv39`` on another seed with 64 more user pages at
                            ``0x1100_0000``, so that more pages are in use than the DTLB holds.
                            It fails unless more than 48 of them are drawn
``top_vm_many_pages_sv48``  the same under Sv48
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
``top_replay_snoop_7015``   ``top_replay_snoop`` on a seed where a store to a byte completes after
                            a younger store to the byte has been written by the same lane, while
                            an older entry of the other lane waited for its bank
``top_replay_snoop_7008``   the same on another seed
``top_bus_error``           loads and stores to lines that the L2 answers with Error
``top_reset_busy``          reset while most MSHRs wait for a 300-cycle L2, traffic in the first
                            cycle after it
``top_s1_cross``            second review case S1 in six rounds, described below
``top_pred_sets``           store-set merges, delayed and forwarded loads under each mode, a
                            predictor flush and the confidence decay, described below
``top_mode_random``         3,000 operations with a mode write of a random kind every 120 to 370
                            operations, wrong paths, rollbacks, other agents writing
``top_dsc_off_random``      the random program with DSC off from the first operation, SPLIT
                            request timing not checked (``+no_split_timing``)
``top_dsc_off_timing``      the same program with the SPLIT request timing checked
``top_split``               stores issued 40 cycles late under DSC off, so that loads of a
                            checkpoint wait on its own stores, then SSBD on as well
``top_ssbf_resize_replay``  SSBF size or hash changes that land while the core dispatches
                            silent operations again, behind 20 committed stores to missing lines
                            that a gate holds back until they can commit at once
                            (``+replay_burst``). ``top_ssbf_resize_replay_slow`` runs the program
                            without the gate and with the lines of those stores answered after
                            1,500 cycles or more. In both the ownership hints of the stores are
                            still open when the changes land
``top_way_disable_replay``  the same with way-enable changes
``top_way_dirty``           every way of four sets dirty, ways disabled under pending drains, the
                            sets written again under the smaller mask
``top_mshr_cap``            MSHR cap lowered with 48 younger misses in flight, then raised
``top_mode_latency``        each kind of change with a full store buffer, with an outstanding
                            miss, and in a polling loop with no memory operation
``top_counters``            the mode program with SFENCE.VMA and faulting atomics, every counter
                            read each 250 cycles
``top_way_resv``            eight rounds of an LR whose line fills the only enabled way of its
                            set, then a way disable of that way before the SC, and a load of the
                            SC's address. Every fourth round enables a second way instead
``top_way_overlap``         dirty lines in every way of four sets at the end of the walk, a
                            way disabled and then, under its walk, enabled again or joined by
                            a second disabled way
``top_ssbd_miss``           SSBD on, then ten rounds of eight stores to missing lines followed
                            by four loads of lines that nothing else touches
``top_resv_refetch``        eight rounds of an LR whose line is evicted (set pressure in even
                            rounds, a way disable in odd ones), written by another agent and
                            fetched again while an older load holds the LR's verify, then the SC
                            and a load of its address
``top_order_fill``          twelve eviction ordering rounds, the line evicted by fills to its set
                            with dirty and with clean victims, or read from its own fill first,
                            described below
``top_order_flush``         twelve rounds with the line flushed by a way disable, dirty, clean
                            or read from its own fill first
``top_order_wb_snoop``      ten rounds with the line evicted dirty and snooped by the other
                            agent's write while its Writeback is on the way
``top_order_fwd``           ten rounds in which the younger load forwards from an older store to
                            its doubleword, whose bytes reach the line before it is evicted
``top_order_resv``          ten rounds of an LR whose reserved line is evicted by fills or a way
                            flush after the LR commits, written by another agent and fetched
                            again before the SC
``top_order_random_*``      2,000 operations, one access in four to four crowded L1 sets, with
                            other agents, way flushes, LR/SC and AMOs, on four seeds (see
                            Crowded sets)
``top_reset_error_*``       4,000 operations over the crowded sets that hold the error range,
                            nine resets on cluster traffic, on three seeds
``top_reset_rbq_short``     the program of ``top_reset_mid`` with other agents writing, and a
                            one-cycle reset while ``m_rbq_valid`` is held and line requests
                            are open
``top_reset_error_short``   the program of ``top_reset_error_1`` with every reset one cycle
                            long
``top_*_first``             every mode test with ``+mode_first=200100``, so that only way 0 is
                            enabled before the first operation
``top_atomic_random``       3,000 operations with AMOs, LR/SC pairs and loops, device loads and
                            stores, fences, SFENCE.VMA and acquire and release flags, with wrong
                            paths, random rollbacks, rollbacks while an operation is performed,
                            other agents writing the hot lines, and translated phases under
                            Sv39 with AMO and SC to pages without write permission
``top_atomic_random_sv48``  the same mix on another seed, with its translated phases under Sv48
``top_sc_stolen``           six LR/SC loops whose SC is held until another agent has written the
                            reserved line, then a younger load of the SC's address
``top_lrsc_contend``        24 LR/SC loops on one line while another agent writes it every 40 to
                            80 cycles
``top_amo_snoop``           24 AMOs of every function, each met by an other-agent write to its
                            doubleword 0 to 7 cycles after it reaches the commit point, or 0 to 3
                            cycles after it is performed in every other round
``top_uc_irq``              eight device loads behind a 300-cycle L2, each with an interrupt
                            just before it is performed and another just after it commits
``top_uc_error``            device loads answered with Error, each followed by a store and a load
``top_sfence_walk``         Sv39 page remapped twice, a missing store ahead of SFENCE.VMA (all,
                            then by address), younger loads and stores to the remapped page and a
                            load whose walk is still in flight at the flush
``top_sfence_stale``        two rounds of a page remapped while its walk is held by the walker,
                            with the stale PTE returned after the SFENCE.VMA flush (all, then by
                            address), and every access translated again at its commit
``top_amo_miss_sbfull``     an AMO to a missing line behind twelve committed stores to missing
                            lines, in three rounds
``top_amo_fwd``             a trained loop of store, amoadd and load of one address, then eight SCs
                            that fail after a steal with a younger load of the same address
``top_uc_rollback``         rollbacks while a device load, an AMO or an SC is performed and its
                            result outstanding
``top_amo_error``           AMOs to lines that the L2 answers with Error, each followed by a store
                            and a load, with good AMOs between them
``top_amo_slot``            with DSC off, an AMO in a checkpoint of its own that a gated load keeps
                            live while 128 SQ operations dispatch, the last of them a store in the
                            AMO's SQ slot, then a load older than that store reading its bytes
                            once the AMO's checkpoint has retired
``top_atomic_modes``        6,000 operations of the atomics mix with loads and stores to lines
                            that the L2 answers with Error, a mode write of a random kind every
                            120 to 370 operations, a second rollback right behind three in ten
                            rollbacks, rollbacks during silent replay and while an operation is
                            performed, and the L2 and walker channels often not ready
``top_atomic_dsc``          the same mix with DSC off from the first operation and turned on
                            for one or two mode writes now and then, other kinds of change
                            between, a checkpoint opened in one dispatch group of a hundred,
                            and a checkpoint fill burst after every 1,200 operations
                            (``+ckpt_fill=1200``), so that the open checkpoint reaches its LQ
                            or SQ limit
``top_atomic_dsc_pressure`` ``top_atomic_dsc`` without the fill burst on another seed, with the
                            L2 and walker channels often not ready, SPLIT request timing not
                            checked
``top_atomic_dsc_ssn10``    9,000 operations of ``top_atomic_dsc`` without the fill burst, with
                            10-bit SSNs, so that the SSN space wraps
``top_spike_*``             RV64 programs replayed from their Spike traces, described below
``top_*_withhold``          ``top_random``, ``top_atomic_random``, ``top_mode_random``,
                            ``top_way_random``, ``top_way_disable_replay``, ``top_way_dirty``,
                            ``top_way_resv``, ``top_way_overlap`` and ``top_mshr_cap`` with
                            ``+l2_withhold`` and other agents
``top_snoop_hold``          snoops of a line while a burst of its stores drains, and of a reserved
                            line whose SC waits for the answer, under ``+l2_withhold``, each
                            answer timed
``top_atomic_random_ctx``   ``top_atomic_random`` on a seed whose traps and failed loop SCs sit
                            next to context switches
``top_mode_random_split``   ``top_mode_random`` on a seed whose SPLIT requests follow rollbacks
                            closely, with the request timing checked
``top_atomic_reset_mid``    ``top_atomic_random`` with a reset in mid-traffic, the FENCEs after it
                            counting only the device writes that the reset keeps
``top_vm_cross_holes``      ``top_vm_faults`` with 40% faulting accesses and two neighbouring
                            unmapped pages, so that page-crossing loads fault at the walk in
                            both pages
``top_sc_error``            six rounds of a load that brings a line in as Shared, an LR and an
                            SC of it whose CleanUnique the L2 answers with Error
                            (``+l2_sc_error``), a load, a second SC without an LR, and a new
                            LR/SC pair. Each round waits until its line has arrived
``top_vm_fault_group3``     two rounds of three loads that fault at the walk on pages of their
                            own, first issued up to 40 cycles after their dispatch, with every
                            woken load held for 150 cycles (``+wake_hold=150``)
``top_vm_fault_group6``     the same with six loads in each round
``top_vm_cross_first``      500 operations of ``top_vm_faults`` with ``+cross_first``, 40%
                            faulting accesses, walks of 40 to 120 cycles and every woken load
                            held for 150 cycles. It fails unless a split load and a split store
                            each had a first part that missed or faulted at the walk while
                            their second part hit
``top_vm_reset_mid``        ``top_vm_faults`` on another seed with ``+cross_first`` and the same
                            walks, without the hold, and with a reset in its middle
``top_vm_reset_mid_replay`` ``top_vm_reset_mid`` on seed 8103 (all four seeds), whose replay
                            after a rollback behind completed page-crossing stores fires
                            ``a_complete_visible``
``top_kept_random``         ``top_random`` with ``+keep_squashed=30``. A load or store-address
                            issue that a rollback squashes while it waits for ready is kept
                            with its payload until the unit takes it, and three times in ten a
                            refused issue is squashed on purpose. The core dispatches no
                            operation at a kept LQ index or SSN, and issues the one dispatched
                            there again 16 cycles after the kept issue was taken. The test
                            fails on a result for a kept issue, a load committed without an
                            issue of its own, a store committed before its own address and
                            data were issued or broadcast on ``m_wake_st_*`` before them (before
                            its address alone if that faults), and on any checker. It also
                            fails unless a kept issue was taken
``top_kept_drain``          ``top_drain_race`` with ``+keep_squashed=50``
``top_kept_vm``             ``top_vm_faults`` with ``+keep_squashed=30``. The tests
                            ``top_kept_random_rollback_issue`` and ``top_kept_vm_rollback_issue``
                            run ``top_kept_random`` and ``top_kept_vm`` with
                            ``+rollback_issue=100``, so that the core also issues in every
                            rollback cycle
``top_kept_std_late``       ``top_random`` on another seed with ``+keep_squashed=40``,
                            ``+keep_squashed_hold=0`` and ``+keep_std=30``. In three rollbacks
                            in ten the core sends the data of a squashed store in the cycle
                            after the rollback, with every byte changed, because the squashed
                            copy read its register on the squashed path. The first SSN after
                            the mark is taken where its data was ready. The store dispatched
                            again at that SSN sends its own data no earlier than 16 cycles after
                            its dispatch (``+keep_std_hold``). The checks of
                            ``top_kept_random`` apply, and a store credited with the squashed
                            data shows as a write that the reference model does not expect.
                            The test fails unless such an issue was taken
``top_kept_std_next``       the same on another seed with ``+keep_std=100`` and
                            ``+keep_std_next``. Only the first SSN after the mark is kept, and
                            the store dispatched again there sends its address and data in the
                            cycle after its dispatch, so that the squashed data, the new
                            dispatch and the new data come in three consecutive cycles. A
                            rollback found with the data of the first store owed is rare, so
                            the row adds ``+keep_std_rollback=5`` to make it. The test fails
                            unless an SSN was dispatched again in the cycle after its squashed
                            data was taken
``top_rollback_issue``      ``top_random`` on another seed with ``+rollback_issue=100``, so that
                            issues are taken in the cycle of each rollback, with
                            ``+keep_std=30``. This row and the rows below it run the checks of
                            ``top_kept_random`` on stores and loads that commit or are
                            broadcast without their own issues, which ``+check_stray`` turns
                            on where neither ``+keep_squashed`` nor ``+keep_std`` is given
``top_split_squash``        ``top_random`` on another seed with ``+rollback_split=50``. Half of
                            the split loads and stores taken outside a rollback, while no such
                            rollback is pending, are followed one or two cycles later by a
                            rollback to a checkpoint at or before them, which meets the second
                            part in the pipe. ``top_split_squash_vm`` does the same on
                            ``top_vm_faults``. Each fails unless such a rollback came
``top_rollback_pair``       ``top_double_rollback`` on another seed with
                            ``+double_rollback_same``, so that the second rollback of each pair
                            goes to the checkpoint of the first, and with ``+keep_std=30``. It
                            fails unless such a pair came
``top_reset_random_short``  600 operations of ``top_random`` with six resets of one cycle at
                            random cycles 200 to 1,200 cycles apart (``+reset_random=6`` and
                            ``+reset_one_cycle``), and ``+keep_std=30``
``top_sta_hang``            Sv39 in S mode with 4-cycle walks. A store to a mapped page whose
                            address the core sends 150 cycles late, six younger loads to
                            unmapped pages, a second late store, 31 stores to unmapped pages
                            and two loads of the stored bytes. Every faulting access must trap
                            in turn, and the test fails if the store-address port holds an
                            offer for 1,000 cycles (``+sta_wait_limit=1000``)
``top_sta_hang_random``     ``top_vm_faults`` on another seed with 40% faulting accesses,
                            4-cycle walks and one store address in ten sent 150 cycles late
                            (``+sta_late_pct=10``), under the same limit
``top_split_tval``          loads and stores of 2 and 8 bytes across the six boundaries of
                            seven pages (good, A clear, good, unmapped, good, outside PMP,
                            good) in U mode and again in S mode. Every access must trap with
                            the virtual address of its faulting part as tval, in its FAULT
                            result and in the FAULT request
``top_split_io``            misaligned loads and stores of 2, 4 and 8 bytes into device pages,
                            within a word, across a word and across each boundary of twelve
                            pages where device meets memory, a PMP-denied device or memory
                            page, an unmapped page or the PMA gap. They run under Sv39 in U,
                            S and M with MPRV and without translation in M, S and U. The I/O
                            range borders only the PMA gap, so no access crosses between
                            device and memory without translation, and a locked entry denies
                            the device page in M. Aligned loads of the neighbouring words
                            check the values before and after. Every misaligned access must
                            trap with the reference model's cause and the access's own
                            address as tval,
                            and the test fails unless every shape and context is reached in
                            full. An access within one word of the denied page is left out,
                            because the order of its misaligned and access faults is not
                            specified
``top_vm_split_kinds``      1,500 operations of ``vm_split_kinds``: the ``top_vm_faults`` mix
                            with 45% stores and two in five address draws of two or more
                            bytes crossing between neighbours of a row of eight pages at
                            ``0x1006_0000`` (good, good, good, A clear, good, unmapped, good,
                            good). The good pages sit on scattered frames from
                            ``0x8300_0000``, so no good neighbour is on the next frame. The
                            test fails unless page-crossing loads and stores commit and some
                            trap
``top_vm_split_squash``     ``top_vm_split_kinds`` on another seed, with rollbacks over
                            page-crossing accesses whose translation is in flight
                            (``+tlb_squash_permille=40 +tlb_squash_cross``)
``top_vm_wait_pressure``    4,000 operations of ``top_vm_faults`` with 128 spread pages
                            (``+vm_spread=128``), walks of 20 to 80 cycles, other agents and
                            a stall limit of 8,000 cycles
``top_vm_wait_rollback``    4,000 operations of ``top_vm_faults`` with 128 spread pages and
                            ``+walk_rollback_pct=10``, and all four seeds set alike
``top_vm_wait_ctx``         the same with ``+vm_ctx_more``, other agents and a stall limit of
                            8,000 cycles
``top_vm_wait_hold_sv48``   2,000 operations of ``top_vm_faults`` under Sv48 with 30% faulting
                            accesses, one walk in five held for up to 600 cycles and a stall
                            limit of 8,000 cycles
=========================== ========================================================================

The atomics mode tests (``top_atomic_modes``, ``top_atomic_dsc`` and their
variants) run the atomics mix of ``top_atomic_random`` under the mode agent, so
that every mode write is placed by the same rules as in ``top_mode_random``. In
machine mode one load or store in a hundred goes to the lines at
``0x9000_0000``, which the L2 answers with Error, so that loads trap and stores
are dropped with ``BUS_ERROR`` set. Committed load values, traps and the final
memory image are checked against the reference model as in every other test.
Each of these tests also fails unless its run reached the events below.

===================================================== =====================================
Event                                                 Least count
===================================================== =====================================
committed AMO, SC, failed SC and device load, trap    1 of each
rollback within two cycles of another rollback        1
rollback within four cycles of a silent dispatch      1
MISMATCH request                                      1
stores verified                                       8 times the SQ entries (1,024)
SSN space crossed in full                             1, with SSNs of 10 bits or fewer
SPLIT request, rollback with ``DSC_OFF`` set, cycle   1 of each (``top_atomic_dsc`` and its
with ``s_disp_ckpt_full`` high                        variants)
===================================================== =====================================

``top_s1_cross`` first owns six lines and reads a flag line. Each round then
issues a store that crosses from one of those lines into a line that the L2
answers after 300 cycles, and a load that reads the store's bytes in the first
line. Once the store has committed, the other agent writes those bytes and then
the flag, and only then may the core issue a second load of the flag, which
lies between the store and the first load. The first load must return the other
agent's bytes.

``top_pred_sets`` checks the store-set predictor from the ports. The program is
released round by round, and gates hold each operation back until the round
lets it issue. Every line of the test is written once first, so that it sits in
the L1 with a known value. Each PC has its own load-PC or store-PC entry, and
the test checks that before it starts. The rounds are of three kinds.

- A training round dispatches a store and then a load of the same doubleword.
  The load reads the L1 while the store still has no address, so the store's
  stamp re-executes it (``cnt_rexe`` rises by exactly 1). The store writes the
  value the line already holds, so that the re-execution matches and no rollback
  follows.
- A probe round dispatches stores of some PCs to lines that no load reads and
  then loads of some PCs, and checks the prediction of every load while the
  stores are held back.
- A delay round holds an unrelated load, then dispatches a store of S3 and a
  store of S1, a load of L1 and a younger store of S1. The load issues only once
  both older stores have their address and data, and the held load keeps them
  from completing until the load has its first result.

The merge rounds train L1 on S1 (a new set), L2 on S1 (the load joins the
store's set) and L1 on S3 (the store joins the load's set). Probes then show L1
and L2 predicted to the youngest instance of S1 or S3, whichever was dispatched
last. Two more pairs of fresh sets are merged by a training round whose load and
store are both valid, once with the smaller id on the store's side (L5 on S4)
and once on the load's side (L7 on S6). Each fresh set is probed once before its
merge, so that it holds a last-store instance. Without one, the load of the
merge round would predict its own ``ssn_older`` and forward from the training
store instead of re-executing. The probes check that both entries took
the smaller id and that the other members kept theirs. L5 is predicted to S4
and not to the younger S5, and L6 is no longer predicted to S6.

The delay rounds expect the following first results of the load of L1.

================================ =============================================================
Round                            Expected
================================ =============================================================
delay                            hit on the older S1, REPLAY with wake COMPLETE on that SSN, no
                                 second delay, a final DATA, ``cnt_dlay`` +1, ``cnt_rexe`` and
                                 ``cnt_pmis`` +0
covering store S1                hit, DATA with the store's value, every counter +0
``PRED_OFF`` set                 no hit, DATA, every counter +0
``PRED_OFF`` clear again         as the delay round
``DSC_OFF`` set                  hit, DATA, ``cnt_pmis`` +1, ``cnt_dlay`` +0
``SSBD`` set, an unrelated store REPLAY with wake COMPLETE on the load's ``ssn_older``, which is
before the load                  the unrelated store, ``cnt_dlay`` and ``cnt_pmis`` +0
after ``PRED_FLUSH``             no hit for L1, L2, L5 and L7, ``cnt_dlay`` +0
two periods after training       as the delay round
three periods after training     hit, DATA, ``cnt_pmis`` +1, ``cnt_dlay`` +0
================================ =============================================================

For the decay, L1 is trained on S1 once more right after the flush, and filler
loads bring the committed loads since the flush (from ``cnt_load``) to 19,114
and then to 25,941. The confidence must then be 1 and 0.

The unit test ``fwd_pred_random`` binds ``bsk_fwd_pred_model``
(``dv/unit/verify/bsk_fwd_pred_model.sv``) into ``bsk_fwd_pred``. The model keeps
the load-PC, store-PC, last-store and slot tables, the wait marks and the decay
count by the rules of the Forwarding predictor section of the interface
specification, and it compares every prediction and both wait-mark reads in
every cycle. It applies the same-cycle orders of the specification: a flush
keeps the slot-table entries of the group accepted in its cycle, an SSBF reset
and a rollback invalidation act after the last-store writes of their cycle, and
a wait-mark read sees the marks as written up to the cycle before. The model
prints how often each of these meetings occurred. The reference tables of the
testbench follow the same orders. Mutant M210, in which the flush no longer
clears the slot table, is caught by this test.

The test fails unless the stimulus reaches a hit, a wait mark, a new set and a
merge of two valid entries.

``top_snoop_hold`` times the answer of every snoop it sends. The answer time
is the cycle of the answer's first beat on the writeback channel minus the
cycle the snoop was taken, less the cycles in which ``m_cwb_valid`` was high and
``m_cwb_ready`` low, and it must not pass the specification's 160 cycles. Each
of eight drain rounds first stores to two lines of its own and lets them
complete, so that both lines are in M. A gate then releases 16 stores that
alternate between the two lines, so that none of them coalesce and the drain
locks the first line entry after entry. From 0 to 3 cycles after the first of
them commits, the testbench makes another agent write or read the first line,
up to three times while a committed store of the line has not completed. Four
reservation rounds follow, as in ``top_sc_stolen``. Once the LR has committed,
another agent writes its line, and the SC is released only after the snoop has
been answered, so the hold runs to its end. Random other agents are kept out
of the L1 sets of the reserved lines (``agent_avoid_sets``), because a random
write between the LR's fill and its commit would clear the reservation before
the round's own snoop. A snoop of a reserved line must also be answered within
80 cycles. The test fails unless some snoop was taken
while a committed store of its line waited to drain, every reservation round
sent a snoop of its line, and at least one of those was held 40 cycles or
more. The ports do not show the drain lock itself, so a snoop taken while a
store of its line waits to drain is the nearest event the test can count.

``top_sfence_stale`` runs the walker in stale mode. Each round dispatches a
missing store, an SFENCE.VMA and younger loads and stores to a page that the TLB
does not hold. The testbench arms the walker, opens the round and waits for the
walk of that page, which reads the old PTE. It then remaps the page, and the
walker holds the reply until the core model has seen the SFENCE.VMA performed.
The reply carries the old PTE, which the unit must discard, and the accesses
walk again after the REFETCH. Every access of the test is translated again when
it commits, under the page tables of that cycle, and must give the physical
addresses that its expected value was drawn with. The test fails unless both
rounds return a stale reply after a flush and none is released by the hold
limit.

``top_resv_refetch`` is a mode test. Each round first makes the LR's line dirty
with a store to another doubleword, then issues a load to the slow range of the
L2 (600 cycles), so that verification waits while the LR, which comes next,
reads its line. In even rounds nine loads of other lines of the set follow the
LR and evict the line. In odd rounds the line was filled while only one way was
enabled, and a mode write between the slow load and the LR disables that way, so
that the flush evicts it. A second slow load (900 cycles) keeps the LR from
verifying until the flush has passed. As soon as the L2 has taken the line's
Writeback, another agent writes the LR's doubleword, and the line is fetched
again by the LR's re-execution or a later load. The SC and a load of its address
follow. The ports do not show the cycle in which the LR is verified, so the test
can only place the eviction and the write between the LR's result and its
commit, and it fails unless both kinds land there at least once. The SC
outcome is checked by the reservation rule of the reference model.

Eviction ordering
-----------------

The ``top_order_*`` tests check that a load cannot commit a value from a line
that left the L1 and was then written by another agent, when an older load has
seen that agent's write. Such a line raises no snoop, because a dirty victim
leaves as a Writeback that the L2 takes before the write, and a clean victim is
dropped without a message, so the snoop of the write finds the line absent. The
SSBF row write of the eviction is the only event that reaches the load. The
tests are mode tests of one program, ``order_evict``, and ``+order_set`` picks
the kind of round.

Each round uses a set of its own in the region at ``0x8080_0000`` and starts
with a warm-up. A fill round stores to, or only loads, the line and seven other
lines of the set, so that every way holds a dirty or a clean line. When a flush
round came before, a polled write first enables every way again. A flush round
leaves one way enabled with a polled write, and a store or a load brings the
line into that way. A miss round (``fill_miss``, ``flush_miss``) leaves the line
out of the warm-up, so that the younger load misses and takes its value from
the fill. A quiet write of ``PRED_FLUSH`` (of the unchanged mode in a
forwarding round) then holds dispatch until the warm-up stores have completed
and 300 cycles more, so that only the round's own loads depend on the line. Once every change and flush has ended, gates release the
rest of the round:

#. An older load of a flag in the slow range of the L2 (800 cycles, or 1,500 in
   a flush round) and a younger load of one doubleword of the line. Once the
   younger load has its first value, twelve loads of new lines of the set
   follow. A flush round places a slow load (600 cycles) and a write that
   disables the line's way ahead of the flag instead.
#. The line leaves the L1. For a dirty line the testbench waits until the
   second beat of its Writeback has been taken. For a clean line it waits for
   the line event of the L1 (``m_ev_valid`` and ``m_ev_line`` of ``bsk_l1d``),
   because a clean eviction shows nothing at the ports. In the snoop rounds it
   acts on the line event or on the first beat of the Writeback, whichever
   comes first.
#. The other agent writes the whole doubleword. In the message-passing shape
   it then writes the flag, before the L2 decides the flag's request, so the
   older load returns the new flag. In the load-load shape a third load of the
   same doubleword, older than the younger load, is released only now and
   fetches the new line.

In a forwarding round (``fill_fwd``) a slow load (600 cycles) and a store to
the younger load's doubleword come first, and the flag takes 1,500 cycles. The
slow load keeps the store from completing, and the store and the load have
fixed PCs. The program starts with two such pairs on lines of their own and
with no eviction, because only a re-execution decided by a store's stamp trains
the predictor, and the eviction's event decides the re-execution in a round. The testbench notes whether the load's first value is the
store's data while ``ssn_complete`` is still older than the store, and waits
for the store to complete before the evicting loads are released, so that the
line leaves with the store's bytes in it.

The scoreboard then requires the younger load to return the new doubleword,
because its value must come from an instant no earlier than that of the older
load. The test also checks this rule directly for every round and names the
round and both values when it is broken. It further checks, from the SSBF
input (``s_rw_valid`` and ``s_rw_line`` of ``bsk_ssbf``), that the eviction of
the line wrote its SSBF row within two cycles of the line event, as the SSBF
rules of the interface specification ask for a line that an uncommitted load
has read.

An LR/SC round (``+order_set=resv``) dirties the reserved line and seven others
of its set, and the LR commits with the line in the L1. Twelve loads of new
lines of the set, or a write that disables the line's way, then evict it, the
other agent writes the reserved doubleword once the Writeback is in, and a load
fetches the line again, so that the SC finds it present. The reservation ended
at the eviction, so the SC must fail. The test checks each SC against that, and
the reservation rule of the reference model also fails any SC that succeeds
after the write.

The tests fail unless each kind and shape below was reached at least once. The
summary lines ``covers: ordering`` give the count for each, and the number of
line events in the region that wrote no SSBF row. That number is not checked.
It is zero when every eviction writes its row. A non-zero number shows that
the L1 left out the row for lines that no uncommitted load depended on, so
that the row of a round's line was not written only because every eviction
writes one.

============================== =================================================================
Kind and shape                 Reached when
============================== =================================================================
``fill_dirty``,                the younger load had its first value before the line left, the
``fill_clean``,                write came after the line left and before the younger load
``fill_miss``,                 committed, and the older load (flag or third load) committed the
``flush_dirty``,               new value. Each kind is run in the message-passing and the
``flush_clean``,               load-load shape
``flush_miss``,
message passing or load-load
``wb_snoop``                   as above, and the L1 took the snoop of the write no later than
                               the second beat of the line's Writeback
``fill_fwd``                   as above. The test also fails unless in some round the younger
                               load forwarded from its store
``resv_fill``, ``resv_flush``  the line left after the LR committed, was written after that,
                               and was requested again before the SC committed
============================== =================================================================

Every test runs with the request, writeback and snoop channels and the walker
stalled part of the time, and with the core model's random issue holds.

Crowded sets
------------

The ``top_order_random_*`` and ``top_reset_error_*`` tests use the ports only.
Their program is the random mix, and one access in four goes to a line of the
first four L1 sets of the region at ``0x8000_0000``, 16 lines per set and 4 KiB
apart. These sets hold twice as many lines as they have ways, so their fills
evict clean and dirty lines all the time, while the rest of the mix mostly hits.
Half of the LR/SC pairs and AMOs use a crowded line. The L2 runs other agents
at 15 per mille, which write the lines that the unit requested last. Such a
write often lands on a line that has just left the L1, which the unit then sees
only in its next fill, and otherwise reaches the L1 as a snoop. One line answer
in five is followed by another agent's write of the same line, and the request,
writeback and snoop channels are stalled part of the time. Rollbacks and wrong
paths are kept at 2 per mille each, because a rollback over many misses throws
away hundreds of cycles of work.

The ordering tests (``+test=order_random``) are mode tests. Two mode writes in
three toggle ``WAY_EN``, leaving five to seven ways enabled, so way flushes run
under the traffic, and the others change the remaining fields as in
``top_mode_random``. The mix adds LR/SC pairs (3 % of operations) and AMOs
(1 %). The pairs are never loops, because an SC can fail for as long as older
fills evict its line, and the attempt bound of the core model does not hold
then. Each test runs 2,000 operations, so that ``lq_commit`` passes the 256 LQ
entries about five times and the LQ pointers, and every state that turns over
with them, wrap. Four seeds give about twenty turns of the LQ in all. The
scoreboard checks every committed load against the ordering rule, and the
memory image is compared at the end. A test fails unless ``lq_commit`` wrapped
at least once per 500 operations and it saw a Writeback, a snoop, a way flush
and an SC that succeeded. The number of failed SCs is printed but not checked,
because an SC right behind its LR fails only when a snoop or an eviction meets
the short window between them.

The reset tests (``+test=reset_error``) are not mode tests, because the mode
model does not follow a reset. Their crowded sets 0 to 3 also hold the lines of
the L2's error range, so that Error answers meet the fills, writebacks and
snoops of the same sets. Loads and stores to the error range each take 2 % of
the operations, and LR/SC pairs 2 %. Nine resets are made. Each waits until 300
to 800 operations have been drawn since the last one, then for its own kind of
moment on the cluster port, in turn:

#. a Writeback not yet acknowledged, with a line request open,
#. a snoop shown and not yet answered, with a line request open,
#. an Error answer on the response channel,
#. the first beat of a line answer.

Reset then starts in the next cycle, so that the transfer seen lands just
before it. A reset whose moment has not come within 4,000 cycles is made anyway
and counted as late. The test fails unless every kind of moment was met and
some Error answer came while a Writeback was open and some while a snoop was
open. The
first cycle after every reset carries traffic, as in ``top_reset_mid``. Because
a reset clears ``BUS_ERROR``, the test expects it set at the end only when a
store was dropped after the last reset.

The summary lines ``[tb] covers:`` give the LQ entries passed and the wraps,
the line answers, Writebacks, snoops, Error answers and way flushes, the SC
results and the resets by kind. You can change the shape of the mix with the
plusargs of the knobs (``+crowd_pct=``, ``+crowd_lines=``, ``+pool_sets=`` and the
others in the table above).

The tests gave these results in ``make run-<test>`` on the tree before the
fixes of design review SQ-1 and LS-1 to LS-3 (processor seconds from the test's
``cpu`` file). All seven pass with those fixes.

======================== ============================================================ =======
Test                     Result                                                       Seconds
======================== ============================================================ =======
``top_order_random_1``   fails, no commit for 20,000 cycles with ``DSC_OFF`` set, an  17
                         LR at ``lq_commit`` behind a committed store of its own
                         checkpoint and no SPLIT request
``top_order_random_2``   passes, 5 wraps, 310 Writebacks, 1,002 snoops, 3 way         14
                         flushes, 51 SCs succeeded
``top_order_random_3``   fails like ``top_order_random_1``                            16
``top_order_random_4``   fails, ``a_cmp_forward`` of ``bsk_ssn_tracker_sva`` after a  9
                         SPLIT rollback behind a committed AMO and SC with
                         ``DSC_OFF`` set
``top_reset_error_1``    passes, nine resets, every kind of moment met, 342 Error     13
                         answers, 40 of them with a Writeback open and 128 with a
                         snoop open
``top_reset_error_2``    passes                                                       13
``top_reset_error_3``    passes                                                       18
======================== ============================================================ =======

The first two tests run with ``+ops=4000`` fail earlier, each on a committed
load value that the ordering rule does not allow. In both, a store squashed by
a SPLIT rollback shared its SQ slot with a committed SC 128 SSNs older that the
rollback had passed, and the load read the squashed store's bytes.

Starvation probes
-----------------

The ``top_starve_*`` tests try to hold back one load or store for good under
stimulus that a core and an L2 may legally produce, in the two open cases of the
design review's audit of refused requesters: a fill deferred for a full
writeback buffer (AR-3), and a line evicted by a fill of its set before the
load woken by its own fill reads it, with one or two ways enabled (AR-4). The
interface specification bounds neither wait, so each test prints its figures as
``MEASURE`` lines and fails only on the watchdog.

The figures are:

- the longest wait of one load from its first issue to its DATA result, with
  its REPLAY results, those with wake FILL, and the DATA results of other loads
  in the meantime;
- the same for the watched load (``+watch_prog``), and for the oldest load that
  is still waiting when the watchdog stops the run;
- the longest wait of one store from its commit to its completion;
- the longest time from the last Data beat of a fill to its fill wake, with the
  lines installed in the meantime, for ReadShared, for other ownership requests
  and for the ownership requests of the line of a committed store that has not
  completed, which come from a drain lane;
- the cycles with the writeback buffer full, and the longest commit stall.

================================== =====================================================================
Test                               Program and conditions
================================== =====================================================================
``top_starve_set_one``             ``WAY_EN`` 0x01, then 1,500 operations: loads to 64 lines of set 5,
                                   4 KiB apart, and every fourth operation a store to one far line of
                                   set 63. Each woken load is issued again in the next cycle, and the
                                   L2 answers in 20 to 24 cycles. The first load is watched
``top_starve_set_two``             the same with ``WAY_EN`` 0x03
``top_starve_set_chase``           one way, with an L2 that sends another line of the set right behind
                                   the line of the oldest load without a value (``+l2_chase_wait=200``)
``top_starve_set_chase_roll``      the same with random rollbacks to checkpoints younger than the
                                   oldest (``+rollback_permille=4 +rollback_young``), which dispatch and
                                   issue younger loads of the set again
``top_starve_set_roll``            one way, the L2 of ``top_starve_set_one`` and those rollbacks
``top_starve_set_two_roll``        the same with two ways
``top_starve_set_two_chase``       two ways with the chasing L2
``top_starve_set_two_chase_roll``  two ways with the chasing L2 and the rollbacks
``top_starve_wbb``                 512 stores dirty every line of the L1, then each load opens a new
                                   line and every eighth operation stores to a line that the L1 does
                                   not hold. The writeback channel takes a beat in 30% of the cycles
                                   and the L2 acknowledges a Writeback 1 to 60 cycles later
``top_starve_wbb_slow``            a store every fourth operation, 15% and 1 to 200 cycles
``top_starve_wbb_owned``           a store every second operation, 15% and 1 to 200 cycles, and every
                                   ReadUnique granted M, so that every line a store takes becomes a
                                   dirty victim again
================================== =====================================================================

With one way enabled and no rollbacks, the oldest load of the set stream got its
line after 15,512 to 17,971 cycles in three of five runs of the random L2, and in
the other two (``top_starve_set_one`` among them) the watchdog stopped the run
while the load had waited 18,170 cycles. The younger loads of the set got their
data one by one in that time. With the rollbacks, which keep sending younger
loads of the set, the wait did not end within a run. In a run by hand of
``top_starve_set_roll`` on seed 305 (``+seed``, ``+l2_seed`` and the Verilator
seed) with ``+commit_limit=300000 +max_cycles=400000``, the oldest load was
still waiting after 298,170 cycles and 2,197 FILL replays, while 2,133 other
loads received DATA and 60,865 lines were installed. Two ways behave alike under
the rollbacks. ``top_starve_set_two_roll`` run by hand in the same way to the
400,000-cycle limit left a load waiting after 398,431 cycles and 4,525 FILL
replays, while 10,645 other loads had received DATA and only 4 loads had
committed. These tests fail and are
listed in ``dv/known_issues.txt``. Without rollbacks two ways gave waits of up to
8,103 cycles, and those tests pass.

The writeback-buffer tests pass on every seed that was run (311 to 313, 321,
322, 331, 332, 341 and 342, and by hand 333 to 335 with the rollbacks of the set
tests). A ReadShared fill waited up to 3,481 cycles from
its last Data beat to its install while 208 other lines were installed, and a
drain lane's ownership fill up to 1,465 cycles behind 191 lines, where a fill
served in arrival order has at most 31 lines ahead of it. A store waited up to
4,364 cycles from its commit to its completion. The waits end because the dirty
victims run out: while a drain lane waits, no younger store is written into the
L1, so new dirty lines come only from M grants of ownership hints.

Spike reference programs
------------------------

For single-hart behavior Spike is the independent reference. The programs in
``dv/tests/cases/spike/`` are compiled and run on Spike when their test runs, and
the core model replays the commit trace through the unit. Nothing that the flow
generates is committed.

Tools
~~~~~

================================= ================================================ ======================
Tool                              Package                                          Installed by
================================= ================================================ ======================
``riscv64-unknown-elf-gcc``,      Debian ``gcc-riscv64-unknown-elf`` (no C         ``.ci/run``
``riscv64-unknown-elf-objcopy``   library, so the programs are freestanding)
``dtc``                           Debian ``device-tree-compiler``, which Spike     ``.ci/run``
                                  calls to build its device tree
``spike``                         PyPI ``spike`` 0.0.5.dev20 ("Python Bindings of  ``make spike-install``
                                  Spike RISC-V ISA Simulator"), whose wheel ships
                                  the simulator binary
================================= ================================================ ======================

``make spike-install`` creates a virtual environment in ``build/venv`` and
installs the pinned package there. ``.ci/run`` calls it after the Debian
packages.

Running a Spike test
~~~~~~~~~~~~~~~~~~~~

You run a program with ``make run-top_spike_<name>``. The rule first calls
``scripts/spike_trace.sh``, which writes ``program.elf``, ``image.hex`` and
``trace.log`` into ``build/spike/top_spike_<name>/``. The program is built from
``crt.S`` and its source with
``-march=rv64gc -mabi=lp64d -mcmodel=medany -O2 -ffreestanding -nostdlib`` and
linked by ``link.ld`` at ``0x8000_0000``, the start of cacheable memory in the
PMA table. ``image.hex`` is the objcopy Verilog dump of the program with
``.bss`` turned into zeroed data, because Spike starts from zeroed memory. Spike
is then run as::

    spike --isa=rv64gc_zicclsm -m0x80000000:0x100000 --log-commits program.elf

``-m`` gives the program 1 MiB at ``0x8000_0000``, and ``--log-commits`` writes
the trace to standard error. A missing tool, a compile error, a non-zero exit
of Spike or an empty trace sets the test's status to ``SPIKE-FAIL``, which
``make test`` counts as a failure.

Note that this Spike traps on every misaligned load and store unless the ISA
string contains Zicclsm, and it has no ``--misaligned`` option. With
``_zicclsm`` it performs misaligned and page-crossing accesses itself and logs
each one once, at its own address. No trap handler emulates them, so every
misaligned instruction of a program reaches the unit as one misaligned
operation.

``crt.S`` sets ``mtvec`` and the stack, calls ``main`` and writes
``(return value << 1) | 1`` to ``tohost``. Spike's host interface then stops
and exits with the return value, so a program must return 0. A trap writes
``mcause + 0x100`` instead, which makes Spike exit non-zero. The trace begins
with five commits of Spike's boot ROM at ``0x1000`` and ends with up to 5,000
commits of the spin loop after the ``tohost`` store, because the host interface
polls only that often. The reader skips the boot ROM up to the first commit at
``0x8000_0000``. The spin loop holds no memory access.

Trace reader and replay
~~~~~~~~~~~~~~~~~~~~~~~

The test is ``+test=spike`` with its own seed, plus ``+spike=<directory>``. The
``spike`` knobs are those of ``top_random``, and the program takes its length
from the trace. ``bsk_spike_trace.svh`` reads the image and the trace. Every
trace line must read ``core 0: <privilege> <pc> (<instruction>)`` followed by
register writes (``x``, ``f``, ``c`` and ``v`` names) and ``mem`` items. The
reader decodes the instruction, compressed forms included, for its size, sign
and destination register. The test fails on any of these:

- a line that does not have that form, or an item that does not parse;
- a load without exactly one read and its register write, or a store without
  exactly one write whose printed width matches its size;
- an LR or AMO without its read, or an AMO without one read and one write at the
  same address;
- an SC with more than one write, or whose result does not match its write;
- a memory item on any other instruction;
- a floating-point load or store;
- a commit or an access outside the program's 1 MiB;
- a PC that commits two different instructions;
- a trace that never reaches ``0x8000_0000`` or has no memory instruction.

Each load, store, FENCE, LR, SC and AMO of the trace becomes one operation of
the program, in trace order, with Spike's PC, address, size, sign and store
data. A FENCE takes its predecessor and successor sets from the instruction.
Immediates and base values are drawn as in the random programs. The image is
written into memory as setup data before traffic starts.

Spike logs the result of an atomic but not its operands, so the reader tracks
every integer register from the register writes of the trace, the boot ROM
included. An LR, SC or AMO takes its address from rs1 (a failed SC logs no
address) and sends the rs2 value on the store-data port. The operation carries
the class and ``aux`` fields of the interface specification:

================ ======================= ==========================================
Instruction      Class                   ``aux``
================ ======================= ==========================================
``lr.w/d``       ``LR``                  aq in bit 5, rl in bit 4
``sc.w/d``       ``SC``                  aq in bit 5, rl in bit 4
``amo*.w/d``     ``AMO``                 aq, rl, and the ``BSK_AMO_*`` function in
                                         bits 3 to 0
``fence``        ``FENCE``               instruction bits 27 to 20
================ ======================= ==========================================

The reader checks its own tracking against the trace as it goes. The logged
address of an atomic must equal rs1, the data of an SC must equal rs2, the value
that an AMO returns must equal the image at that point, and its write must equal
the AMO function applied to that value and rs2.

Spike runs one hart, so every SC that follows an LR of its address succeeds
there. The unit may still fail such an SC, because a snoop held for more than
64 cycles, an eviction of the line or a FAULT request clears the reservation.
The core model treats these as loop SCs. It opens a checkpoint after each, and
when the unit fails one it rolls back to that checkpoint and sends the LR and SC
again, as the program's branch would. A loop that needs more than eight attempts
fails the test. Every other SC must give exactly Spike's result. Note that Spike
reserves the address of the LR while the unit reserves its 64-byte line. A
program must therefore place an SC that is meant to fail right after another SC,
or on another line than the last LR, where both agree.

Everything else runs as in ``top_random``. Loads issue out of order, wrong paths
dispatch random operations to the lines that the program stores to and are
squashed, the core rolls back to random checkpoints, and committed loads come
back through silent replay. Other agents only read (``+l2_agent_write_pct=0``),
so that memory holds what Spike saw while their snoops still reach the L1. The
cycle limit is 400,000.

Spike checks
~~~~~~~~~~~~

These run beside every check of the top-level testbench. ``tb_top`` calls the
final checks right after it has read the counters, so a test that does not
reach them cannot pass.

================================================ ==================================================
Check                                            When
================================================ ==================================================
committed value equals Spike's write to ``rd``   as the scoreboard takes the load, LR, SC or AMO
                                                 (one to ``x0`` has only the scoreboard check)
SC result equals Spike's, except a loop SC that  as the scoreboard takes the SC
failed and was sent again
every load, LR, SC and AMO of the trace commits  after the final counter read
memory equals the image with every store, SC     after the final counter read, once every line
and AMO of the trace applied in order            has been read back from the L1
================================================ ==================================================

Programs
~~~~~~~~

=========================== ================= ===================================================== ============
Test                        Source            Contents                                              Memory
                                                                                                    instructions
=========================== ================= ===================================================== ============
``top_spike_widths``        ``widths.S``      every load width, signed and unsigned, at aligned     1,319
                                              offsets and at each of 17 offsets across a page
                                              boundary, stores of every width across line and page
                                              boundaries read back at once, compressed loads and
                                              stores, loads to ``x0``, ``fence w,r`` and
                                              ``fence rw,rw``
``top_spike_copy``          ``copy.c``        fill and copy loops at every relative alignment,      10,966
                                              overlapping forward copies, signed sums of the copy
``top_spike_list``          ``list.c``        96-node shuffled linked list walked six times, with   5,080
                                              field updates and every third node unlinked
``top_spike_recursion``     ``recursion.c``   recursion 24 deep with a byte array and three words   7,911
                                              in every frame, and a Fibonacci call tree
``top_spike_alias16``       ``alias.c``       aliasing loop over 16 doublewords, seed ``0x16``      9,819
``top_spike_alias32``       ``alias.c``       the same over 32 doublewords, seed ``0x3203``         9,835
``top_spike_alias64``       ``alias.c``       the same over 64 doublewords, seed ``0x64c7``         9,867
``top_spike_amo``           ``amo.c``         90 rounds of all nine AMO functions in W and D        2,288
                                              forms on two lines, with plain, aq, rl and aqrl
                                              variants, operands of both signs, a store right
                                              before and loads right after AMOs of one address,
                                              and an AMO to ``x0``
``top_spike_lrsc``          ``lrsc.c``        60 rounds of LR/SC add loops in W and D forms with    1,409
                                              every aq and rl pairing, compare-and-swap loops,
                                              stores waiting ahead of the loops, an SC with no
                                              reservation and an SC to another line than its LR
``top_spike_fence``         ``fence.c``       120 rounds of message passing through a flag line,    3,874
                                              and stores and loads across twelve kinds of fence
=========================== ================= ===================================================== ============

The fence program uses ``fence`` with the sets ``w,w``, ``w,r``, ``rw,rw``,
``w,rw``, ``r,r``, ``r,rw``, ``rw,w``, ``o,i``, ``i,o``, ``iorw,iorw`` and
``ow,ir``, and ``fence.tso``. Those with W or O before and R after hold the
younger loads in verification.

The aliasing loop runs 700 rounds. Each round steps a 64-bit LCG and uses its
bits for the offsets of six stores (``sd``, ``sh``, ``sb``, two ``sw`` and a
second ``sd``) and eight loads (``lb``, ``lbu``, ``lh``, ``lhu``, ``lw``,
``lwu`` and two ``ld``) in a pool of ``GRANULES`` doublewords. Half of the
accesses take any alignment. Six loads read from 6 bytes below to 9 bytes above
the address of a store of the same round or of the round before, and the other
two read anywhere in the pool, so loads read bytes of recent stores at short and
varying distances. Inline assembly fixes the width and sign of every access.

Measurements of the aliasing programs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The aliasing tests add ``+spike_measure`` and print two ``MEASURE:`` lines and
the verdict of the re-execution target, which fails the test at 3% or more:

- ``loads behind a store not complete at issue: <k> of <m> (<p>%)`` counts the
  committed loads that read at least one byte whose youngest older store had an
  SSN above ``m_cmt_ssn_complete`` in the cycle the load last issued;
- ``re-execution: <n> of <m> committed loads (<p>%)`` divides
  ``cnt_rexe`` by ``cnt_load``, both read through the CSR port at the end.

The re-execution target of the specification is defined on these programs.

Re-execution causes
~~~~~~~~~~~~~~~~~~~

The monitor ``dv/monitor/bsk_reexec_monitor.sv`` is bound into ``bsk_lsu`` and
prints ``REEXEC:`` lines at the end of a run: every started re-execution with the
cause of its deciding stamp, and the reasons dispatch gave no prediction. It is
not part of any registered build. You add it to a run with a build of its own, for example::

  make run-top_spike_alias32 top_spike_alias32_BUILD=mon \
    'top_spike_alias32_FILES=$(TOP_TB_FILES) dv/monitor/bsk_reexec_monitor.sv'

The causes are: ``store_not_predicted`` (a store stamped the granule and the
load had no prediction), ``predictor_wrong`` (the load was predicted to another
store), ``predicted_not_forwarded`` (the stamp is the predicted store's, but the
load did not forward from it), row or tag alias, event, reset floor, and
``restart_stamp`` (a stamp written while verify restarted).

Baseline before byte-masked stamps (the same tests and seeds, with the monitor):

===================== ====== ============== ============= ========= ========= ==========
Test                  Cycles Re-executed    Behind a      Not       Predictor Predicted,
                                            pending store predicted wrong     not
                                                                              forwarded
===================== ====== ============== ============= ========= ========= ==========
``top_spike_alias16`` 84,287 1,007 of 5,600 19.55%        95        633       222
                             (17.98%)
``top_spike_alias32`` 70,409 793 of 5,600   18.62%        83        446       250
                             (14.16%)
``top_spike_alias64`` 61,751 677 of 5,600   17.52%        49        333       283
                             (12.09%)
``top_alias``         20,635 343 of 2,401   not printed   249       78        3
                             (14.29%)
===================== ====== ============== ============= ========= ========= ==========

The monitor counts a few more started re-executions than ``cnt_rexe`` (1,011,
798, 678 and 344), because it counts a decision that a rollback squashes before
the load is sent. The remaining causes were restart stamps (61, 17, 12 and 14)
and three event stamps. Cycles are those of the ``program done`` line.

With byte-masked stamps and training from every re-execution decided by a store
entry, which is the design as it stands (the same tests and seeds, with the
monitor; cycles against the baseline):

===================== ======== ============ ============= ========= ========= ==========
Test                  Cycles   Re-executed  Behind a      Not       Predictor Predicted,
                                            pending store predicted wrong     not
                                                                              forwarded
===================== ======== ============ ============= ========= ========= ==========
``top_spike_alias16`` 77,377   616 of 5,600 19.88%        110       480       6
                      (-8.2%)  (11.00%)
``top_spike_alias32`` 62,363   466 of 5,600 19.04%        76        367       7
                      (-11.4%) (8.32%)
``top_spike_alias64`` 60,905   349 of 5,600 17.29%        53        288       7
                      (-1.4%)  (6.23%)
``top_alias``         20,379   312 of 2,401 not printed   234       65        0
                      (-1.2%)  (12.99%)
===================== ======== ============ ============= ========= ========= ==========

The byte-masked stamps removed nearly every re-execution of a load next to a
store in its doubleword (``predicted_not_forwarded`` fell from 222, 250 and 283
to 6, 7 and 7), and the programs ran faster. What remains is mostly a load that
collided with a store younger than the predicted one, because the program's
random offsets make a different store the youngest to its bytes at each visit.
Of the stores not predicted, most had a store-PC candidate younger than the
load (95, 63 and 41), which a rollback leaves in the store-PC table. Restart
stamps gave 22, 12 and 5. The rate misses the target.

Two attempts to reach the target by delaying loads were measured and not kept,
because both slowed the programs. The first gave each load-PC entry a 2-bit
confidence, raised on each re-execution and decayed through an LFSR, and a load
with a confidence of 2 or more waited until its predicted store had completed
unless that store covered it (cycles against the baseline):

===================== ============== ===================== =============
Test                  Cycles         Re-executed           Re-executions
                                                           of delayed
                                                           loads
===================== ============== ===================== =============
``top_spike_alias16`` 87,283 (+3.6%) 486 of 5,600 (8.68%)  102
``top_spike_alias32`` 73,350 (+4.2%) 389 of 5,600 (6.95%)  71
``top_spike_alias64`` 67,827 (+9.8%) 298 of 5,600 (5.32%)  39
``top_alias``         23,572 (+14%)  295 of 2,401 (12.29%) 13
===================== ============== ===================== =============

Delayed loads seldom re-executed, but a load was delayed only from its second
failure and only while its store-PC candidate lay in the window, so most
re-executions still came from loads not delayed at that visit. The delays
replayed 12,268, 9,143 and 6,889 load results on the three programs. The second
attempt kept, per load PC, the shortest distance from ``ssn_older`` to a store
that had made it re-execute, and a delayed load waited for the younger of that
store and the predicted one. It gave 8.34% and 6.55% on ``top_spike_alias16``
and ``top_spike_alias32`` with 92,127 and 78,792 cycles (+9% and +12%).
``top_spike_alias64`` and ``top_alias`` were not run with it.

On the design as it stands, these tests were run with the monitor bound and
pass: ``top_spike_alias16``, ``top_spike_alias32``, ``top_spike_alias64``,
``top_alias``, ``top_stream`` (2.000 loads and 1.000 store per cycle),
``top_load_to_use`` (4 cycles), ``top_dsc_off_random``, ``top_dsc_off_timing``,
``top_split`` (SPLIT requests at most 2 cycles after their conditions),
``top_random``, ``top_mode_random``, ``top_ssbf_resize_replay``,
``top_csr_regs`` and ``top_ssn_wrap``, and the unit tests ``verify_random``, ``verify_wrap``,
``verify_sbuf_fill``, ``verify_atomic``, ``fwd_pred_random`` and ``csr_regs``.
These pass in the registered build as well: ``top_smoke``, ``top_fwd_hole``,
``top_cross_store``, ``top_replay_rollback``, ``top_double_rollback``,
``top_replay_snoop``, ``top_drain_race``, ``top_backpressure``, ``top_reset_mid``,
``top_s1_cross``, ``top_way_disable_replay``, ``top_atomic_random``,
``top_amo_fwd``, ``top_counters``, ``top_spike_copy``, ``top_spike_list`` and
``top_spike_widths``. The other tests of ``make test``, ``make formal`` and
``make synth`` were not run.

Generated loop programs
~~~~~~~~~~~~~~~~~~~~~~~

The second aliasing family is made of loops shaped like compiled code.
``scripts/gen_loop_program.py`` (Python 3, standard library only) draws one loop
from a seed and writes it as RISC-V assembly. When the source of a test in
``dv/top/test.mk`` reads ``loop:<seed>``, ``spike_trace.sh`` runs the generator
into ``build/spike/<test>/loop.S`` and prints its summary. The program is then
built with ``crt.S`` and ``link.ld`` and traced like the others. Generated
programs are not committed.

A loop body holds 40 to 120 instructions, and 42% to 55% of them are loads and
stores of 1, 2, 4 and 8 bytes, with signed and unsigned loads. Every address is a
base register plus an immediate, reaching one of these:

- slots of a 128-byte stack frame (spills and fills);
- fields of two record arrays, with records of 32 to 64 bytes, through ``s1``
  and ``s2``, which advance by the record size at the end of every iteration
  (``s1`` also reaches the record before);
- in-place counters in a 64-byte block, each bumped by a load, an ``addi`` and a
  store of the same word or doubleword;
- a 64-entry table of doublewords, for every eighth access, through an index
  masked from a loaded or computed value.

Accesses are naturally aligned except one in 32, rounded to whole accesses per
body with at least one. Most loads take one of the last 16 stores of the body
and read bytes of it, at its own width or another. About one load in eight
reads a field of the same 8-byte granule that misses the bytes of the store
(a sub-granule neighbour), and the rest read any slot. The iteration count is
set so that about 5,600 loads commit, as in the ``alias.c`` programs.

The generator replays the address pattern of the whole run and counts the loads
that read at least one byte written by one of the 16 stores before them in
program order. Table accesses count as not aliasing, because their index is
known only at run time. It draws bodies from the seed until one has at least
40% accesses, at least half of its loads aliasing, a sub-granule neighbour and
all four widths, and it fails after 100 draws. After Spike has run,
``scripts/loop_trace_check.py`` counts the same share on the trace, from the
addresses that Spike logged and the widths in the disassembly, table accesses
included. A share below 50% sets the status to ``SPIKE-FAIL``. The seeds are
fixed, and the table gives the generator's own figures for each (Python 3.11).
Body counts the instructions of the loop body, Aliasing is the share of loads that read
bytes of a recent store as the generator counts it, and Trace is the same share
as ``loop_trace_check.py`` found it on the Spike trace.

=================== ========== ==== ======== ========== ===== ======== ========
Test                Seed       Body Accesses Iterations Loads Aliasing Trace
=================== ========== ==== ======== ========== ===== ======== ========
``top_spike_loop1`` ``0x2a51`` 84   38       280        5,600 55.0%    60.1%
``top_spike_loop2`` ``0x3c07`` 48   25       350        5,600 81.2%    81.6%
``top_spike_loop3`` ``0x4e19`` 106  55       160        5,600 68.5%    68.7%
``top_spike_loop4`` ``0x5b62`` 67   35       267        5,607 76.1%    76.1%
``top_spike_loop5`` ``0x6d3e`` 72   37       243        5,589 91.2%    99.8%
``top_spike_loop6`` ``0x7f48`` 76   35       350        5,600 75.0%    81.1%
``top_spike_loop7`` ``0x8a95`` 115  61       160        5,600 54.3%    59.9%
``top_spike_loop8`` ``0x9c21`` 111  53       181        5,611 67.7%    67.9%
=================== ========== ==== ======== ========== ===== ======== ========

Re-execution on the loop programs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The loop tests carry ``+spike_measure`` and print the two ``MEASURE:`` lines of
the aliasing programs. ``scripts/reexec_table.sh`` prints the table below from
the logs of the last run of every row with ``+spike_measure``. It fails on a
missing log, a log without the re-execution or ``program done`` line, or a test
that did not pass. A family figure and the figure over all programs divide the
summed ``cnt_rexe`` by the summed ``cnt_load``. The target of under 3% is missed
by both families and over all programs.

Measured with ``make run-top_spike_<name>`` for each of the eleven tests on this
tree, two at a time (the same tests and seeds as ``make test``):

===================== ======= ================= ==============
Test                  Cycles  Re-executed       Behind a
                                                pending store
===================== ======= ================= ==============
``top_spike_alias16`` 77,315  632 of 5,600      19.84%
                              (11.29%)
``top_spike_alias32`` 64,693  468 of 5,600      18.93%
                              (8.36%)
``top_spike_alias64`` 57,216  366 of 5,600      17.80%
                              (6.54%)
``top_spike_loop1``   22,700  132 of 5,605      55.11%
                              (2.36%)
``top_spike_loop2``   31,198  256 of 5,605      43.89%
                              (4.57%)
``top_spike_loop3``   22,872  351 of 5,605      50.15%
                              (6.26%)
``top_spike_loop4``   22,083  172 of 5,612      60.35%
                              (3.06%)
``top_spike_loop5``   14,249  88 of 5,594       82.95%
                              (1.57%)
``top_spike_loop6``   45,715  511 of 5,605      53.27%
                              (9.12%)
``top_spike_loop7``   15,737  191 of 5,605      57.09%
                              (3.41%)
``top_spike_loop8``   24,423  369 of 5,616      56.36%
                              (6.57%)
``alias.c`` family    199,224 1,466 of 16,800
                              (8.73%)
loop family           198,977 2,070 of 44,847
                              (4.62%)
All eleven programs   398,201 3,536 of 61,647
                              (5.74%)
===================== ======= ================= ==============

Cycles are those of the ``program done`` line. Two loop programs meet the
target (``top_spike_loop1`` and ``top_spike_loop5``) and six miss it.

The same eleven tests were run again with the re-execution monitor bound, each
with ``_BUILD=mon`` and the monitor added to its files as shown under
Re-execution causes. Every figure above came out unchanged. The monitor counts
started re-executions, so its totals sit a little below ``cnt_rexe``:

=================== ======= ========= ========= ========= ========= ======= =======
Test                Started Not       Predictor Predicted Row or    Event   Restart
                            predicted wrong     not       tag alias         stamp
                                                forwarded
=================== ======= ========= ========= ========= ========= ======= =======
``top_spike_loop1`` 126     57        2         0         17        1       49
``top_spike_loop2`` 237     60        30        0         65        0       82
``top_spike_loop3`` 348     71        91        0         4         0       182
``top_spike_loop4`` 159     56        16        0         18        0       69
``top_spike_loop5`` 80      58        4         0         2         0       16
``top_spike_loop6`` 479     112       23        246       58        1       39
``top_spike_loop7`` 175     72        23        0         12        1       67
``top_spike_loop8`` 361     93        52        168       15        3       30
Loop family         1,965   579       241       414       191       6       534
``alias.c`` family  1,461   220       1,177     28        5         0       30
=================== ======= ========= ========= ========= ========= ======= =======

No re-execution had the reset floor as its cause, apart from one in
``top_spike_alias16``. The loop family re-executes for other reasons than
``alias.c``. Restart stamps are 27% of its re-executions against 2% there, and
the predictor is wrong in 12% of them against 81%, as expected of a loop in
which each load PC meets the same store PC at every iteration.
``top_spike_loop6`` and ``top_spike_loop8`` re-execute 246 and 168 loads whose
stamp is the predicted store's while the load did not forward from it, and none
of those returned a different value. Row and tag aliases (191) never changed a
value either. The loads with no prediction mostly had a store-PC candidate not
older than the load (367 of 579) or an untrained load PC (178).

Store-set prediction
~~~~~~~~~~~~~~~~~~~~

With the store-set predictor and delayed loads, every program meets the target.
Each test was run as ``make run-top_spike_<name>`` with ``_BUILD=mon`` and the
re-execution monitor added to its files, as shown under Re-execution causes. The
monitor only observes, and ``make run-top_spike_loop6`` without it gave the same
figures. The cycles before are those of the table above:

===================== ============= ====== ======= ============= =======
Test                  Re-executed   Rate   Cycles  Cycles before Change
===================== ============= ====== ======= ============= =======
``top_spike_alias16`` 23 of 5,600   0.41%  95,609  77,315        +23.7%
``top_spike_alias32`` 20 of 5,600   0.36%  94,831  64,693        +46.6%
``top_spike_alias64`` 15 of 5,600   0.27%  95,502  57,216        +66.9%
``top_spike_loop1``   90 of 5,605   1.61%  28,460  22,700        +25.4%
``top_spike_loop2``   111 of 5,605  1.98%  30,122  31,198        -3.4%
``top_spike_loop3``   109 of 5,605  1.94%  27,252  22,872        +19.2%
``top_spike_loop4``   90 of 5,612   1.60%  37,882  22,083        +71.5%
``top_spike_loop5``   53 of 5,594   0.95%  15,402  14,249        +8.1%
``top_spike_loop6``   141 of 5,605  2.52%  43,534  45,715        -4.8%
``top_spike_loop7``   109 of 5,605  1.94%  18,455  15,737        +17.3%
``top_spike_loop8``   75 of 5,616   1.34%  25,531  24,423        +4.5%
``alias.c`` family    58 of 16,800  0.35%  285,942 199,224       +43.5%
loop family           778 of 44,847 1.73%  226,638 198,977       +13.9%
All eleven programs   836 of 61,647 1.36%  512,580 398,201       +28.7%
===================== ============= ====== ======= ============= =======

The delay is paid in cycles. A delayed load waits until its set's youngest store
has been written into the L1, and in the ``alias.c`` programs, which draw their
aliasing anew at every visit, most loads of a set wait at most visits. The
re-execution causes that the monitor gives for the same runs:

=================== ======= ========= ========= ========= ======= =======
Test                Started Not       Predictor Row or    Event   Restart
                            predicted wrong     tag alias         stamp
=================== ======= ========= ========= ========= ======= =======
``top_spike_loop1`` 82      19        0         33        0       30
``top_spike_loop2`` 103     15        0         62        3       23
``top_spike_loop3`` 103     31        1         19        5       47
``top_spike_loop4`` 85      18        0         25        0       42
``top_spike_loop5`` 45      24        0         0         0       21
``top_spike_loop6`` 129     17        0         97        1       14
``top_spike_loop7`` 86      29        0         20        0       37
``top_spike_loop8`` 70      35        3         19        0       13
Loop family         703     188       4         275       9       227
``alias.c`` family  53      26        10        4         5       8
=================== ======= ========= ========= ========= ======= =======

No re-execution had its stamp from the predicted store while the load did not
forward from it (414 before). Why those went away with store sets was not
traced. Every load with no prediction had an untrained PC. A first version
without the fallback to ``ssn_older`` left 93 loads of ``top_spike_loop6`` with
a trained set that held no instance (4.21% in 43,198 cycles). Whether rollbacks
or merges emptied those sets was not traced either. The
remaining causes are outside the predictor. Row and tag aliases come from the
SSBF size, and restart stamps come from stores that verified past a load before
verification restarted at it. A restart stamp no longer trains the predictor,
but the load is still re-executed, because the filter keeps no older stamp for
the bytes and the SSBF invariant allows no other decision.

``SYNTH_UNITS=bsk_fwd_pred SYNTH_JOBS=1 make synth`` gives 90,030 cells
(16,438.7 um^2) for ``bsk_fwd_pred`` with 20 ``fakeregfile_128x64`` macros, of
which 8,342 cells are flops, and a worst setup slack of +557.3 ps at 3.0 ns on
its own. The RTL was that of this change before the unused bits of the training
stamp and the rollback span were dropped. The unit was 96,869 cells before, and
the aim of 40,000 cells is missed. Which tables take the logic was not broken
down. The run's stitched step stopped because the other units were not
synthesized in it.

``fwd_pred_random`` checks the predictor against a model of the set tables
written from the interface rules: the two instances per set and their update in
slot order, the merge rule, the training drop for a restart stamp or a reused
stamp entry, the confidence, the decay (with ``BSK_PRED_DECAY_W`` set to 8, so a
period is 256 committed loads), the rollback invalidation above ``ssn_verify``,
the SSBF reset, flushes, prediction off, the fallback to ``ssn_older`` and the
wait marks read by LQ index. The model follows the interface rules and is part of
the same change as the RTL. ``pipe_load`` gives a fixed random quarter of the LQ
entries a wait mark and checks that a marked load whose predicted store touches none of its bytes
replays with wake COMPLETE on that store, with DSC on. ``csr_regs`` checks
``cnt_dlay`` at ``0x7E1`` and that ``0x7E0`` is not assigned. At the top level,
``top_counters`` checks ``cnt_dlay`` exactly, and ``top_pred_sets`` checks which
loads are delayed, also with DSC off and under SSBD. The same unit test also
binds the separate model ``bsk_fwd_pred_model``, described with
``top_pred_sets``.

Measurements
------------

Figures are printed as ``MEASURE:`` lines. A figure measured against a target
gets a ``MEASURE: target`` line with PASS or MISS, and a miss fails the test
after every figure has been printed. A test whose target is missed stays in the
suite and is listed in ``dv/known_issues.txt``. A figure reported beside the
target gets no verdict.

====================== ========================== ==============================================
Line                   Test                       Target
====================== ========================== ==============================================
``throughput_stream``  ``top_stream``             2 loads and 1 store per cycle
``throughput_random``  ``top_stream_random``      reported beside the target
``throughput_table``   ``top_stream_table``       2 loads and 1 store per cycle
``throughput_store``   ``top_stream_store``       1 store per cycle
``miss_stream``        ``top_miss_stream``,       1 line per 2 response beats (0.5 per cycle)
                       ``top_miss_stream_now``,
                       ``top_miss_stream_skew``,
                       ``top_miss_stream_mshr``
``miss_stream_dirty``  ``top_miss_stream_dirty``  1 line per 2 response beats (0.5 per cycle)
``load_to_use_cycles`` ``top_load_to_use``        4 cycles
``reexec_rate``        ``top_alias``              reported beside the target
``re-execution``       ``top_spike_alias*``,      under 3% of committed loads, on each program
                       ``top_spike_loop*``
``mode change``        every mode test            store-buffer drain time at arrival plus 64 cycles
====================== ========================== ==============================================

The mode change line is printed for each kind of change, with the longest
latency and the bound of that change. A change over its bound fails the test.

The throughput and miss-stream verdicts compare the counts of the window, so a
stream passes only at exactly the target rate or above it (for example, 3,000
loads and 1,500 stores in a window of 1,500 cycles). The load-to-use verdict
passes at 4 cycles or fewer.

The re-execution target is judged on each aliasing program on its own, not over
its family. The requirements name the programs, and a figure over a family could
hide a program above 3% behind the others. A program under the target is also
under it in any family sum, so this reading never passes what the family reading
would fail.

Throughput is counted from commits between 40% and 90% of the committed loads
(of the committed stores in a program without loads), after the warm-up misses.

The miss streams are rated by line fills instead. The testbench notes the cycle
of every Data beat that completes a line of a ReadShared request on the
response channel, and the fill window runs from the fill of the line at 40% of
those lines to the fill of the line at 90%. Every line takes two Data beats, so
this figure can never exceed 0.5 lines per cycle. The committed loads of the
commit window are printed beside it as ``committed_loads_per_cycle``, without a
verdict, because commit can catch up on a backlog of loads that already hold
their data and then runs faster than the channel. The test fails when fewer
ReadShared lines are filled than the program has loads. The other counts of
the miss streams (bank losses, misses, replays, Writebacks, re-executions and
the buffer holding time) are still taken over the commit window.
The stream tests also print, for that window, the loads that lost their data
bank to the drain, the L1 misses and the load replays by wake condition. The
re-execution rate is ``cnt_rexe`` over ``cnt_load``,
both read through the CSR port.

The dirty miss stream is held to the same target as the clean one and prints
two bounds beside its figure, without a verdict. The response channel carries
two Data beats and a WritebackAck for every line, so it allows 1 line per 3
cycles. The writeback buffer allows its entry count divided by the mean time an
entry is held, which is the sum over the window of the entries held in each
cycle divided by the Writebacks sent. The miss streams also print the loads
that were re-executed in the window.

``top_miss_stream_mshr`` is judged by the same fill window and verdict, 240
lines from the fill of line 192 to that of line 432 in at most 480 cycles. Two
figures are printed beside it without a verdict, over the whole run. The
longest run of MSHR replays counts the REPLAY results with wake MSHR that one
load gets in a row, and any other result of that load ends its run. The longest
commit stall is the longest time in which ``m_cmt_lq_ptr`` stood still while
the LQ held a dispatched load that had not committed. The specification gives
no bound on how often a load may be refused an MSHR, so neither figure has a
target.

Store drain
~~~~~~~~~~~

The monitor ``dv/monitor/bsk_drain_monitor.sv`` is bound into ``bsk_lsu`` and
counts, over the throughput window of ``tb_top``, the cycles in which dispatch
was held and for which queue, the store-buffer fill and the cycles of each drain
lane. It prints ``DRAIN:`` lines at the end of the run. It is not part of any
registered build and runs under ``tb_top`` only, because it takes the window
from the testbench. You add it to a stream test with a build of its own::

  make run-top_stream_table top_stream_table_BUILD=drainmon \
    'top_stream_table_FILES=$(TOP_TB_FILES) dv/monitor/bsk_drain_monitor.sv'

On ``top_stream_table`` it gave the counts below on the pipelined lanes, with
the store buffer taking a store in the cycle its head entry retires. The
figures of the same run are 1.956 loads and 0.978 stores per cycle.

============================================== ==========================
Count                                          ``top_stream_table``
============================================== ==========================
Window                                         1,534 cycles
Dispatch held for SQ space                     17 cycles
Dispatch held for LQ space or a rollback       0 cycles
Verified stores not yet complete, on average   103.3
Store-buffer entries, average and lowest       5.26 and 3
Store-buffer full                              41 cycles
Store-buffer entries started by the lanes      1,508 (0.983 per cycle)
Lane cycles in a lookup                        754 (lane 0), 754 (lane 1)
Lane cycles with the word write refused a bank 203 (lane 0), 298 (lane 1)
Lane cycles with all four slots taken          2 (lane 0), 0 (lane 1)
Lane cycles with over two words left           0 (lane 0), 4 (lane 1)
============================================== ==========================

Every store of the stream goes to a random line, so each one takes its own
store-buffer entry and its own control-pipe lookup. The lanes take their turns
in the control pipe one after the other, so the drain starts at most one entry
per cycle, which is the demand of the stream. A word that loses its bank to a
load delays only the writes of its lane, and the lanes catch up when the
banks are free. What is left of the loss comes from cycles in which no lane can
take its turn, and from cycles in which the store buffer is full, because the
buffer takes at most one store per cycle from the SQ.

Drain measurements
~~~~~~~~~~~~~~~~~~

These figures were measured on the pipelined lanes with the kept MSHR entry,
from the logs of ``make run-<test>`` on commit af9d9f5, whose RTL and
top-level testbench this tree keeps. A first version of the lanes, whose store
buffer took a store only after its head entry had retired, gave 1.945 loads
and 0.972 stores per cycle on ``top_stream_table``.

================================ ================================== ================================
Test                             Figure                             Target
================================ ================================== ================================
``top_stream_table``             1.997 loads and 0.998 stores per   2 loads and 1 store per cycle
                                 cycle, 14 loads lost a bank
``top_stream``                   1.992 loads and 0.996 store per    2 loads and 1 store per cycle
                                 cycle
``top_stream_store``             1.000 store per cycle              1 store per cycle
``top_load_to_use``              4 cycles                           4 cycles
``top_miss_stream``              0.500 lines per cycle, 0.563       0.5 lines per cycle
                                 committed loads per cycle
``top_miss_stream_dirty``        0.257 lines per cycle, 0.346       0.5 lines per cycle
                                 committed loads per cycle, bounds
                                 0.333 (response channel) and 0.306
                                 (writeback buffer)
``top_miss_stream_now``          0.500 lines per cycle, 0.645       0.5 lines per cycle
                                 committed loads per cycle, 70 NOW
                                 replays in the window, at most 3
                                 in a row of one load
``top_miss_stream_skew``         0.500 lines per cycle, 0.563       0.5 lines per cycle
                                 committed loads per cycle, 76 NOW
                                 replays in the window, at most 3
                                 in a row of one load
``top_stream_random``            0.104 loads and 0.052 stores per   reported beside the target
                                 cycle
================================ ================================== ================================

Committed loads run ahead of the fills in the commit window of the miss
streams, because commit catches up there with loads whose data came early, so
only the fill figure is judged against the target.

Test plan
---------

======================================= =========================================== =================================
Feature                                 Tests                                       Cover points
======================================= =========================================== =================================
dispatch, LQ pointers, SSNs, markers    all                                         ``c_disp_stall``,
                                                                                    ``c_disp_full_group``
checkpoint limit and ``ckpt_full``      ``top_random``, ``top_ssn_wrap``            (core model count)
prediction and indexed forwarding       ``top_fwd_hole``, ``top_alias``             ``c_ldr_wake_store``
store sets, delayed loads, decay        ``top_pred_sets``, ``fwd_pred_random``,     ``cnt_dlay``, model counts
                                        ``top_counters``
byte-masked SSBF stamps, training       ``top_spike_alias*``, ``top_alias``,        ``REEXEC:`` monitor lines,
source                                  ``verify_random``, ``verify_wrap``          ``bsk_ssbf_sva`` byte shadow
load pipes, split accesses              ``top_random``, ``top_cross_store``         ``c_ldr_status_<status>``
replay and wake conditions              ``top_random``, ``top_alias``               ``c_ldr_wake_<wake>``,
                                                                                    ``c_wake_two_stores``,
                                                                                    ``c_fill_wake``
store address and data ports            all                                         ``c_sta_std_same_ssn``,
                                                                                    ``c_sta_stall``
load issue squashed by a rollback and   ``pipe_load`` (three rollback cases, and    ``a_unallocated_dropped``,
taken after it, behind a second part or random rollbacks over the waiting issue)    ``a_exe_allocated``, no lookup or
re-executions, and a re-execution of an                                             result outside the LQ range
entry not allocated
page, access or bus-error fault of the  ``pipe_load`` (four split cases)            tval of the faulting part,
second part of a split load, uncached                                               misaligned fault at the load's
second part                                                                         address
store-address issue of a squashed store ``pipe_store`` (three kept-issue cases)     ``a_undispatched_dropped``, every
taken after the rollback, at once or                                                lookup for a dispatched SSN, no
after a walk, or withdrawn                                                          SQ write of the squashed store
split store whose second part faults,   ``pipe_store`` (split second-part faults)   five faults with the tval of the
across a page or at a denied word                                                   second part
inside one page
SSBF verification and re-execution      ``top_alias``, ``top_fwd_hole``             ``c_rbq_mismatch``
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
Sv39 and Sv48, every page size, ASIDs,  ``top_vm_sv39``, ``top_vm_sv48``            ``c_ldr_wake_tlb``, context
global pages, walker                                                                switches (``tb_top`` covers)
page, access and misaligned faults,     ``top_vm_faults``, ``top_vm_sv39``          ``c_ldr_status_fault``,
FAULT request and trap                                                              ``c_rbq_fault``, traps
PMP at region edges, PMA                ``top_vm_faults``, ``top_vm_pma_gap``       traps with cause 5 and 7
misaligned device store                 ``top_vm_pma_gap``                          traps with cause 6
DTLB with more pages than entries       ``top_vm_many_pages``,                      extra pages drawn
                                        ``top_vm_many_pages_sv48``
walk answers kept for parts issued      ``dtlb_unit`` (late faults of 3 and 6        walks in program order, one
again late, oldest walk first           parts, late split faults)                   round of reissues, no new walk
more waiting parts than wait slots      ``dtlb_unit`` (12 parts)                    oldest part faults first
waiting parts across a flush, a         ``dtlb_unit``                               each part faults within two
``satp`` change, a reset, a rollback                                                rounds, ``a_claim_busy``
translation pinned for a waiting part   ``dtlb_unit``                               ``a_pin_kept``, hit after 63
                                                                                    other installs
store at each end of a rollback's SSN   ``dtlb_unit``                               kept store walks and is woken,
range, its SSN reused by a split store                                              no slot left busy
split with a first part that waits for  ``dtlb_unit``, ``top_vm_cross_first``       ``a_first_hit_answered``, no
a slow walk or faults at the walk while                                             slot left busy, split parts
its second part hits                                                                counted
leaf over entries or a faulted page of  ``dtlb_unit`` (overlapping leaves)          walks and PAs of the pages
a page table changed without SFENCE.VMA                                             under each leaf, fault slot
                                                                                    turned DONE
walker answer with the reserved code    ``dtlb_unit`` (reserved walker answer),     ``a_reserved_no_install``,
3 over a leaf that would translate      ``top_vm_walk_reserved``                    traps with cause 5 and 7,
                                                                                    a miss after the squash
wait slots given up at the final answer ``dtlb_unit`` (answered parts)              ``a_answer_frees``, no slot left
(LQ result or SQ address write), also                                               busy, a younger store takes a
by a split store whose first part                                                   slot and faults
faulted and second part missed
reset while translated parts wait       ``top_vm_reset_mid``                        (reference model)
FENCE and device stores, fence o,r      ``top_fence``                               held loads, device writes
all MSHRs busy                          ``top_mshr_full``                           ``c_ldr_wake_mshr``
device store and load with all MSHRs    ``top_mshr_full_device``                    ``c_mshr_full_uncached``
busy
writeback buffer full with snoops       ``top_wbb_full``                            most open writebacks,
                                                                                    snoops with the buffer full
line marks of evictions                 ``l1d_unit`` (row write of every eviction   ``c_evict_unmarked``,
                                        against its own model of reads, forwards    ``c_marks_advance``,
                                        and store writes),                          ``c_marks_store``
                                        ``top_miss_stream_dirty``, ``top_random``,
                                        ``top_resv_refetch``
read of a line in the cycle of its      ``l1d_unit_marks_watch``                    ``a_unmarked_no_reader``, read
row-written eviction, its next copy                                                 granted in the eviction cycle,
evicted unread while the reader is live                                             next copy evicted without a row
                                                                                    write
read that the lookup cancels in the     ``l1d_unit_marks_cancel``                   ``a_unmarked_no_reader``, read
cycle after its line's row-written                                                  granted and cancelled after the
eviction, the next copy evicted unread                                              eviction, next copy evicted
while that load is live                                                             without a row write
drain entry against fills and snoops    ``top_drain_race``                          own bytes shown early
AMO or SC while drain lane 0 releases   ``l1d_unit_atomics``                        AMOs, SCs passed and failed,
its last entry                                                                      atomics with lane 0 releasing
snoop between the two passes of a way   ``l1d_unit_flush_race``                     evict passes that found another
flush                                                                               line
refused-read mark of a load that does   ``l1_banks_mark``,                          ``a_mark_freed_0``,
not come back, its pipe idle on the     ``top_vm_pma_gap_s1012``                    ``a_mark_freed_1``, end of the
marked word                                                                         fill hold
snoop right behind the last beat of a   ``top_fill_snoop``                          snoops right behind the last
fill                                                                                beat
rollback behind completed stores with   ``top_replay_snoop``                        rollbacks behind completed
snoops during replay                                                                stores, snoops during replay
store completed after a younger store   ``top_replay_snoop_7015``,                  ``a_complete_visible``
to its byte is in the L1                ``top_replay_snoop_7008``, ``sb_unit``
                                        (phase ``overwrite``)
split store whose second part lies on   ``sb_unit`` (phase ``page split``)          ``a_complete_visible``
another page, beside the watched byte
and on it
error on a read and on an ownership     ``top_bus_error``                           traps, dropped stores
request
error of an MSHR whose wake waits       ``mshr_unit`` (six directed cases)          ``a_wake_error``, error record
behind another while its line is                                                    looked up after the refill
requested again
MSHR entry kept for the oldest refused  ``mshr_unit_keep`` (34 directed cases)      answer of every miss, lane,
load, its holder chosen by age across                                               hint and uncached request,
the LQ wrap and a moving commit point                                               ``m_wake_mshr_free`` and
and known by LQ index and line, the                                                 ``miss_kept`` in every cycle
hint and the second miss of a pair held                                             against a model of the busy
back, a pair with one miss on the kept                                              count and the kept entry, free
line allocated, lanes and uncached                                                  cycles counted from the cap to
requests not held back, its end by the                                              the end of the limit
line, the limit and reset, and a load
refused as it ends, a refused drain
lane as holder ahead of a load holder
and of an older load, against a load
in the cycle a fill frees an entry and
against a second lane, and its end by
its own request, the limit and a count
started again by a new refusal
reset with MSHRs busy                   ``top_reset_busy``                          ``a_reset_outputs``
reset on an open Writeback or snoop,    ``top_reset_error_*``                       resets by kind of moment
on an Error answer or a line answer
one-cycle reset on a held rollback      ``top_reset_rbq_short``,                    ``a_rbq_hold``, resets by kind
request or on cluster traffic           ``top_reset_error_short``                   of moment
squashed load and store-address issue   ``top_kept_random``, ``top_kept_drain``,    rollbacks over a refused issue,
kept over its rollback and taken after  ``top_kept_vm``                             squashed issues taken after the
it                                                                                  rollback (``tb_top`` covers)
late older store address while younger  ``top_sta_hang``, ``top_sta_hang_random``   store-address offers held no
faulting parts hold every DTLB wait                                                 longer than ``+sta_wait_limit``,
place                                                                               traps of every faulting access
tval of a fault in either part of a     ``top_split_tval``, ``top_vm_cross_first``  second-part faults with the tval
split load or store                                                                 of the part (``tb_top`` covers)
split access that reaches I/O, with     ``top_split_io``                            traps and load values by shape
the other part good or faulting                                                     and by context (``split io``)
hit load issued again at once after a   ``top_miss_stream_now``,                    longest run of NOW replays of
NOW replay during a fill stream         ``top_miss_stream_skew``                    one load
load issued again at once after an      ``top_miss_stream_mshr``                    longest run of MSHR replays of
MSHR replay while fills free MSHRs                                                  one load, longest commit stall
refused load miss that holds the kept   ``pipe_kept`` (30 directed cases, random    MSHR wakes turned NOW, splits
MSHR, alone or as either part of a      kept answers and stray pulses),             decided by the kept second part,
split load, with kept pulses outside    ``pipe_load`` (LQ index of every miss       kept pulses ignored by kind of
its S4 cycle or beside other results    request), ``pipe_result`` (final results    result, miss requests by part
                                        under kept pulses)
ordering over crowded sets across LQ    ``top_order_random_*``                      LQ wraps, Writebacks, snoops,
wraps, with fills, evictions, snoops,                                               way flushes, SC results
way flushes and LR/SC
second review S1                        ``top_s1_cross``                            own bytes shown early
mode writes under core rules 1 to 3     every mode test                             ``[modes] covers:`` lines
SSBD, prediction off and flush          ``top_mode_random``, ``top_split``,         SSBD loads checked and replayed,
                                        ``top_mode_latency``                        predictions checked off
DSC off and SPLIT rollbacks             ``top_dsc_off_random``, ``top_split``       SPLIT requests
SQ slot of a completed AMO taken by a   ``top_amo_slot``, ``sb_unit`` (phase        ``a_fill_not_complete``, probe
younger store under DSC off (SQ-1)      ``atomic ahead``)                           load against the model
every kind of change during replay      ``top_mode_replay``                         ``c_mode_<kind>_replay``, changes
                                                                                    during replay by kind
SSBF resize or hash during replay with  ``top_ssbf_resize_replay``,                 changes during replay with 8
a full store buffer                     ``top_ssbf_resize_replay_slow``,            or more store lines to drain
                                        ``top_ssbf_resize_replay_first``
way disable during replay with a full   ``top_way_disable_replay``,                 as above, way flushes
store buffer                            ``top_way_disable_replay_first``
way disable of dirty ways               ``top_way_dirty``, ``top_way_dirty_first``  lines written back per set,
                                                                                    dirty lines that way disables
                                                                                    had to write back
way disable of a reserved line          ``top_way_resv``                            SCs failed after a way flush,
                                                                                    SCs that kept their reservation
mode writes under ``FLUSH_BUSY``        ``top_way_overlap``                         writes under ``FLUSH_BUSY``
SSBD without an MSHR                    ``top_ssbd_miss``                           probe line requests checked
MSHR cap                                ``top_mshr_cap``                            cycles under a cap, most open
design review R7: change latency with   ``top_mode_latency``                        changes with a full store
a full store buffer, an outstanding                                                 buffer, with a miss, polled
miss, and a polling loop
every event counter, two events in one  ``top_counters``                            two events of one kind in a
cycle                                                                               cycle, FAULT and REFETCH
                                                                                    requests, mid-test reads
AMO and SC to pages without W or with D ``top_atomic_random``,                      page faults of an AMO or SC,
clear, Sv39 and Sv48                    ``top_atomic_random_sv48``                  context switches
snoop answer bound on a drain lock and  ``top_snoop_hold``                          snoops of a draining line,
at the end of the reservation hold                                                  reserved-line snoops held 40
                                                                                    cycles or more
AMO functions, W and D, atomicity       ``top_atomic_random``, ``top_amo_snoop``    snoops while performed
LR/SC reservation, stolen reservation,  ``top_sc_stolen``, ``top_lrsc_contend``,    failed and successful SCs,
forward progress                        ``top_atomic_random``                       loop retries
AMO or SC never forwards (R2)           ``top_amo_fwd``                             failed SCs with a younger load
SFENCE.VMA refetch (R5), walk across    ``top_sfence_walk``                         refetches, walks open at a flush
a flush (S5)
performed and committed apart, error    ``top_uc_error``, ``top_amo_error``,        rollbacks while performed,
result, rollback while performed (R6)   ``top_uc_rollback``, ``top_atomic_random``  silent performed operations,
                                                                                    traps
interrupts around a performed device    ``top_uc_irq``                              interrupts before and after
load (S3)
AMO that misses behind a full store     ``top_amo_miss_sbfull``                     most committed stores ahead of
buffer                                                                              an AMO
single-hart programs against Spike      ``top_spike_*``                             (Spike checks)
======================================= =========================================== =================================

``tb_top`` prints the cover counts of the directed tests in ``[tb] covers:``
lines. A translation test fails when it traps nowhere or switches context fewer
than twice, and each directed test fails when its own count stays at zero
(most open writebacks below the buffer size, 8, for ``top_wbb_full``).

Cover points are collected with ``--coverage-user``. They are not read by the
tests themselves.

``pipe_kept`` runs the ``pipe_load`` testbench with ``+kept``. Its directed
cases hold one MSHR on one line and allow no other, so a miss on any other line
is refused, and they drive ``m_l1_s4_kept`` in chosen cycles after the issue. A
refused miss must replay with wake NOW when the pulse falls in its S4 cycle, and
with wake MSHR when the pulse comes a cycle early or late. In the random phase
half the refused misses are kept and a stray pulse comes in a tenth of the
cycles. Neither may change a DATA, FILL, fault, DEFER, forwarded or re-executed
result. A split load whose first part misses the DTLB is expected to replay with
wake TLB even when its second part holds the kept MSHR. The microarchitecture
(Split loads) ranks a DTLB miss of the first part above every replay, and its
MSHR allocation section does not say that the kept entry changes that order.

Features at the top level
-------------------------

The table gives every feature of the interface specification and of the
requirements with the top-level tests that exercise it. It was drawn from the
test programs, ``dv/top/tests.txt`` and the logs of the tests, not from the RTL.
Where it says "every test", the core model, the reference model or a bound
checker checks the feature in every top-level test. The corner cases of the
requirements are in the test plan above with their cover points.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Feature
     - Top-level tests
   * - Dispatch of two LQ slots and one SQ slot per cycle, LQ pointers, SSNs,
       ``ssn_older`` and checkpoint markers
     - every test
   * - Checkpoint limit of 128 LQ or 64 SQ operations, ``s_disp_ckpt_full``
     - ``top_random``, ``top_ssn_wrap``
   * - Prediction two cycles after dispatch, hit only in (``ssn_complete``,
       ``ssn_older``]
     - every test
   * - Indexed forwarding, a load and its store in one checkpoint with an SSBF
       hole
     - ``top_fwd_hole``, ``top_alias``
   * - No forwarding from an AMO or SC
     - ``top_amo_fwd``
   * - Two load pipes by LQ parity, results four cycles after issue, five for a
       split access
     - every test, ``top_load_to_use``
   * - Misaligned loads and stores split at 8 bytes, across lines and pages,
       with translation
     - ``top_random``, ``top_cross_store``, ``top_s1_cross``, ``top_vm_sv39``
   * - Wake conditions NOW, STORE, COMPLETE, FILL, TLB and MSHR
     - ``top_random``, ``top_alias``, ``top_vm_sv39``, ``top_mshr_full``,
       ``top_ssbd_miss``
   * - Store address and data issued apart or in one cycle, store wake
       broadcast
     - every test
   * - Store whose address faults, FAULT request at verification
     - ``top_vm_faults``
   * - Horizon, wrong paths and random rollbacks, two rollbacks in two cycles
     - ``top_random``, ``top_double_rollback``
   * - SSBF lookup, re-execution and MISMATCH requests
     - ``top_alias``, ``top_replay_snoop``, ``top_drain_race``
   * - SSN wrap with stores in flight and the conservative SSBF reset
     - ``top_ssn_wrap``
   * - Decoupled completion past the oldest checkpoint, split store completing
       in two parts
     - every test, ``top_cross_store``
   * - Silent replay from the LQ, rollback during replay, rollback behind
       completed stores with a snoop during replay
     - ``top_replay_rollback``, ``top_double_rollback``, ``top_replay_snoop``
   * - Store buffer drain in order, coalescing, drain against fills and snoops
     - ``top_stream_store``, ``top_drain_race``, ``top_snoop_hold``
   * - L1 misses with every MSHR busy, writeback buffer full, reset with MSHRs
       busy
     - ``top_mshr_full``, ``top_mshr_full_device``, ``top_wbb_full``,
       ``top_reset_busy``
   * - Snoop right behind the last beat of a fill
     - ``top_fill_snoop``
   * - Cluster channels under backpressure, snoops from other agents, responses
       withheld behind a snoop
     - ``top_backpressure``, ``top_random``, ``top_*_withhold``
   * - Snoop answer within 160 cycles, on a drain lock and at the end of the
       reservation hold
     - ``top_snoop_hold``, every test (``bsk_l1d_sva``)
   * - Error on a line read (load access fault) and on the ownership request of
       a committed store (``BUS_ERROR``, ``m_err_irq``)
     - ``top_bus_error``
   * - Sv39 and Sv48, pages of 4 KiB, 2 MiB, 1 GiB and 512 GiB, ASIDs, global
       pages, privilege, MPRV and MPP, SUM and MXR
     - ``top_vm_sv39``, ``top_vm_sv48``
   * - DTLB replacement with more pages in use than its 48 entries
     - ``top_vm_many_pages``, ``top_vm_many_pages_sv48``
   * - Page faults, walker faults, misaligned superpage, PMP at region edges
     - ``top_vm_faults``, ``top_vm_sv39``
   * - Progress of loads that fault at the walk on different pages while the
       core issues woken loads late
     - ``top_vm_fault_group3``, ``top_vm_fault_group6``
   * - Page-crossing loads and stores whose first page walks slowly or faults
       while the second page translates, woken loads issued late, and a reset
       under that traffic
     - ``top_vm_cross_first``, ``top_vm_reset_mid``
   * - PMA access fault between the I/O range and cacheable memory, misaligned
       device store
     - ``top_vm_pma_gap``
   * - Walker answer with the reserved code, taken as an access fault
     - ``dtlb_unit``, ``top_vm_walk_reserved``
   * - Walk reply discarded after a ``satp`` change or an SFENCE.VMA flush
     - ``top_vm_sv39_stale``, ``top_sfence_stale``
   * - SFENCE.VMA (all, by address, by ASID) with REFETCH, walk in flight at
       the flush
     - ``top_sfence_walk``, ``top_sfence_stale``, ``top_atomic_random``
   * - Every AMO function in W and D form, performed at the commit point
     - ``top_atomic_random``, ``top_amo_snoop``
   * - LR/SC, reservation stolen by a snoop, contention, reservation hold
     - ``top_sc_stolen``, ``top_lrsc_contend``, ``top_snoop_hold``
   * - Reservation against an eviction, a way flush and a refetch before the LR
       commits
     - ``top_way_resv``, ``top_resv_refetch``
   * - Load order across an eviction, a way flush or a snoop of the Writeback,
       with another agent's write, and an SC after an eviction of its line
     - ``top_order_fill``, ``top_order_flush``, ``top_order_wb_snoop``,
       ``top_order_fwd``, ``top_order_resv``
   * - Load order over many LQ wraps with fill evictions under set pressure,
       other agents' writes as snoops and fills, way flushes and LR/SC
     - ``top_order_random_*``
   * - Faulting atomics: misaligned, read-only PMP region, device page, page
       without W or with D clear
     - ``top_atomic_random``, ``top_atomic_random_sv48``
   * - Error on an AMO's line request, on an SC's ownership request, on an
       uncached load
     - ``top_amo_error``, ``top_sc_error``, ``top_uc_error``
   * - aq and rl bits, FENCE with W or O before R, device stores in order
     - ``top_atomic_random``, ``top_fence``
   * - Uncached loads as ReadNoSnoop at the commit point, rollback while
       performed, interrupt around a performed load
     - ``top_atomic_random``, ``top_uc_rollback``, ``top_uc_irq``
   * - AMO that misses behind a full store buffer
     - ``top_amo_miss_sbfull``
   * - Speculative store bypass disable
     - ``top_mode_random``, ``top_split``, ``top_ssbd_miss``
   * - DSC off and SPLIT requests
     - ``top_dsc_off_random``, ``top_dsc_off_timing``, ``top_split``
   * - Prediction off and predictor flush
     - ``top_mode_random``, ``top_mode_replay``
   * - SSBF size and hash change, also during replay with a full store buffer
     - ``top_mode_random``, ``top_ssbf_resize_replay``,
       ``top_ssbf_resize_replay_slow``
   * - Way disable and its flush: dirty ways, locked lines, re-enable and
       further disable under the walk, during replay with a full store buffer
     - ``top_way_dirty``, ``top_way_overlap``, ``top_way_disable_replay``,
       ``top_way_random``
   * - MSHR cap lowered under 32 open misses
     - ``top_mshr_cap``
   * - Every kind of change during replay, change latency, polling loop, writes
       while ``CHANGE_BUSY``
     - ``top_mode_replay``, ``top_mode_latency``, ``top_mode_random``
   * - CSR map, reset values, unknown addresses, ``BUS_ERROR`` write of 1
     - ``top_csr_regs``
   * - Sixteen event counters, two events in one cycle, mid-test reads
     - ``top_counters``
   * - Reset in mid traffic and an access in the first cycle after it
     - ``top_reset_mid``, ``top_reset_busy``, ``top_reset_error_*``
   * - Reset on an open Writeback, an open snoop, an Error answer or a line
       answer
     - ``top_reset_error_*``
   * - Single-hart programs against Spike
     - ``top_spike_*``

Coverage
--------

You measure coverage with ``make coverage``. It builds every test of ``make test``
with Verilator line coverage (blocks, and every arm of an ``if`` or ``case`` as a
branch) and user coverage, and runs it with the same seeds and assertions. Each
test passes or fails by the rule of ``make test``, with the known issues of
``dv/known_issues.txt``, and the same summary is printed. ``make ci`` runs this
target in place of ``make test``, so CI runs every test once. Results go to
``build/coverage/`` instead of ``build/test/``. The data of all tests are merged
with ``verilator_coverage`` into ``build/coverage/merged.dat``. The target fails
when:

- a test fails that is not listed in ``dv/known_issues.txt``;
- fewer than 90% of the RTL's lines are covered;
- fewer than 90% of its branches are covered;
- a cover point of a bound checker has no hit;
- a test left no data. A test stopped by an error writes none, and only a test
  listed in ``dv/known_issues.txt`` may do so. The target names it.

The figures are the ``line`` and ``branch`` rows of the ``verilator_coverage``
summary, which goes to ``build/coverage/summary.txt``. Annotated sources go to
``build/coverage/annotated/``. The testbench, the bound checkers and the
simulator library are taken out in ``dv/coverage/coverage.vlt``, which is also
the one place for any exclusion from the RTL, each with its reason. Cover
points count whatever that file says.

``build/coverage/cover_points.txt`` lists every cover point with its hits,
summed over the instances of its checker (both load pipes, for example). The
counts are read from the data file, because ``get_coverage()`` returns 0 under
Verilator. Note that Verilator keeps one count for a cover point inside a
generate loop, whatever the pass, so a point that must be hit for every kind is
written out once per kind.

The cover points of the corner cases, the modes, forwarding, atomics, split
accesses, full resources, load results and rollback requests are in the checkers
``bsk_cover_lsu``, ``bsk_cover_fwd``, ``bsk_cover_mshr``, ``bsk_cover_resv`` and
``bsk_cover_port`` under ``dv/assert/``. The other checkers there add their own cover points, which count
in the same way. Silent replay, for these points, runs from the first silent slot
that the unit dispatches to the next slot dispatched for real.

====================================== ====================================================
Cover point                            Condition
====================================== ====================================================
``c_corner_fwd_hole``                  a load forwards from a store of its own checkpoint
                                       that verification has not reached, so the SSBF does
                                       not hold the store's stamp yet
``c_corner_replay_snoop``              an Invalidate is accepted during the silent replay
                                       that follows a rollback behind ``ssn_complete``,
                                       while the replay port returns loads
``c_rollback_behind_complete``         a rollback to a checkpoint older than
                                       ``ssn_complete``
``c_corner_wrap_verify``,              ``ssn_verify`` or ``ssn_complete`` wraps to 0 while
``c_corner_wrap_complete``             stores lie between the two
``c_resv_snoop_steal``                 a snoop ends a valid reservation
``c_corner_sc_stolen``                 an SC finishes after a snoop ended the reservation
``c_corner_ssbf_replay_sb_full``       an SSBF size or hash change lands during replay with
                                       the store buffer full
``c_corner_way_replay_sb_full``        a way disable lands during replay with the store
                                       buffer full
``c_mode_<kind>_replay``               a change lands during replay: SSBD, prediction off,
                                       predictor flush, DSC off, SSBF size or hash, way
                                       disable, way enable, MSHR cap
``c_fwd_forward``                      a predicted load forwards
``c_fwd_store_not_ready``              replay with wake STORE, the store lacks address or data
``c_fwd_not_plain``                    replay behind a predicted AMO or SC
``c_fwd_split_load``                   replay of a split load with a live prediction
``c_fwd_split_store``                  replay behind a split store
``c_fwd_partial``                      replay on a partial overlap
``c_fwd_no_overlap``                   L1 read past a store that does not overlap
                                       (prediction miss)
``c_fwd_store_completed``              L1 read because the predicted store has completed
``c_fwd_ssbd_hold``                    replay under speculative store bypass disable
``c_amo_<function>_w``,                every AMO function (swap, add, xor, and, or, min,
``c_amo_<function>_d``                 max, minu, maxu) sent to the L1 in W and D form
``c_split_load_line``,                 a split load or store whose second part is on the
``c_split_store_line``                 next line of the same page
``c_split_load_page``,                 a split load or store whose second part is on the
``c_split_store_page``                 next page
``c_mshr_full_load``, ``_drain``,      a load miss, drain lane, uncached access or
``_uncached``, ``_hint``               ownership hint finds every MSHR busy
``c_mshr_cap_load``, ``_drain``        a load miss or drain lane finds the MSHR cap reached
                                       with entries free
``c_mshr_last_entry``                  two load misses meet one free entry, one is taken
``c_sb_full``, ``c_sb_full_replay``    the store buffer is full, also during replay
``c_ldr_status_<status>``              a load result with status DATA, REPLAY, FAULT or
                                       DEFER on either pipe
``c_ldr_wake_<wake>``                  a REPLAY result with wake NOW, STORE, COMPLETE,
                                       FILL, TLB or MSHR on either pipe
``c_rbq_<kind>``                       a rollback request of kind MISMATCH, SPLIT, FAULT
                                       or REFETCH
====================================== ====================================================

Coverage results
~~~~~~~~~~~~~~~~

The figures come from the ``make coverage`` pass of one ``.ci/run`` on a clean
clone of commit f3daf27, read from its ``build/coverage/summary.txt``. All 148
tests registered then ran once on coverage builds in that pass, every one
passed and every one left its data. The pass came before the exclusions and the
tests of the next section.

=========================== ================== ====================================
Figure                      Target             Measured
=========================== ================== ====================================
RTL lines                   90%                94.1% (2,050 of 2,179)
RTL branches                90%                93.1% (3,809 of 4,092)
cover points                every point hit    87 of 87 hit
=========================== ================== ====================================

``top_ssbf_resize_replay_slow`` and ``top_ssbf_resize_replay_first`` reach
``c_corner_ssbf_replay_sb_full``, and ``dv/coverage/known_misses.txt`` lists no
point.

Unhit code
~~~~~~~~~~

A line or branch is counted once for every testbench instance of its module,
so a point that only the top-level tests reach stays unhit in the count of a
unit testbench. Of the 412 points without a hit in the pass on f3daf27 (129
lines and 283 branches), 389 lie in unit testbenches and 23 in ``tb_top``.
Only 19 of the RTL points were reached by no test at all. They were ranked by
the risk that a bug hides in them, as follows.

=============================================== ======== =========================================
Point                                           Risk     Action
=============================================== ======== =========================================
``bsk_l1_atomic`` claim of drain lane 0 while   high     ``l1d_unit_atomics``
a drain entry still holds it (line 183)
``bsk_l1_fill`` evict pass of a way flush that  high     ``l1d_unit_flush_race``
finds another line in the way (line 322)
``bsk_dsc`` DSC-off limit above ``ssn_verify``  low      not reached. The limit only caps the
(line 123)                                               eligible SSN at ``ssn_verify``
``bsk_l1_victim`` all-zero way enable (line 22) low      not reached. ``bsk_csr`` stores a written
                                                         0 as ``0xFF``
``bsk_load_pipe_fwd`` COMPLETE wake already     none     not excluded, because the line holds
met in S3 (line 180) and SC or AMO cause of an           points that are reached. Every COMPLETE
uncached split (line 249)                                path is taken while ``ssn_complete`` is
                                                         behind its argument, and only a load is
                                                         split
case defaults, the uncalled ``ssn_older`` of    none     excluded in ``dv/coverage/coverage.vlt``
``bsk_load_pipe_tag``, the FILL arm of
``wake_after``, the DTLB victim fallback
=============================================== ======== =========================================

The other top-level misses are reached in unit tests: ``bsk_atomics`` with the
L1 not ready (``atomics_unit``), an MSHR cap of 0 or over 32 (``l1d_unit``,
while ``bsk_csr`` stores such a cap as 32), and the SSBF floor raised by a
pending event (``verify_random``). An AMO function outside ``BSK_AMO_*``
(``bsk_l1_atomic_alu`` line 39) is not sent by the atomics unit. The misses of
the unit testbenches are mostly paths that a narrow unit test does not drive and
the top-level tests reach with the scoreboard, such as atomics in
``tb_bsk_l1d``, drain lane 1 in ``tb_bsk_l1_atomic`` and atomics in
``tb_bsk_verify``.

Each exclusion in ``dv/coverage/coverage.vlt`` names the lines and the reason.
A state default is excluded only where the register is loaded with named
states alone and reset, and a range default only where the case value is formed
in range in the same module. The line numbers must follow any edit of the
excluded files.

The two new tests run in the ``l1d_unit`` build.

``l1d_unit_atomics`` adds a phase of 30,000 cycles to ``l1d_unit`` in which
AMOs and SCs go to the atomic port beside loads, drains, snoops and way
flushes. An atomic is handed over only once every drain word has been written,
as the atomics unit does at its commit point, and drain lanes hold their
release for up to six cycles, so that about half of the atomics reach lane 0
while its last entry still holds the line. Half of them go to that line. AMO
results and the memory image come from the testbench's own AMO model, and an
SC must fail after a line event or clear of its reservation and succeed when
its line was present at the set and no event came. A load or writeback of the
word in flight may carry either value. The test kills mutant M130, which
joins the lock and grant terms of the lane-idle test with ``||``, through
``a_grant_free`` of ``bsk_l1_drain_sva`` (``scripts/mutants.sh run-one M130``
with ``MUTANT_TEST=l1d_unit_atomics``).

``l1d_unit_flush_race`` dirties a line, learns its way from a load hit, and
requests a way flush of that way with a snoop of the line 0 to 8 cycles later,
for 300 rounds. The memory image is then compared, and the test fails unless an
evict pass found another line in the way at least once (43 of 300 rounds with
``+seed=5``).

The two tests were measured on coverage builds of their own, made with the
``TEST_ROOT`` and ``TEST_COVERAGE`` settings of ``make coverage`` (``make
run-l1d_unit_atomics`` and ``make run-l1d_unit_flush_race``). Their data hit 60
points that the pass on f3daf27 left unhit, 21 lines and 39 branches.
``l1d_unit_atomics`` hits 59 of them, all in ``tb_bsk_l1d``: 38 in
``bsk_l1_atomic`` with the claim that waits for lane 0, 14 in
``bsk_l1_atomic_alu``, 4 in ``bsk_l1_atomic_resv``, 2 in ``bsk_l1_banks`` and 1
in ``bsk_l1_lanes``. 248 of its 542 atomics met lane 0 still releasing.
``l1d_unit_flush_race`` hits the evict pass of ``bsk_l1_fill`` line 322, which no
test had reached. Merged with the data of that pass by ``verilator_coverage``,
the figures become 95.0% of lines (2,071 of 2,179) and 94.0% of branches (3,848
of 4,092). The exclusions take out 33 line points (31 of them unhit) and 6
unhit branch points, so with them the same data give 96.4% of lines (2,069 of
2,146) and 94.2% of branches (3,848 of 4,086). These are figures computed from
the data and not a ``make coverage`` pass, which has not run since.

The store-data port has no stall point. The store pipe's checker asserts
``a_data_always_ready`` in every test, so ``s_std_ready`` is high in every cycle
outside reset and a stall of that port cannot be covered.

Gate-level test
---------------

The gate-level test runs a synthesized netlist of the whole unit through a
reset from an unknown state and through one top-level random test. You start
it with ``make gls``, which stays outside CI. It synthesizes the netlist first
when none is there, and ``make gls-synth`` synthesizes it again. The netlist
does not follow later RTL changes, so you must run ``make gls-synth`` after
one. The commit and the sizes that the netlist was synthesized from are
written beside it. The test reads the sizes from there, and it refuses a
netlist whose commit holds other RTL than the tree or whose RTL was not
committed.

Netlist
~~~~~~~

``syn/gls_synth.sh`` synthesizes ``bsk_lsu`` with Yosys through
``syn/gls_synth.tcl``: the slang front end on ``rtl/bsk_lsu_asap7.f``, the
ASAP7 RVT cells of the slow corner and the fakeram and fakeregfile macros, so
every array that is a macro in the product stays a macro instance. Each unit
instance is kept as a module and mapped by ABC on its own, because the flat
design does not get through ABC in useful time. The mapping leaves out the
flops that the flow's ``dff.v`` does not model. The netlist
(``bsk_lsu_gls.v``) is placed in ``build/gls/synth/`` with its cell report and
the ``commit``, ``defines`` and ``cells`` files.

Every synchronous reset or clear is kept as a library gate (``AND2x2``, or
``OR2x2`` for a set) in front of the flop's D pin, and ABC does not see it
(``syn/gls_sync_reset.v``). ABC otherwise removes a reset AND wherever the
rest of the cone is already 0 in reset, and it is free to rebuild that cone
from shared nodes. In the AGU it rebuilds the next value of
``second_valid_reg`` as ``s1_valid & s1_split_first`` for either RTL form,
which holds ``second_valid_reg & ~second_valid_reg``. That is 0 in silicon but
stays X from an X start. The gates change no logic. You can leave them to
ABC with ``GLS_RESET_GATES=0 make gls-synth`` to see what the reset check
finds without them. The choice is written beside the netlist
(``reset_gates``).

The netlist is built at reduced sizes to make it smaller for Verilator. With
only ``BSK_SSN_W`` reduced an earlier RTL had 383,054 cells, and at the sizes
below the netlist of commit ``c703619`` has 364,080 cells with the reset
gates.

=================== ======= ======= ====================================================
Define              Product Netlist Reason
=================== ======= ======= ====================================================
``BSK_SSN_W``       20      10      the size of the ``top_tb_ssn10`` build
``BSK_SQ_IDX_W``    7       6       64 SQ entries, still the 64-row fakeregfile macro
``BSK_SSBF_ROW_W``  7       4       16 rows of 8 entries, still the 128-row macro
``BSK_LQ_IDX_W``    8       8       the testbench core model carries 8-bit LQ indices
``BSK_MSHR_W``      5       5       with 8 MSHRs the CSR checker ``a_mshr_cap`` fails
``BSK_SB_W``        3       3       not reduced
=================== ======= ======= ====================================================

At 64 SQ entries and 16 SSBF rows, every RAM wrapper still maps to the
product's macros. A 32-entry SQ would need a 32 by 165 array
(``u_vr_addr_ram``), which is over the 4,096-bit limit for flops in the ASAP7
wrapper. The core model of ``tb_top`` packs each load port's LQ index in 8
bits, so with 128 LQ entries ``top_random`` fails at once. ``top_random`` of
the RTL passes at the sizes above with every bound checker in place.

Simulation
~~~~~~~~~~

The test runs in three steps.

#. Icarus runs ``dv/gls/tb_gls.v`` on the netlist with the platform's
   ``*RVT*.v`` and ``empty.v`` models and the macro models of
   ``dv/gls/bsk_gls_macros.v`` (``+idle_only``). Every flop and macro word
   starts at X. The testbench holds reset for 16 cycles with every input idle
   and then stays idle for 200 cycles. This step needs no trace, so it runs
   first.
#. Verilator builds ``tb_top`` with the netlist in place of the RTL and the
   macro models. With one module instance per cell, Verilator's inlining
   pass counts the instances of a cell again for each of them, and it was
   still counting after 20 minutes on the 65,565 ``AO21x1`` cells. The
   script therefore writes a copy of the netlist for Verilator
   (``syn/gls_cell_assigns.py``) in which every combinational cell is one
   continuous assignment of the ``function`` of its output pin in the
   Liberty file that synthesis mapped to, and every ``DFFHQN`` flop is a
   register that takes ``~D`` at the rising edge of ``CLK``, as the flow's
   ``dff.v`` models it. The platform's sequential models are UDP tables,
   which Verilator does not read, so the script first checks that every
   sequential cell of the netlist has a model in ``dff.v``, and the copy
   fails on any other cell. The build defines ``BSK_GLS``, which leaves out
   the two throughput counters that read inside ``u_l1d``, and it leaves
   out the bound checkers, which bind to units by their RTL names.
   Verilator keeps its own optimization and splits its output
   (``--output-split 20000 --output-split-cfuncs 2000 --output-groups 0``),
   and each C++ file is compiled alone at ``-O0`` in ``GLS_JOBS`` jobs (2
   unless set). On one unit of the netlist, Verilator at ``-O0`` wrote nine
   times more C++, and ``-O1`` took four times longer to compile than
   ``-O0``. Without ``--output-groups 0`` Verilator joins the C++ into one
   file per job. The build runs under an address-space limit of
   ``GLS_MEMORY_KB`` per process (9 GiB unless set), so a build that
   outgrows it fails on its own instead of waking the kernel's
   out-of-memory killer, and its peak resident memory is printed. The run
   is ``+test=random +seed=11`` with other agents at 5 per mille (the
   arguments of ``top_random``), from random initial state
   (``+verilator+rand+reset+2``), and the
   reference model and the scoreboard check every committed load and the
   final memory image as in ``top_random``. ``GLS_TEST_ARGS`` replaces
   these arguments. A tracer bound to ``bsk_lsu``
   (``dv/gls/bsk_gls_trace.sv``) writes every input and output at each
   rising edge of the first 20,000 cycles into ``build/gls/trace/``.
#. Icarus runs the testbench of step 1 again, and after the idle phase it
   replays the first 1,000 traced cycles (``GLS_REPLAY_CYCLES``), which
   begin with the Verilator run's own reset. Because the trace comes from
   the copy of the netlist with assignments, the replay also compares that
   copy with the platform's cell models in each replayed cycle.

The macro models register the read and drive their output to X after a write
or an idle cycle, because the macros define no output there. A read of the row
being written returns the old word, as the RAM wrappers assume.
The replay is valid only while the netlist in Icarus answers as it did in
Verilator, because the traced stimulus was drawn against those answers. The
testbench therefore checks these rules on every cycle out of reset:

* Every valid, ready and request output, the commit outputs and ``m_err_irq``
  are known. In the replay they also equal the traced value.
* Each field below is known while its qualifier holds, and in the replay it
  equals the traced value.
* In reset, from the first edge on, no ready output is high.

====================================================== ==========================================
Field                                                  Qualifier
====================================================== ==========================================
``s_disp_lq_ptr``, ``s_disp_ssn``,                     the slot is valid and ``s_disp_ready``
``s_disp_ssn_older``, ``s_disp_silent``
``s_disp_ckpt_id``                                     ``s_disp_ckpt_valid`` and ``s_disp_ready``
``m_pred_hit``, ``m_pred_ssn``                         ``m_pred_valid``, and the hit for the SSN
``m_ldr_lq_idx``, ``m_ldr_status``                     ``m_ldr_valid``
``m_ldr_data``, ``m_ldr_cause``, ``m_ldr_wake``        status DATA, FAULT or REPLAY
``m_wake_st_ssn``, ``m_wake_fill_mshr``                their valid
``m_rpl_lq_idx``, ``m_rpl_data``                       ``m_rpl_valid``
``m_rbq_kind``, ``_ckpt``, ``_lq_ptr``, ``_ssn``       ``m_rbq_valid``, and kind FAULT for cause
                                                       and tval
``m_walk_vpn``, ``m_walk_asid``                        ``m_walk_valid``
``s_csr_rdata``, ``s_csr_error``                       ``s_csr_rvalid``
``m_creq_op``, ``_id``, ``_addr``                      ``m_creq_valid``, and ReadNoSnoop or
                                                       WriteNoSnoop for the size, WriteNoSnoop
                                                       for data and mask
``m_cwb_op``, ``_id``, ``_addr``, ``_beat``, ``_data`` ``m_cwb_valid``, and not a snoop ack for
                                                       the data
====================================================== ==========================================

``make gls`` fails on a missing tool, netlist, size file or cell model, a
netlist of other RTL, a sequential cell without a Verilator model, a build
error or a build over the memory limit, an X found in the
reset check, a failed check or watchdog of ``tb_top``, an empty trace, an X or
a difference found by the replay, and a time-out of a build (90 minutes for
Verilator) or a run (60 minutes). Each step prints its progress, and the logs
are placed
in ``build/gls/``.

Results
~~~~~~~

The last run synthesized the netlist from commit ``9fb16ba``, whose RTL is
that of this tree, at the sizes above (``BSK_SSN_W=10 BSK_SQ_IDX_W=6
BSK_SSBF_ROW_W=4``), and ran ``make gls-synth`` and ``make gls`` as one call
on a machine shared with two layout runs and a synthesis.

=============================== ============================================== ==================
Run                             Result                                         Make target
=============================== ============================================== ==================
Synthesis                       387,926 cells, reset gates kept                ``make gls-synth``
Icarus, reset from X and idle   passes in 110 s: every control output known    ``make gls``
                                in each of the 200 idle cycles
Verilator build                 1,828 s at 3.4 GiB peak                        ``make gls``
Verilator, ``top_random``       passes in 159 s: 15,324 cycles to the end of   ``make gls``
                                the program, 2,089 loads and 911 stores
                                committed, 202 rollbacks, as on the RTL
Icarus, replay                  passes in 477 s: 1,000 of 18,907 traced        ``make gls``
                                cycles, 41,438 fields checked, no difference
=============================== ============================================== ==================

An earlier run on the netlist of commit ``c703619`` passed every step but the
replay, which found ``m_walk_valid``, ``m_walk_vpn`` and ``m_walk_asid`` X
where the trace had 0 at replayed cycle 124. Traced back through the netlist,
the X started at ``load_reg`` of a free slot of ``bsk_dtlb_wait``, a field
without reset that picks the load or the store form of the slot's rollback
squash match, so a rollback turned the next state of a free slot X. In
silicon the match of a free slot changes nothing. The match now takes only
busy slots, and the replay passes. The reset check runs on the netlist with
the reset gates, and the netlist of this tree was not checked without them.

Two X sources were found and removed on the way.

* Without the reset gates, ``s_ld_ready`` of load pipe 0 was X from the first
  cycle after reset, because ``second_valid_reg`` of its AGU kept its X (see
  Netlist above). The RTL form of its next value now uses the take terms
  (proved equal with eqy), but ABC rebuilt the old form in the netlist all the
  same, so the gates are what clears it.
* With the gates, the replay returned X load data on pipe 1 from cycle 51
  on. The store buffer's word list of an idle drain lane
  (``lane_pending_reg``) was unreset, so lane 1's bank select was X, and the
  netlist's bank enables of copy 1, which pipe 1 reads, went X through a mux
  on that select. The list is now cleared in reset. With ``rst_n`` held high
  the store buffer is proved equal to the earlier one (Yosys ``equiv_simple``
  and ``equiv_induct``, 8,065 cells, none unproven).

Cells are simulated without delays. The bound checkers are left out of the
netlist builds.

On earlier trees the RTL in Icarus answered DATA or REPLAY on a load where the
RTL in Verilator answered the other. It came from ``changed_ways`` in
``bsk_l1_lookup`` in its form that reads six signals from module scope instead
of its arguments. An event-driven simulator does not re-evaluate a continuous
assignment when such a signal changes, so the RTL in Icarus misses load
cancels. Synthesis and Verilator are right. With the six signals passed as
arguments, the Icarus replay of the RTL matches all 11,608 traced cycles of
its Verilator run.

Formal proofs in simulation
---------------------------

The concurrent forms of the three SymbiYosys proofs (the SSBF invariant,
store-buffer order and MSHR no-loss) are bound into the top-level build, so
every top-level test checks them. The proofs themselves, their sizes and
results are described in the Formal proofs document under ``dv/formal``.

Mutant rows proved equivalent
-----------------------------

Two rows of the mutant table passed their tests with the fault in place. Each
is now proved equivalent to the original design instead of being killed, and
the mutant guide under ``dv/mutants`` describes the proofs.

M107 sets the forwarding predictor's rollback-pending flag (``rb_pending_reg``)
in reset. The flag then invalidates last-store instances in the cycle after a
reset, but reset has cleared every last-store valid bit, so nothing changes.
``dv/mutants/eqy/M107.eqy`` proves the faulty ``bsk_fwd_pred`` equal to the
original with eqy, starting from the original's reset. All 1,188 partitions
were proved, in 1,681 s through ``scripts/mutants.sh prove M107`` with two eqy
jobs on a loaded machine (940 s when eqy ran the same proof directly). As a
check of the proof itself, a copy that keeps the flag set in every cycle fails
the partition of slot 0's ``older_fits``, so the comparison does reach the
invalidation.

M130 joins the terms of the atomic engine's lane-idle test with ``||``. The test
then holds whenever no grant is showing on drain lane 0, so the engine could
claim the lane under a store request, lookup, wait or lock. No test can reach
this. The atomics unit sends an AMO, SC or uncached load to the L1 only after
every older store has completed. The L1 atomic port rule of the interface
specification states that the store buffer is then empty, and nothing younger
than the operation has verified, so no store drains before its done pulse. A
directed case in ``l1d_unit`` or at ``bsk_l1_lanes`` would have to break that
rule, so none was added. ``dv/mutants/eqy/M130.sby`` drives the faulty
``bsk_l1_lanes`` under the rule and the drain-lane rules and proves from reset
that the faulty test equals the original in every cycle in which the engine
reads it (``abc pdr``, unbounded). Its cover task reaches the done pulse of an
atomic that locked lane 0 after a released lane-0 store, at step 10. With the
atomic rule left out, the check fails at step 2. ``scripts/mutants.sh prove
M130`` ran both tasks in 9 s.

M107 is marked ``equivalent`` in the table. M130 is marked ``killed`` by
``l1d_unit_atomics`` (section Unhit code), whose atomics arrive while lane 0
still holds slots whose words are written, which the proof's harness rules out,
so the proof above does not decide the row. Neither row is listed in
``known_survivors.txt``. ``make mutants`` checks that every equivalent row
names a committed proof, and ``make mutant-proofs`` reruns the proofs.
The SSBF checker follows store stamps made ahead of ``ssn_verify`` and the
squashes that verify restarts show, as the SSBF proof does, and
``verify_random`` and ``verify_wrap`` compile it as well. The helper
invariants of the MSHR proof that name only the MSHR's flops are assertions of
``bsk_mshr_sva`` (``a_error_idle``, ``a_one_uncached_entry``,
``a_uncached_phase``, ``a_request_entry``, ``a_last_alloc_0``,
``a_last_alloc_1`` and ``a_s3_hit_line``), so ``l1d_unit``, ``l1d_unit_stress``
and ``l1_atomic_unit`` check them as well. The no-loss checker matches the state
it keeps for every MSHR id with the entry flops (``a_state_entries``).

``bsk_mshr_keep_sva`` checks the kept MSHR entry in every test that builds the
MSHR file: the free level counts only entries beyond the kept one
(``a_keep_level``), one entry stays free for the holder's line against other
loads and the hint (``a_keep_kept``), a miss on that line gets it
(``a_keep_line_0``, ``a_keep_line_1``), a refused load or lane takes a free
entry (``a_keep_taken``, ``a_keep_lane``), an older refused load takes it over
(``a_keep_older_0``, ``a_keep_older_1``), the holder keeps it at most 16 free
cycles without a new refusal (``a_keep_limit``), and the S4 mark names the
holder alone (``a_keep_s4_0``, ``a_keep_s4_1``, ``a_keep_s4_one``). Its cover
points are ``c_keep_kept``, ``c_keep_used``, ``c_keep_older``, ``c_keep_lane``
and ``c_keep_expired``.

Slot reuse audit
----------------

Several tables of the unit are indexed by a sequence number or a pointer, and a
slot is written by a new owner as soon as the old one has freed it. A reader that
still looks the slot up by the old index then sees the new owner. The store
buffer fill was such a reader: with DSC off it reached the SQ slot of a completed
AMO after dispatch had reused it. The tables below were checked for the same
fault by reading the RTL. This was a reading audit. The one case it could
show, the SC and device store variant of the store buffer fill, has the unit
test ``sb_slot_reuse``.

These files were read in full: ``bsk_ssn_tracker.v``, ``bsk_sq.v``,
``bsk_store_pipe.v``, ``bsk_sb.v``, ``bsk_dsc.v`` and ``bsk_dtlb_wait.v``. These
were read in part: ``bsk_atomics.v`` (operation, operand fetch and commit),
``bsk_fwd_pred.v`` (prediction, last-store table, stamp table),
``bsk_verify_fetch.v`` (LQ and store streams), ``bsk_verify_order.v``,
``bsk_verify.v`` (restart), ``bsk_load_pipe_fwd.v`` (S3 path choice),
``bsk_ssbf.v`` (store write and lookup), ``bsk_mshr.v`` and
``bsk_mshr_alloc.v`` (wake and free), and ``bsk_lq.v`` (done and value flags).
The rollback squash of the load pipe stages was checked only by searching for
it. The L1 drain, fill and atomic engine were not read.

===================== ============================ ================================ ==========================
Table                 Freed when                   Readers that can reach it later  Verdict
===================== ============================ ================================ ==========================
SQ slot               ``ssn_complete`` reaches its  Store buffer fill, by slot bits  Reached with DSC off after
                      SSN, so dispatch may write    only                             an AMO or SC commit, so
                      the SSN 128 later in the                                       the fill must skip every
                      next cycle                                                     SSN that ``ssn_complete``
                                                                                     has reached
SQ slot               as above                      Load forwarding and the AMO or   Safe, because both compare
                                                    SC operand fetch                 the slot SSN
SQ slot               as above                      Verify store stream, by slot     Safe, because it reads no
                                                    bits only                        SSN past ``ssn_dispatch``
                                                                                     or the horizon and
                                                                                     restarts at every rollback
                                                                                     and performed commit
SQ slot               rollback, which keeps the     Address and data writes of the   Safe, because every store
                      squashed SSNs and flags       store pipe, by slot bits only    pipe stage, the write
                                                                                     register and both hold
                                                                                     entries drop squashed SSNs
                                                                                     in the rollback cycle
SQ verify-address     never cleared, written only   Verify, for the store at its     Safe, because an AMO or SC
array                 by the address write          SSN                              slot keeps the address of
                                                                                     the previous owner but
                                                                                     verify takes the operation
                                                                                     from the LQ and never uses
                                                                                     the record
Store buffer entry    popped at the head once       Drain lanes, release and         Safe, because an entry pops
                      released or, if uncached,     ``l1_ssn`` by entry index        only after its lane slot is
                      done                                                           released
LQ entry              oldest checkpoint retires     Silent replay reads, by LQ       Safe by ordering, see below
                                                    index
Checkpoint marks      retire, or rollback past      Rollback, retire, SPLIT          Safe while the core keeps
(tracker and DSC)     the checkpoint                decision, replay tail marks      at most 16 checkpoints
                                                                                     live, which no check in
                                                                                     the tracker enforces
Last-store instances  the cycle after a rollback    Prediction of the next group     Safe, because dispatch is
                      over the squashed SSNs                                         held in that cycle and the
                                                                                     SQ read compares the SSN
DTLB wait slot        owner's next lookup that      S2 lookups, by SSN or LQ index   Safe, because a rollback
                      does not miss, rollback,                                       frees the slots of every
                      flush                                                          access it squashes before
                                                                                     the SSN or index returns
SSBF entry            a store of another line in    Lookups of either line           Safe, because the old stamp
                      the same row and position                                      moves into the row's alias
                                                                                     stamp and every answer is
                                                                                     at least the floor
MSHR                  not busy and its wake sent    Wake and wake error, by MSHR id  Safe
===================== ============================ ================================ ==========================

In ``sb_slot_reuse`` an SC at SSN 1 fails and completes while eligibility
stays at 0, as with DSC off. The testbench then gives its SQ slot to a squashed
store (SSN 129), first to a cacheable line and then to a device address, and
raises eligibility to 2, where a cacheable store waits. The test expects no
drain request for the squashed line, no uncached write and a drain request for
store 2, because the specification frees the slot of a completed SC at once and
a failed SC writes nothing.

With DSC on no skip is needed, because an AMO or SC is performed only once
``ssn_complete`` has reached its ``ssn_older``. The store buffer has then read
and completed every older store, and it reads the AMO slot in the cycle after
the commit. Dispatch writes the reused slot at the same clock edge, so the read
still sees the AMO. A silent AMO keeps its slot, because its second dispatch is
silent and allocates nothing.

The specification lets you retire the oldest checkpoint once ``lq_commit`` and
``ssn_verify`` reach the next mark, and silent loads lie behind ``lq_commit``. A
core can therefore retire the checkpoint whose silent loads still wait on the
replay port, and their LQ entries are then free. A new load is dispatched after
every silent load, and it needs at least 256 minus the number of silent loads
behind it before it can take one of their entries. The replay FIFO drains in
dispatch order at the rate it is filled, and only a performed operation at
``lq_commit`` can hold its head, which keeps that checkpoint live. The entries
are safe for this reason alone, because no check in ``bsk_dsc`` or ``bsk_lq``
enforces it.

Not covered at the top level
----------------------------

``top_pred_sets`` shows training only through later predictions. The rules
that drop a training request (a stamp younger than the load, an AMO or SC
stamp, a reused slot-table entry) and the rollback invalidation of last-store
instances are checked only at the unit's ports, against the model of
``fwd_pred_random``, and its stimulus reaches no reused slot-table entry. The
re-execution rate of the Spike programs shows the effect of training only as a
whole.

The races of the cluster protocol table meet in the random traffic of the tests
above, under the checks of the L2 model and ``bsk_cluster_sva``, but no
top-level test counts how often each race occurs. The protocol model of ``make
model`` checks them one by one.

An Error that meets another wake and a new request of its line (design review
ME-1) has no top-level test. The L2 model answers Error by address, so the new
request of the line ends in Error as well, and the waiting lane drops its store
in either case. The reference model expects the same result with and without
the fix. The response latencies are drawn at random, so the collision cannot
be placed from the core side either. ``mshr_unit`` drives it at the MSHR's
ports, and ``a_wake_error`` checks every wake of the top-level tests.
The reset tests cannot be mode tests, because the mode model does not follow
a reset, so no reset lands during a way flush or a mode change. The LR/SC pairs
of the crowded-set tests are never loops, so the attempt bound of a loop is not
checked under set pressure.

The ports do not show when an LR is verified, so ``top_resv_refetch`` cannot
place a line event between the LR's start cycle and its commit (see the README
known issues). A PTE store of the core is made by the testbench as a direct
page-table write, because the page-table pool lies outside every PMA region
that the core may access.

How many checkpoints are live at once is not counted, so no test is known to
reach 16. Dispatch stalls are counted (``c_disp_stall``) but not by cause, so no
test is known to fill the LQ or the SQ. Tests that hold the commit point behind
a slow line, such as ``top_resv_refetch`` and ``top_ssbf_resize_replay_slow``,
are the likeliest to do so.
