Design review
=============

The microarchitecture was reviewed before design work started, by reviewers who
had only the requirements and the plan. Each finding below came with a concrete
failing case, and the plan was changed for every one of them. A second review of
the plan added the rows S1 to S6. The later sections keep the reviews of
changes made after design work had started, and some of their rows were left
open or needed no change, as each row says. The last column names the test or
run that covers the case. A row whose test is not in the suite yet says so, and the
known-issues list in the README carries it.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - R1
     - An event on a line (snoop, or an eviction of any line sharing the SSBF
       row) overwrote the row with ``ssn_complete + 1``, lowering the stamp a
       verified but not yet completed store had written. A younger load then
       passed verification with a stale value.
     - Data corruption
     - Row writes keep the larger of each entry and the event stamp. The SSBF
       invariant is stated over verified stores.
     - ``verify_random`` (row event on a verified, uncompleted store's granule,
       with the SSBF invariant checked every cycle); ``make formal`` (SSBF
       invariant at small size, bounded to depth 11).
   * - R2
     - A load predicted to forward from an AMO or SC received the operand
       instead of the stored value, and a failed SC stores nothing at all.
       Verification let it through because the stamp equalled ``nvul``.
     - Data corruption
     - AMO and SC never forward. A prediction that lands on one replays the
       load until the atomic completes. Training never points at one.
     - ``top_amo_fwd`` (trained store, amoadd and load loop, then SCs that
       fail after a steal with a younger load); ``top_sc_stolen``, which is
       in the known-issues list.
   * - R3
     - A line-crossing store moved ``ssn_complete`` past itself after its first
       half was written, while the second half still waited for ownership. A
       younger load to the second line read old bytes and committed.
     - Data corruption
     - Each store-buffer entry completes to its own SSN, and the first half of
       a spanning store completes to the SSN before the store.
     - ``top_cross_store`` (line-crossing and page-crossing store whose second
       line misses).
   * - R4
     - The drain's tag check and its bank writes were cycles apart, so a fill
       could replace the way in between, and a snoop could read a coalesced
       entry half written.
     - Data corruption
     - The drain locks the line from its state check to its last bank write.
       Locked lines are never victims, and snoops, evictions and flushes wait
       for the release.
     - Cluster protocol and drain pipeline models (``make model``); ``l1d_unit``
       and ``top_drain_race`` (fill and snoop against a locked drain).
   * - R5
     - After a PTE store and SFENCE.VMA, a younger load that translated early
       with the old entry committed data from the old page.
     - Data corruption
     - SFENCE.VMA waits for older stores, flushes, and raises a REFETCH
       rollback to the checkpoint opened right after it.
     - ``top_sfence_walk`` (remap, SFENCE.VMA, younger accesses to the
       remapped page).
   * - R6
     - An uncached load was committed when sent. An error response could then
       no longer be precise, and a rollback before the response made replay
       read an LQ value that was not there.
     - Data corruption
     - Performed and committed are separate states. Verification holds until
       the result, an error raises a precise FAULT, and replay waits on the
       value-valid bit.
     - ``top_uc_error`` and ``top_amo_error`` (error results, then a store
       and a load); ``top_uc_rollback`` (rollbacks while a device load, AMO
       or SC is performed), which is in the known-issues list.
   * - R7
     - A mode change waited for the commit point to reach the next
       checkpoint's first memory operation. A polling loop without memory
       operations hung, and a long miss missed the 64-cycle budget.
     - Hang, target miss
     - The core sends an LSU CSR write only after older memory operations
       commit and opens a checkpoint right after it. The change applies on
       arrival and is timed from arrival.
     - ``top_mode_latency`` (every mode under traffic, with a full store
       buffer, with an outstanding miss, and after a polling loop without
       memory operations).
   * - R8
     - Both load pipes read one set of single-port banks, so two loads collide
       one time in eight, and aligned array loops collide every cycle.
     - Target miss
     - The data array is kept in two copies, one per load pipe. Fills and the
       drain write both.
     - ``top_stream`` and ``top_stream_random`` (stream and random all-hit
       figures).
   * - R9
     - One control tag copy served the store probe and the drain, which read it
       again for every entry, so stores ran at half a store per cycle.
     - Target miss
     - A fourth tag copy serves the store probe. The drain looks the way up once
       per entry. Tags are per-way 1R1W RAMs, so a fill takes no read port.
     - ``top_stream`` and ``top_stream_random``.
   * - R10
     - The drain wrote one entry at a time into bank slots that loads left
       free, and partial words needed a read and a write, so random stores
       drained at less than one per cycle.
     - Target miss
     - Two entries may drain in one cycle when their banks differ, the drain
       takes priority when the store buffer is full, and partial words read
       either copy. The throughput stream is defined, and the random figure is
       reported beside it.
     - ``top_stream`` and ``top_stream_random``.
   * - R11
     - An event stamp of ``ssn_complete + 1`` sent every later load to the row
       into re-execution until a store completed, including the load that
       replays on the fill that caused the eviction.
     - Target miss
     - Stamps and ``nvul`` carry a 3-bit event count below the SSN. A load that
       reads after an event carries its count and passes.
     - ``top_alias`` (re-execution rate).
   * - R12
     - TLB match, tag compare, way encode and the bank address mux in one stage
       came to about 3.2 ns.
     - Minor
     - The hit way is registered at the end of S2 and the data RAM is clocked at
       the end of S3.
     - ``make synth``, stitched run of every unit on the RTL of commit
       d3ac1de: the worst path into ``bsk_l1_lookup``, from ``s_satp``
       through the DTLB compare and the tag compare into the registered hit
       way, meets 3.0 ns with +965.5 ps. The whole netlist meets 3.0 ns with
       +33.4 ps.

Measurement
-----------

One fault was shown by a measurement on the throughput stream, and the SSBF was
changed for it.

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - M1
     - The untagged filter reaches only 8 KiB. A store stream that trails a load
       stream by a multiple of 8 KiB stamps the entries the loads read, every
       load re-executes and waits for ``ssn_complete``, verification stalls and
       the LQ fills. The stream ran at 0.1 to 0.8 loads per cycle.
     - Target miss
     - Each entry keeps a 6-bit partial line tag, and each row an alias stamp. A
       store from another line moves the entry's stamp into the alias stamp, and
       a lookup whose tag differs takes the alias stamp. No stamp is lowered.
     - ``top_stream`` (2.0 loads and 1.0 store per cycle); ``verify_random`` and
       ``verify_wrap`` with the SSBF invariant checked every cycle.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - S1
     - A load that forwarded from a line-crossing store carries ``nvul`` equal
       to the store's SSN. After the first half is written and the line is
       unlocked, another agent writes the line and a flag. The snoop's event
       stamp is lower than the store's stamp, so the row keeps the store's
       stamp and the load commits the store's bytes although an older load saw
       the flag. Two drain lanes finishing out of order open the same gap.
     - Data corruption
     - While a store above ``ssn_complete`` has bytes in the L1, events stamp
       (that store's SSN + 1, 0).
     - ``verify_random`` (event with the store buffer's written SSN above
       ``ssn_complete``); ``top_s1_cross`` (the case at the ports); drain
       pipeline model (``make model``).
   * - S2
     - A change of ``satp`` (ASID), privilege or ``mstatus`` takes effect while a
       younger load has already translated with the old state, and the load
       commits data from the wrong address space.
     - Data corruption
     - Core rule 4: such a change applies only when older memory operations
       have committed, and every younger memory operation is rolled back and
       dispatched again.
     - ``top_vm_sv39`` and ``top_vm_sv48`` (ASID switches under rule 4).
   * - S3
     - An interrupt taken between a performed uncached load and its commit
       repeats the device read and hands the handler's first load the device
       value, or makes it wait forever after an error.
     - Data corruption, hang
     - ``m_cmt_performed`` shows the mark. Core rule 5 takes interrupts only
       after ``lq_commit`` passes a performed operation. An error clears the
       mark before the FAULT request.
     - ``top_uc_irq`` (interrupt rollbacks just before a device load is
       performed and just after it commits).
   * - S4
     - Replay after a rollback re-executes a ``rdcycle`` whose first value was
       already stored by a completed store, takes the other branch direction,
       and dispatches different operations at the committed LQ pointers and
       SSNs.
     - Data corruption
     - Core rule 6: results of non-repeatable reads are saved and reused while
       replay covers them.
     - Core model follows rule 6 by replaying a fixed program; no test can
       show it at the unit's ports.
   * - S5
     - A walk started before an SFENCE.VMA flush returns after it and installs
       the old PTE, which the refetched load then uses.
     - Data corruption
     - A walk outstanding at a flush is marked stale, and its reply is
       discarded without an entry or a fault.
     - ``dtlb_unit`` (flush during a walk); ``top_sfence_walk`` (a walk in
       flight at the flush ends correctly). The walker model reads the page
       tables when it replies, so the top-level test cannot show that a stale
       reply is dropped.
   * - S6
     - An uncached store followed by ``fence o,r`` and a cacheable load: the
       load commits before the device has seen the write, because only W to R
       was enforced.
     - Ordering violation
     - Younger loads wait until ``ssn_complete`` reaches the fence's
       ``ssn_older`` when the predecessor set has W or O and the successor set
       has R. An uncached store completes only on its WriteAck.
     - ``verify_random`` (fence wait); ``top_fence`` (device store, ``fence
       o,r``, cacheable load).

Reservation review
------------------

The LR/SC reservation was rebuilt so that it is watched from the LR's start
cycle (its SSBF lookup, or the issue of its last re-execution) instead of from
three cycles before its commit. The changed plan was reviewed in the same way,
and the review worked the joins between the two watches, every kind of line
event and the rule for an LR re-executed after a steal without a fault. It
found the row below.

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - RV1
     - Two LRs (lines A and B) are decided in one verify cycle, and a snoop of
       B arrives in the cycle between their lookups and their commit. If each
       LR drove its own set or clear, the set of A could win, and a following
       SC to A would succeed although the most recent LR reserved B.
     - Data corruption
     - Verify names only the younger LR of a cycle, and its watch alone
       decides the set or the clear. ``s_resv_set`` and ``s_resv_clear`` are
       never asserted together (bound checker ``a_resv_exclusive``).
     - ``atomics_unit`` (two LRs in one cycle, with the event on either line).
       No top-level test places two LRs in one verify group yet.

Snoop progress and fill pipeline
--------------------------------

The change that answers snoops without waiting for a response, and the fill
pipeline, were reviewed in the same way before their RTL. The rows L1-1 to L1-4
are its findings.

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - L1-1
     - A way-disable change lands between a fill's stage 2 and its install. The
       walk's pass finds the chosen way in I and moves on, and the install then
       makes the line valid, possibly dirty, in a disabled way.
     - Data corruption
     - A way-flush pass uses the fill engine only while the fill pipeline is
       empty, so the install comes first and the walk evicts the line. The plan
       now says so.
     - ``top_way_random``, ``top_way_dirty`` and the withhold-mode way tests;
       the fill checker asserts that no flush pass runs while a fill is in the
       pipeline.
   * - L1-2
     - The L2 sends beat 0 of a fill, snoops the line and holds beat 1. The
       snoop finds no received response and answers SnoopAck, and the fill is
       later installed with stale data.
     - Data corruption
     - The two beats of a Data response are sent in consecutive cycles, and no
       snoop of a line is sent while a response of that line is still to be
       sent. The L2 may hold responses during a snoop, but never the second
       beat. A snoop accepted in the cycle of beat 0 reaches stage 2 after
       beat 1.
     - ``a_cresp_beats_back_to_back`` in the cluster checker of every top
       test, with the withhold-mode tests.
   * - L1-3
     - Fills with dirty victims each take a writeback-buffer entry until the
       WritebackAck, so a 4-line buffer streams them at 4 lines per 5 + W
       cycles, not one line per two cycles.
     - Target miss
     - The rate of one line per two cycles is stated for clean victims, and
       the dirty-victim rate is stated with its cause. The buffer stays at 4
       lines.
     - ``top_miss_stream`` (clean); ``top_miss_stream_dirty`` reports the
       dirty-victim rate.
   * - L1-4
     - A fill taken just before a drain word loses its bank still has its two
       bank cycles, so the word can lose four cycles in a row and the drain
       writes one word in five cycles, not four.
     - Minor
     - The guarantee is stated as one word in every five cycles. The snoop
       bound is not affected, because no fill is taken while a snoop waits for
       a lock.
     - Not measured by a test.

Review of delayed prediction and byte-masked stamps
---------------------------------------------------

The delayed forwarding prediction, the byte-masked SSBF entries in RAM and the
SPLIT rule for delayed loads were reviewed before their RTL was committed, by a
reviewer who had only the requirements and the changed plan. The reviewer also
worked a squashed predicted store, a delayed load at a rollback, SSN wrap under
a delay, mode changes while loads wait and the RAM bypasses without a fault.
The delay was built after the review and measured, and it was taken out again
because it made the aliasing programs slower. The rows on it keep the fix that
was made at the time.

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - P1
     - Store 10 writes bytes 0 to 3 of a granule, store 11 bytes 4 to 7. A
       lookup of bytes 0 to 3 answers 10, below the youngest store to the
       granule, which the requirements' third invariant forbids as worded.
     - Requirement
     - The invariant is stated in two parts. The filter contents never
       under-report the youngest store to a granule (the requirement as
       worded), and a lookup answers for the bytes it names, which is what
       verification relies on.
     - ``bsk_ssbf_sva`` (lookup against a byte shadow, every top and verify
       test); the SSBF proof is not yet updated (known issues).
   * - P2
     - A counter of delayed predictions that decays the prediction on which it
       wraps lands on the same load PC in a loop with two delayed loads per
       iteration, so a load that stopped colliding is never decayed.
     - Target miss
     - A 16-bit LFSR drew 1 in 32 in each cycle with a delayed prediction, and
       a further LFSR bit picked the first or last delayed slot of the group.
       The delay is no longer in the design.
     - None now. The delayed design was measured on ``top_spike_alias16``,
       ``top_spike_alias32`` and ``top_spike_alias64``.
   * - P3
     - Training on every re-execution with event count 0 trains loads to the
       floor after a conservative reset, to alias stamps and to event stamps,
       so loads are delayed on stores they never met.
     - Target miss
     - The SSBF returns whether the deciding stamp came from a store entry,
       and only such re-executions train.
     - ``top_ssbf_resize_replay`` (no test checks the training source).
   * - P4
     - With DSC off, a delayed load whose predicted store lies in an older
       checkpoint, behind a store of its own checkpoint, is split, although it
       would go on once the older checkpoint retired.
     - Minor
     - None for the delay, which is no longer in the design. The same spurious
       SPLIT remains for a load behind a partially overlapping store of an
       older checkpoint. It costs a rollback with DSC off, never a hang.
     - ``top_dsc_off_random``, ``top_split`` (SPLIT within its bound).
   * - P5
     - A store into an invalid entry merges the undefined RAM word into the
       alias stamp, which can then read as newer than every SSN.
     - Minor
     - An invalid entry contributes nothing to the merge. The plan text was
       corrected, the RTL already did so.
     - ``verify_random``, ``verify_wrap`` (random initial RAM contents).

Review of the SSBF timing change
--------------------------------

The SSBF timing change (the line event held a cycle before its row write, a
lookup in a store's write cycle answered without the merged entry, the floor
taken off the same-cycle store and event) was written into the architecture
document together with its RTL, and then reviewed by a reviewer who had only
the requirements and the changed SSBF section. The reviewer worked events in
consecutive cycles, a store and a lookup of one entry in one cycle, work in
flight at a conservative reset, a rollback with a stamp write, and a resize.
Each answer below was checked against ``bsk_ssbf.v``. The SSBF proof takes line
events, stores, lookups, SSN wrap and mode resets as free inputs in every
cycle, so it covers every case below except the rollback of S-T4.

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - S-T1
     - Two line events to one row in consecutive cycles. If the larger of the
       new and the row's stamp were formed in the event cycle, the second event
       could replace the first, which lands only a cycle later, with a lower
       stamp.
     - Fault in the reading of the plan, not in the RTL
     - The RTL forms the larger of the held stamp and the row's stamp in the
       row-write cycle, from the row register, so the first event has landed
       when the second is compared. The plan now says so.
     - SSBF proof (``make formal``), ``top_replay_snoop``, ``top_drain_race``
   * - S-T2
     - An event held from the cycle before a conservative reset, or a store in
       its write cycle at the reset, meets the clear of the valid bits.
     - Risk
     - The largest-stamp trackers count a held event and every store from the
       cycle it is taken, and the new floor is formed from them, so the floor
       covers both whatever the row or entry write does.
     - SSBF proof, ``top_ssn_wrap``, ``top_ssbf_resize_replay``
   * - S-T3
     - The plan did not say in which lookup stage the event, alias and valid
       registers are read.
     - Risk
     - They are read in the second stage, indexed by the registered lookup
       index, beside the held-event compare. The plan now says so.
     - SSBF proof
   * - S-T4
     - A rollback in the cycle of a stamp write.
     - Risk
     - The SSBF has no rollback input. A stamp write that has started always
       completes, and the stamp of a squashed store only over-reports.
     - ``verify_random``, ``top_replay_rollback``. The proof does not model
       rollbacks (known issues, bounded proofs row).
   * - S-T5
     - The invariant as worded leaves out a store during its two write
       cycles.
     - Risk
     - The proof states the property on lookup answers, which cover a store
       from the cycle it is taken (the bypass of the write cycle and of the
       cycle after it), and the plan's wording now counts a store from then.
     - SSBF proof
   * - S-T6
     - The plan did not say how an event stamp with a count above 0 raises the
       floor.
     - Note
     - The floor is an SSN and count pair, compared in the order of event
       stamps and never rounded. Every lookup takes the larger of its answer
       and the floor.
     - SSBF proof
   * - S-T7
     - A lookup's cycle was not defined by stage.
     - Note
     - A lookup's cycle is the cycle of its first stage. An event in cycle N is
       seen by lookups whose first stage is in N or later.
     - SSBF proof
   * - S-T8
     - A store in its write cycle behind a store to the same entry a cycle
       earlier, with a lookup of the entry, needs the earlier store's new entry.
     - Note
     - The entry written in the cycle before is kept a cycle longer and bypasses
       the RAM read, for the store's merge and for the lookups alike. The
       stitched timing of ``make synth`` gives the slack of the second stage.
     - SSBF proof, ``verify_random``

Review of the DTLB fault record change
--------------------------------------

A seed sweep found a page-crossing load whose two pages both fault replaying
forever, because the walk of each part cleared the fault record of the other.
The fix (the fault record kept until the next faulting reply or a context
change, and the first part's fault deciding a split load or store) was written
into the DTLB section of the architecture document and reviewed by a reviewer
who had only the requirements and that section. Each answer below was checked
against ``bsk_dtlb.v``, ``bsk_load_pipe_out.v`` and ``bsk_store_pipe.v``.

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - F-1
     - One record shared by every walk gives no progress bound. A load woken by
       its faulting walk that loses issue arbitration for longer than another
       faulting walk finds the other page in the record and walks again, and
       two or three such loads can keep replacing each other's record.
     - Fault
     - Fixed by the wait table (see the review of the DTLB wait table below).
       Each waiting part keeps its own walk answer until it is issued again,
       and the walker serves the oldest waiting part first.
     - ``dtlb_unit`` (late faults of three and six parts, late split faults,
       more waiting parts than slots), ``top_vm_fault_group3`` and
       ``top_vm_fault_group6`` (three and six loads held 150 cycles after
       each wake, which hang without the wait table), ``top_vm_faults``,
       ``top_vm_cross_holes``
   * - F-2
     - The record could fault an access that the PTE allows (a load after a
       store's D-clear fault, or after a privilege, SUM or MXR change).
     - Fault
     - Already so in the RTL. Only walks that find no valid leaf are recorded
       (V clear, W without R, no R or X, a misaligned superpage, or an access
       fault on a PTE read), which fault for every access. A valid leaf is
       installed, and R, W, X, U, A and D are checked on every hit against the
       access, the effective privilege, SUM and MXR.
     - ``dtlb_unit``, ``top_vm_faults``
   * - F-3
     - The tval and part order of a split access were not stated.
     - Risk
     - Unchanged by the fix. The first part is the lower address, and the tval
       rules are those of the interface specification, which the top tests
       compare with the reference model.
     - ``top_vm_faults``, ``top_vm_cross_holes``
   * - F-4
     - Only the miss of a second part behind a faulted first part was covered.
       A second part that hits could clear the fault or send an ownership
       request, and a split load can still start a walk for its second part.
     - Risk
     - The SQ entry keeps the first part's fault whatever the second part's
       lookup returns (the fault of a split store is the OR of both parts).
       An ownership hint of a faulted store's second part and a walk for a
       faulted load's second part cost only bandwidth and are left. A first
       part that misses still replays the load whatever its second part
       returns.
     - ``pipe_store``, ``top_vm_cross_holes``
   * - F-5
     - Late walk replies, discarded walks and same-cycle clears had no defined
       outcome.
     - Risk
     - Already so in the RTL and the interface specification. A reply to a
       walk that SFENCE.VMA or a ``satp`` or regime change overtook is
       discarded and its accesses walk again, and a clear in the cycle of a
       reply wins over the reply.
     - ``dtlb_unit`` (S5), ``top_sfence_stale``, ``top_vm_sv39_stale``


Review of the DTLB wait table
-----------------------------

The single fault record was replaced by a wait table that keeps each walk answer
for the part that asked for it and starts walks oldest first. The change was
written into the DTLB section of the architecture document and the walker rules
of the interface specification, and reviewed before its RTL by a reviewer who
had only the requirements and that plan. Each answer was checked against
``bsk_dtlb.v`` and ``bsk_dtlb_wait.v``.

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - TF-1
     - A part that missed without a slot waited for a pulse of ``m_wake_tlb``
       that only a walk reply gave, and none might come. Nine loads with one
       ``ssn_older`` tied, so the oldest could not take the slot of a younger
       one, and every slot stayed FAULT until verification passed that oldest
       load.
     - Hang
     - Loads with one ``ssn_older`` are ordered by LQ position behind
       ``lq_commit``, so the order is total. A part that misses without a slot,
       or whose WAIT slot a flush or context change cleared, sets a starved
       flag, and the unit sends an extra pulse once the walker is idle with no
       WAIT slot. A slot taken in the cycle of a free or rollback stays taken.
     - ``dtlb_unit`` (more waiting parts than slots, late faults across a
       flush, a ``satp`` change and a reset)
   * - TF-2
     - A split access whose two pages both translate freed the first part's
       pin when the first part hit, so each part's walk could evict the other
       part's entry while the core held the access, and the access never had
       both translations in one issue.
     - Hang
     - The pipes mark the first part of a split on the lookup. Its DONE slot
       stays until the second part of the same requester looks up without a
       miss, which frees both.
     - ``dtlb_unit`` (translation pinned for a waiting part, random traffic
       with split parts), ``top_vm_cross_holes``
   * - TF-3
     - A reset during a walk left the walker's reply to come after reset,
       where it would be taken as the answer to a new walk.
     - Data corruption
     - The interface specification now states that the walker sees the unit's
       reset and gives no reply after it to a walk requested before it. The
       testbench walker already drops its walk in reset.
     - ``dtlb_unit`` (late faults across a reset), ``top_reset_mid``
   * - TF-4
     - A page table changed without SFENCE.VMA can give a superpage leaf that
       overlaps an entry, and two hitting entries merge two frames into one PA.
     - Data corruption
     - In the reply cycle every entry that the new leaf overlaps and that can
       hit under the same ASID is invalidated. The claim that the DTLB never
       holds two entries for one page was dropped from the plan.
     - ``dtlb_unit`` (new ASID keeps the old one's entry, random traffic,
       overlapping leaves)
   * - TF-5
     - The interface said that the older of two ports takes the youngest slot
       and that equal keys walk in miss order, while the plan let only the
       lowest port displace and walked equal keys in slot order.
     - Minor
     - The interface now states the lowest-port rule. With the LQ position the
       order is total except between the two parts of one access.
     - ``dtlb_unit`` (walk order checked in every late-fault case)
   * - TF-6
     - An entry hit comes before a FAULT slot, so a superpage leaf installed
       later over a faulted page ends the fault, which the interface did not
       allow.
     - Minor
     - The interface now says so, and the install turns every FAULT slot that
       the new leaf covers into DONE.
     - ``dtlb_unit`` (random traffic, overlapping leaves)

Open items of the DTLB wait table
---------------------------------

The two items that the TF rows left open were decided against ``bsk_dtlb_wait.v``,
the squash rules of the load and store pipes and the rollback rule of the
interface specification, and each was driven by a directed test. The rows below
use the prefix TW.

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - TW-1
     - The wait table squashed stores over [``rb_ssn``, ``rb_old_ssn``)
       instead of (``rb_ssn``, ``rb_old_ssn``]. A store at ``rb_ssn``, which
       the rollback keeps, that missed in S1 or S2 of the rollback cycle took no
       slot and set no starved flag, so with no other walk under way the store
       pipe held it for a wake that never came. The youngest squashed store
       kept its slot, and the unit testbench rolled stores back over the same
       wrong range, which hid both.
     - Hang
     - The table uses the range of the store pipe. The unit testbench rolls
       stores back over the range of the interface specification.
     - ``dtlb_unit`` (rollback at both ends of a store range), which fails on
       the RTL before the fix
   * - TW-2
     - A first part of a split that hits an entry keeps its own slot for the
       second part to free, and the second part frees only a DONE slot. A first
       part that found its own slot in WAIT or FAULT would leave it busy after
       the access finished. Before TW-1 this happened when a split store reused
       the SSN of a squashed store whose slot had stayed in FAULT.
     - Hang
     - With TW-1 fixed the state cannot be reached. Every slot belongs to a
       live access, a WAIT or FAULT slot holds a page that missed every entry,
       and any install that covers the page turns the slot into DONE. The
       architecture document gives the reason, and ``a_first_hit_answered``
       asserts it.
     - ``dtlb_unit`` (rollback at both ends of a store range, split with a
       waiting or faulting first part), ``top_vm_cross_first``,
       ``a_first_hit_answered`` in every test. With the RTL before TW-1,
       ``top_vm_cross_first`` fails on the assertion for a split store, and so
       does ``dtlb_unit`` when its kept-store case is left out
   * - TW-3
     - No top-level test reset the unit while translated traffic waited for
       walks.
     - Risk
     - ``top_vm_reset_mid`` runs page-crossing translated traffic with slow
       walks and a reset in its middle.
     - ``top_vm_reset_mid``

Review of the reserved walker code
----------------------------------

The walker answer code 3 was left undefined, and the DTLB installed such an
answer as a leaf. The interface specification now reserves the code and has the
unit take it as an access fault. The changed plan was reviewed before its RTL by
a reviewer who had only the requirements and the plan, and who found the decode,
the wait table and the progress argument sound. The rows below use the prefix
WR.

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - WR-1
     - A walker answer with code 3 over a PTE that would translate was
       installed as a leaf, so a faulty walker could hand out a translation.
     - Data corruption
     - Code 3 is reserved. ``bsk_dtlb`` takes it as an access fault, which
       installs nothing and records the access cause in the wait table.
     - ``dtlb_unit`` (reserved walker answer, random regions with code 3)
       and ``top_vm_walk_reserved``, which both fail on the RTL before the
       fix. The top test fails there on ``a_reserved_no_install``, and without
       that property on a load that the reference model expects to fault
   * - WR-2
     - The top test could be read as comparing a trap against a Spike trace
       with no trap, or as retrying the access in a handler that meets code 3
       again.
     - None
     - No change. The test draws its program in the testbench and checks every
       trap against the testbench reference model. The core model drops the
       faulting operation and goes on with a new path, so nothing retries it.
     - ``top_vm_walk_reserved``
   * - WR-3
     - If a superpage covered the page with the reserved answer, the walk of a
       neighbouring page could install a leaf over it, and the page would hit
       without a walk or a trap.
     - Minor
     - The page at ``0x1003_0000`` is a 4 KiB leaf that no superpage of the
       test space covers, and the page-table builder refuses a leaf in the way
       of a smaller mapping. The test list says so.
     - ``top_vm_walk_reserved``

Review of the pinned-way register
---------------------------------

The register of pinned ways in the MSHR file, formed a cycle before the fill's
victim choice, was written into the architecture document and reviewed before
its RTL was committed, by a reviewer who had only the requirements and the
changed section. The reviewer worked a fill offered and not picked, fills back
to back in one set and in two sets, a stage 2 hold, frees and allocations in
the stage 1 cycle, way flushes and a set with every way pinned, and found no
case in which the register differs from the collection it replaces. The rows
below are the points the plan left unstated. Each answer was checked against
``bsk_mshr.v``, ``bsk_l1_ctrl.v`` and ``bsk_l1_fill.v``.

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run

   * - PW1
     - If stage 2 held a fill for a cycle, or the fill engine registered its
       offer, the register would be formed again for another fill's set and
       the held fill would choose its victim with the wrong mask.
     - Risk
     - Neither stage of the control pipe holds, and the offer comes straight
       from the MSHR flops. A fill that cannot choose a victim is deferred and
       offered again, which forms the register again. The plan now says so,
       and ``a_pin_source`` checks that every fill in stage 2 was taken in the
       cycle before with the same MSHR and line.
     - ``l1d_unit``, ``l1d_unit_stress`` and every top-level test
       (``a_pin_source``)
   * - PW2
     - A free that reached the MSHR flops a cycle late, such as an error
       response registered before it frees the entry, or an UpgradeAck that
       frees it, would be left out of the register one cycle early.
     - Risk
     - An error response frees the entry at the end of the cycle in which it
       arrives on the response channel, and an UpgradeAck does not free it.
       The register takes the same fill-end and error signals that clear the
       busy bits. ``a_pin_ways`` compares the register with the collection
       from the MSHR flops in every cycle, so a missed event fails it.
     - ``l1d_unit``, ``l1d_unit_stress``, ``top_random``, ``top_mshr_full``,
       ``top_miss_stream`` and the way-disable tests (``a_pin_ways``)
   * - PW3
     - A drain lane or the store probe starts an upgrade on the line that a
       fill evicts in the same cycle or before its tag write, and the
       UpgradeAck later sets the fill's line to M.
     - Risk
     - A drain lane is never in stage 2 with the fill. The store probe's hint
       is dropped by the set change of the eviction, and from the next cycle
       the evicted way is in I, so no lookup hits the old line. This is
       unchanged by the register, and the plan now says so.
       ``a_victim_unpinned`` asserts that a fill's victim is never a pinned
       way.
     - ``l1d_unit`` (upgrades, fills and hints in one run), the way-disable
       top-level tests
   * - PW4
     - A way flush of a way that an upgrade holds evicts the line, and the
       UpgradeAck then writes M into a disabled way.
     - Risk
     - The flush reads no mask. Its eviction pass looks the whole line up in
       the MSHR file and retries while an upgrade for it is outstanding, as
       before. Only the fill's victim choice used the old set and skip inputs.
     - ``top_way_random``, ``top_way_resv``, ``top_way_overlap``,
       ``top_way_dirty``
   * - PW5
     - Eight upgrades, or one with only one way enabled, can pin every
       candidate way of a set.
     - Note
     - The fill finds no candidate, is deferred and is offered again once an
       upgrade or another fill has changed the set, as before.
     - No test is known to pin every candidate way of a set.
   * - PW6
     - The register should be reset, kept free of X from a stale offer, proved
       next to MSHR no-loss, covered by cover points, and its paths timed.
     - Note
     - The register is reset. Its next value is not gated with the offer,
       because every term is gated by a busy bit or a granted allocation,
       which are known after reset. The equality is checked in simulation
       only, and no cover point was added. A probe bound into a private build
       of ``l1d_unit`` counted 1,728 fills in stage 2 with a mask that was not
       empty, 75 offers with an upgrade allocation applied and 69 with a free
       applied, so the checker is not idle there. The register's own inputs are not
       among the 200 worst endpoints of ``bsk_mshr`` in the stitched run
       (slack above +383.6 ps).
     - ``make synth`` (stitched run on the RTL of commit d3ac1de)

Review of the store-set predictor
---------------------------------

The store-set predictor with delayed loads, its rollback and decay rules and the
delayed-load counter were written into the architecture and interface documents
and reviewed before their RTL, by a reviewer who had only the requirements and
the changed plan. The reviewer also worked the RAM copies and their sizes, the
last-store write in the cycle after a rollback, wrong and aliased predictions,
delayed loads with DSC on and the timing of the prediction stage, and found no
fault there.

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - SS-1
     - With the SQ full, the stamping store's slot is given to SSN ``s + 128``
       before the re-execution ends, the slot table then holds another SSN and
       the training is dropped, so the load never learns its store.
     - Target miss
     - The slot table is indexed by SSN[7:0] and keeps SSN[11:8] as a check. A
       re-execution starts once ``ssn_complete`` has reached ``ssn_older``, so
       the entry of every store within 128 SSNs of the load survives.
     - ``fwd_pred_random`` (training against a model of the 256-entry table)
   * - SS-2
     - A rollback to a checkpoint behind committed stores invalidated their
       instances, although they are not squashed and their replay writes none,
       so a later load of the set lost its prediction.
     - Minor
     - Only the uncommitted stores are invalidated, from the younger of
       ``rb_ssn`` and ``ssn_verify`` up to ``rb_old_ssn``.
     - ``fwd_pred_random`` (rollbacks with committed stores in the range)
   * - SS-3
     - A training request read before a flush and written after it, and a group
       accepted in the flush cycle, carried pre-flush sets and confidences past
       the flush.
     - Minor
     - Requests in their second or third cycle at the flush are dropped, the
       bypass register takes no dropped write, and a group accepted in the
       flush cycle finds both PC tables invalid.
     - ``fwd_pred_random`` (random flushes against the model)
   * - SS-4
     - A restart stamp of a store younger than the load trained it, so the load
       was delayed on a store it never depended on.
     - Minor
     - Verify sends the load's ``ssn_older`` with the training request, and a
       stamp younger than it does not train.
     - ``fwd_pred_random`` (requests with younger stamps)
   * - SS-5
     - An instance left in the last-store table for 2^19 stores comes back into
       the modular window and names an unrelated live store.
     - Minor
     - Every SSBF conservative reset clears the last-store valid bits, so no
       instance is older than 2^18 plus 128 SSNs.
     - ``top_ssn_wrap`` (SSN wrap with the predictor trained)
   * - SS-6
     - A load that is rightly delayed never re-executes and is never trained
       again, so the decay turns its delay off and it pays a re-execution, and
       often a rollback, once per period.
     - Target miss
     - A training sets the confidence to 3, so the cost is one re-execution per
       colliding load PC every 24,576 committed loads at most. Confirming a
       needed delay would need the commit stamp of every delayed load in the
       predictor, and was not done. The architecture states the cost.
     - The re-execution lines of ``top_spike_alias*`` and ``top_spike_loop*``


Review of the pipelined drain lanes
-----------------------------------

The drain lanes were changed from one store-buffer entry at a time to a
pipeline with four lock slots per lane. The change was written into the
architecture and interface documents and reviewed before its RTL, by a
reviewer who had only the requirements and the changed sections. The reviewer
worked the lookup cadence, grant order, grant errors, fills and MSHR limits
against the lock slots and found them sound. The rows below are the four
findings and their answers.

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - DP-1
     - The plan said that ``s_dr_wr_ready`` also marks the read of a partial
       word. An entry could then release its line while its merged word waits
       in the register, and a victim or snoop taken in between would lose the
       byte and let the late write corrupt the next line in that way.
     - Data corruption (plan text)
     - ``s_dr_wr_ready`` is the bank write grant, which for a partial word is
       the merge write into both copies, as before. The plan's signal table
       was wrong and now says so. ``a_release_locked`` checks that no slot is
       released with a merged word still to write.
     - ``l1d_unit``, ``sb_unit`` and the top-level tests
       (``a_release_locked``, ``a_release_last``)
   * - DP-2
     - Stores that alternate between two lines (X, Y, X, Y) drained at two
       entries in three cycles, because an entry of line X waited for the
       release of the older X entry before it could start.
     - Target miss
     - An entry whose line is held by one lane goes to that lane, behind the
       entry that holds it, and the line keeps a lock in each slot until the
       younger slot releases. The lane writes in entry order, so the bytes
       reach the line in order. Only the other lane is kept off the line.
     - ``sb_unit`` (no line locked by both lanes, memory image compared).
       No test measures a stream of stores over two alternating lines.
   * - DP-3
     - If the words-left test left out the entry granted in the cycle, a lane
       could lock 18 words and the snoop bound table would no longer add up.
     - Minor (plan text)
     - The test counts the entry granted in the cycle from a registered word
       count, so a lane holds at most ten unwritten words. The plan now says
       so, and ``a_words_bound`` checks the count.
     - ``sb_unit``, ``sb_unit_wrap`` and the top-level tests
       (``a_words_bound``); ``top_snoop_hold`` (160-cycle bound)
   * - DP-4
     - If younger cached entries started while an uncached store waited for
       its done pulse, the release pointer, which passes the uncached entry at
       its start, would let a cached store become visible first.
     - Data corruption (plan text)
     - No cached entry starts while an uncached store is in flight, as before,
       so nothing younger can be granted or released before the done pulse.
       ``ssn_complete`` passes the uncached entry only at that pulse. The plan
       now states the rule beside the release pointer.
     - ``sb_unit`` and ``sb_unit_wrap`` (uncached stores among cached ones,
       final memory compared with a reference)

Review of the line marks and the writeback-buffer size
------------------------------------------------------

Fill evictions of lines that no uncommitted load depends on were made to write
no SSBF row, through marks of the L1 line slots, and the writeback buffer was
sized from the dirty miss stream. The change was written into the architecture
and interface documents and reviewed before its RTL, by a reviewer who had only
the requirements and the changed sections. The reviewer found the generation
compare, the load-read and store-write arguments, refetched lines, snoops, the
reservation and the buffer arithmetic sound. The rows below are the three
findings and their answers.

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - DV-1
     - Every store-data write marked its slot, and the 512 setup stores of the
       dirty miss stream wrote while the stream loads already filled the LQ.
       The marks of the setup lines outlived two LQ turns, so the fills of the
       measured window still wrote rows for them, and the figure stayed far
       from the bounds. A probe build of that plan measured 0.165 lines per
       cycle with 100 of 240 loads re-executed. The 8-entry figure of the plan
       came from a build with no eviction row writes at all.
     - Target miss
     - A store write marks its slot only while a load that forwarded may be
       uncommitted (a forward bit per plane). A load that forwards from a store
       already in the L1 sets a late-forward bit, which makes every eviction
       write its row until that load has committed. With both, the advance no
       longer needs to wait for store writes. The buffer is sized from a run of
       the mark logic itself.
     - ``top_miss_stream_dirty`` (figure and re-executions in the window);
       ``bsk_l1_marks_sva`` in every top-level test
   * - DV-2
     - The planned checker shadowed the line of every L1 read until commit. A
       load read line A, A was evicted with a row write, refetched into a slot
       that no read had marked and evicted again without one. That is legal,
       because the first row write already fails the load's stamp check, but
       the checker fired.
     - Minor (checker)
     - The checker ends an entry's watch of a line at the first row write for
       that line, also one in the cycle of the read.
     - ``l1d_unit_marks_watch``; ``bsk_l1_marks_sva`` in every top-level test
   * - DV-3
     - The buffer text gave the holding time as at least 5 cycles plus the L2's
       acknowledgement latency, which read as the 20-to-24-cycle response
       latency of the test and contradicted the measured mean hold.
     - Minor (plan text)
     - W is defined as the time the L2 takes to acknowledge a Writeback (1 to
       20 cycles in the L2 model), and the rule is given once, in the fill
       pipeline text.
     - ``top_miss_stream_dirty`` (mean holding time printed)

Review of the registered PMP copy
---------------------------------

The PMP registers are registered once before the DTLB to shorten the path from
the ports through the PMP check into the S3 wake. This was reviewed after its
RTL had been written and tested, by a reviewer who had only the requirements
and the changed Timing text with the core rules. The reviewer found the copy
current for every access that is not rolled back under rule 4, including split
accesses, accesses woken from the DTLB wait table, silent replay and the first
cycles after a reset.

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - PM-1
     - The bound checker required the copy to equal the ports whenever an S3
       check was valid. A younger load that reaches S3 in the cycle a PMP
       change is applied, before the rollback that rule 4 requires, is legal
       and is checked against the old value, so the checker would fire on a
       legal core.
     - Minor (checker)
     - The checker asserts that the copy equals the ports of the cycle before,
       in every cycle after reset. The stricter compare was removed, because
       the context switches of ``top_atomic_random`` and its variants apply a
       PMP change while a younger access is in S3, and the pre-flight run
       failed on it.
     - ``bsk_lsu_pmp_sva`` in every top-level test
   * - PM-2
     - Rule 4 did not stop the horizon at a pending change of privilege,
       ``satp``, ``mstatus`` or a PMP register, as rule 1 does for an LSU CSR
       write. An AMO, an uncached access or a completing store younger than the
       change could then be performed under the old state and rolled back
       afterwards, leaving its effect in memory.
     - Data corruption (specification text)
     - Rule 4 now says that the horizon does not pass such a change until it
       has been applied. The testbench's core model already held the horizon
       at a pending context change. This was found in the rule, not in the copy,
       and holds with or without it.
     - Core model (``pick_horizon`` stops at a pending context switch); no
       assertion checks the rule on the ports

Bounded proof of the MSHR harness
---------------------------------

A bounded proof of the MSHR harness found the case below in the RTL. The fix
keeps two kinds of error apart: the error record, which loads look up when they
issue again, and the error that a pending wake carries to a waiting drain lane.

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - ME-1
     - MSHR 7 held the line request of a load miss and MSHR 0 the ReadUnique
       of a drain lane. The fill of MSHR 0 ended in the cycle in which MSHR 7
       took an Error, and the lower id woke first. In the cycle between, the
       store probe allocated MSHR 3 for the line of MSHR 7. The allocation
       dropped every error record of the line, MSHR 7's too, and MSHR 7 woke
       with ``wake_error`` low. A drain lane waiting on an ownership request
       in that state looks the line up again instead of dropping its store
       with ``BUS_ERROR``.
     - Lost bus error
     - Each MSHR has a wake-error bit (``wake_error_reg``), set with the Error
       response and cleared when the entry is allocated, and ``wake_error``
       reads it. A new request for the line still drops the error record. A
       record kept past the wake would fault later loads of the line once the
       new request has filled it.
     - ``mshr_unit`` (six directed cases, one of them this one);
       ``a_wake_error`` of ``bsk_mshr_sva`` in ``mshr_unit``, ``l1d_unit``
       and every top-level test; mutants M215 and M216

Store-queue slot of a completed AMO
-----------------------------------

Black-box verification found the case below at the ports of the top. The RTL
broke the existing rule that an SQ slot is free once ``ssn_complete`` has
reached its SSN, so the fix changes no rule and was not reviewed as an
architecture change.

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - SQ-1
     - With DSC off, the atomics unit completes an AMO's SSN at its commit,
       which frees the AMO's SQ slot, while the AMO's checkpoint stays live and
       holds the store-buffer fill at that SSN. Dispatch then gives the slot to
       the store 128 SSNs younger. When the checkpoint retired, the fill read
       the slot, found that store's STORE op, address and data, and wrote them
       into the L1 under the AMO's SSN. In the failing run a SPLIT rollback had
       squashed the store, and a load older than it returned its bytes. An SC,
       failed or not, is exposed in the same way. A plain store is not, because
       only the store buffer completes it. With DSC on the fill reads the slot
       in the cycle after the commit, before any dispatch can reuse it.
     - Data corruption
     - The fill skips every SSN that ``ssn_complete`` has reached, whatever the
       slot holds, and waits only at an SC or AMO that has not completed.
     - ``sb_unit`` (phase ``atomic ahead``), ``top_amo_slot``;
       ``a_fill_not_complete`` in ``bsk_sb_sva``, bound in the store-buffer
       unit tests and every top-level test

Review of SPLIT for an LR with rl
---------------------------------

With DSC off, an LR with rl that holds its DATA result waited at the commit
point for stores of its own checkpoint and raised no SPLIT, because the wait
report counted it as a plain load wait. The rule gained the LR with rl, and the
wait report records such an LR like a FENCE W,R. This was reviewed from the plan
and the changed rule, before the RTL had been tested.

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - LS-1
     - An LR with rl that reaches the consume point before its result, from
       the dispatch slot or after a rollback, would be recorded once as a
       plain load and still hang after its DATA result.
     - Hang (not reproduced)
     - No change. The record is written again every time the LQ entry is
       presented and not taken, and an LR without a result is presented
       again when its result arrives, so the record then carries class CHECK
       and the rl bit. The unit test checks both the dispatch path and the
       read-back with DATA.
     - ``verify_wait``
   * - LS-2
     - The reviewer read the changed list as naming only the FENCE W,R and
       the LR with rl, so a model written from it would not split at a
       re-executed load or at an SC or AMO waiting in the atomics unit.
     - Hang (specification)
     - The list already names a re-executed load and an operation performed
       at the commit point. The first item now says that an LR counts as a
       load there.
     - ``verify_wait`` (re-executed LR, SC or AMO cases)
   * - LS-3
     - Only one of the three failing seeds was to be rerun.
     - Minor
     - None of ``top_order_random_1``, ``_3`` and ``_4`` was rerun when the
       fix was committed. All of ``top_order_random_1`` to ``_4`` later passed
       with the fix in the pre-flight ``.ci/run`` of commit 49be53d.
     - ``top_order_random_1`` to ``_4`` (``.ci/run`` of commit 49be53d)

Review of issues kept over a rollback and of split-load tval
------------------------------------------------------------

The load pipes drop every load issue and re-execution whose LQ index is not
allocated when S1 takes it, and each part of a split load carries its own
address for tval. Both changes were reviewed from the plan and the changed
Load path section, before the RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - LR-1
     - The core keeps a squashed issue of LQ index 0x40 while re-executions
       hold ``s_ld_ready`` low, and dispatches the new path from the cycle
       after the rollback plus one, so a new load takes index 0x40. The held
       issue is then taken with its index allocated, writes the old load's
       value and address into the entry and gives a second result for 0x40.
     - Data corruption (specification)
     - No RTL change. The interface gains the core rule that the drop relies
       on: the core dispatches no LQ index again while it still holds a
       squashed issue of it. The rule is written by the specification, and
       the architecture states it where the drop is described.
     - ``pipe_load`` (issue kept over the rollback and taken one and three
       cycles later, and in random traffic); the core rule itself is checked
       only by the top-level core model, which is not part of this change
   * - LR-2
     - An 8-byte load at ``0x8000_1004`` whose second word is denied by PMP
       reported tval ``0x8000_1008``, while the reference ISA simulator
       splits only at a page boundary and reports ``0x8000_1004``. A bus-error
       record on the second line of a split inside one page did the same.
     - Minor
     - No change. The interface gives the first byte of the faulting part as
       tval for every page or access fault of a split, across a page or not,
       which is the rule of the privileged specification for the portion of
       a misaligned access that faults. The reference ISA simulator differs
       only for a split inside one page, and the test programs run on it take
       no traps. An uncached split keeps the load's address, because its
       misaligned fault is of the whole access.
     - ``pipe_load`` (second-part page fault and access fault across a page,
       bus-error record on the second line in the same page, uncached second
       part); ``top_vm_faults``

Review of the store-address issue check and wait-table answers
--------------------------------------------------------------

The store-address pipe drops an issue whose SSN is not dispatched, the DTLB
wait table frees the slots of an access once the access has its final answer,
and a split store reports the address of its second part when that part
faults. This was reviewed from the requirements and the changed Store path,
Freeing slots and Walker texts, before the RTL had been tested. The reviewer
worked through the rollback cycle, SSN wrap, the hold entries, a walk reply
during a held store's lookup, split stores and loads, and the deadlock of a
younger store without a slot, and found no fault there.

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - SR-1
     - The check relied on a core rule that the interface did not contain. A
       core that keeps a squashed store-address issue (the port had no
       withdrawal) and dispatches its SSN again two cycles after the rollback
       would have the kept issue pass the check once the SSN is dispatched
       again. The squashed store's address would then be written into the
       new store's SQ slot.
     - Data corruption (specification)
     - No RTL change. The interface is amended for the store-address port: a
       squashed store's issue may be withdrawn in the cycle after the
       rollback, an issue that is kept is held until it is taken, and the core
       does not dispatch that SSN again while it holds the issue. Under that
       rule the SSN dispatched in the issue cycle is never the kept one, so
       the same-cycle term of the check stays. The store-data port takes an
       issue in every cycle outside reset (``a_data_always_ready``), so no
       store-data issue is kept over a rollback.
     - ``pipe_store`` (issue taken in the cycle after the rollback, taken
       after a walk, and withdrawn, each followed by the SSN dispatched again
       to another address)
   * - SR-2
     - PMP denied the second 8-byte word of a page, and an 8-byte store at
       ``0x8000_2006`` would fault with tval ``0x8000_2008``. The reference
       simulator checks the part inside one page as a whole and reports
       ``0x8000_2006``.
     - Minor
     - No change. The interface specification gives the first byte of the
       part that faults as the tval of every split access, as the stval rule
       of the privileged specification reads, and the reference model follows
       it. A denial of the second word inside a page therefore reports that
       word, where the reference ISA simulator reports the store's address.
       The Spike test programs take no traps, so they do not meet the
       difference. A split store to I/O still reports its own address,
       because its misaligned fault is of the whole store.
     - ``pipe_store`` (denied word inside a page, and faults of the second
       page)
   * - SR-3
     - Found by a top-level test after the review, not by the review. SR-1
       took the always-ready store-data port to mean that no squashed data
       arrives after a rollback, but a core can still send the data of a
       squashed store in the cycle after the rollback. The store pipe wrote
       it into the SQ slot of its SSN, the store dispatched there next was
       broadcast on ``m_wake_st`` before its own data was sent, and its own
       data then met a full slot (``a_std_once``).
     - Data corruption
     - The store pipe drops store data whose SSN is not dispatched, with the
       same test as the address issue. ``a_sta_write_dispatched`` and
       ``a_std_write_dispatched`` of the store pipe checker assert that no SQ
       write names an SSN past the dispatch point outside a rollback cycle.
     - ``top_kept_std_late``, ``top_kept_std_next`` and
       ``top_reset_random_short`` (fail before the fix, pass after)

Review of the L1 bank order behind fill streams
-----------------------------------------------

A load that was issued again at an even period after a REPLAY with wake NOW met
the fill's write stage every time while lines streamed in, and was refused its
bank for hundreds of cycles. The plan gave loads the other data copy and let a
clean fill's copy 0 write give banks up to them. It was reviewed from the
requirements and the changed plan, before the RTL was written, and every row
below changed the plan. The cycle figures of the failing cases come from the
reviewer's model of the plan's rules, not from the RTL.

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - FB-1
     - During a clean fill stream, both pipes ask for bank b in every cycle.
       In each t+2 pipe 1 must read copy 0 and loses to pipe 0, and in each
       t+3 pipe 0 must read copy 1, because the deferred write holds bank b of
       copy 0, and loses to pipe 1. A flag per pipe, cleared by any grant of
       that pipe, never changes this, so a load of pipe 1 issued again at an
       even period is refused for as long as the stream runs.
     - Target miss
     - Each pipe keeps the word of a refused load as a mark, and a marked load
       goes first on a borrowed bank, the older mark when both pipes have
       one. A load that is issued again within 15 cycles gets its bank by its
       third issue while fills are clean and no snoop, atomic or drain goes
       ahead of the loads, and by its fourth when a fill evicts a dirty line.
     - ``l1d_unit_fill_stream``; ``top_miss_stream_now`` and
       ``top_miss_stream_skew``
   * - FB-2
     - A drain word behind loads waits on bank b, which a load reads in every
       cycle. It loses its bank to the fill write in t+2 and to the deferred
       copy 0 write in t+3, and the loss in t+3 blocks the next take, so the
       clean stream falls to 0.286 lines per cycle.
     - Target miss
     - Only a drain word that goes ahead of loads (store buffer full, atomic
       engine on drain lane 0, or a snoop, victim or way flush waiting for a
       locked line) holds back a take.
     - ``top_miss_stream``, ``top_stream``, ``top_random``
   * - FB-3
     - The t+2 copy 0 write gave banks up to loads but not to the atomic
       word read, which goes ahead of loads, and the atomic engine's word
       write was not in the bank order. With a snoop read in t+3 the read
       could wait past the two cycles that the interface allows behind a
       fill.
     - Specification gap
     - The atomic word read takes a given-up bank like a load. The atomic
       write is listed with the drain words that go ahead of loads, and its
       losses hold back a take like theirs.
     - ``l1d_unit_atomics``
   * - FB-4
     - The plan described the take skip after a load refusal twice, as the
       next take opportunity and as the cycle after the refusal. A refusal in
       t+2 of a dirty fill falls in a take cycle, so the second reading skips
       nothing and the fill phase never moves.
     - Specification gap
     - One rule: the next cycle without a fill in control-pipe stage 2 takes
       no fill. A take in the cycle of the refusal still goes ahead. Dirty
       fills that arrive at the rate of the response channel fall back into
       the old phase after one skip, so a marked load that is kept out of both
       copies again also holds back every take until its mark is freed.
     - ``top_miss_stream_dirty``; ``a_skip_no_take`` in every L1 and
       top-level test
   * - FB-5
     - The copy 0 write enables of t+2 would have waited for the S3 load
       grants, which follow the PMP and PMA answer and the forwarding
       decision.
     - Minor (timing)
     - The banks given up are decoded from the S3 read requests and the
       atomic read request alone. A bank given up to a load that is refused
       in the end costs one more write in t+3.
     - Not timed. No synthesis run was made of this change

Code review of the L1 bank order
--------------------------------

The RTL and bound checkers of the bank order were then read against the changed
plan. The review traced loads, snoop reads, drain and atomic words, dirty
victims and way flushes through both copies and found no path by which a load
reads a stale or half-written word. It did not read the drain, snoop, atomic and
MSHR blocks in full, and the copy comparison it prepared did not finish
building, so the equal copies rested on reading until the check of CR-1. The
rows below are its findings. A row marked open keeps the RTL as it is, and its fix column gives
what bounds the case.

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - CR-1
     - The copy 0 chain of the fill engine gives a later fill's write stage
       and a dirty install priority over the deferred copy 0 write
       (``i_taken_reg``). With fill A taken in t and fill B in t+1, a pipe 1
       load given bank 3 in A's t+2 would have A's bank 3 write lost in t+3,
       and a later load of that line from copy 0 would read the victim's word.
       Two rules outside the fill engine keep the case out: the control pipe
       never picks one requester in two cycles in a row, and a way flush
       starts only with the fill pipeline empty. Nothing checked either rule.
     - Latent data corruption
     - Mended in the checkers, with no RTL change. ``a_taken_not_dropped``
       asserts that no write stage, dirty install or flush read meets a
       deferred write, and ``a_taken_written`` that copy 0 is then written at
       the install address in exactly the banks of ``i_taken_reg``. The L1
       unit testbench shadows both copies from the bank write ports and
       compares every written word once the writes of its cycle have landed.
       A word written in copy 1 alone is compared one cycle later, whatever
       writes it then, so copy 0 may trail copy 1 by one cycle and never
       lead it. An earlier form compared every word one cycle late and
       failed ``l1d_unit``, ``l1d_unit_stress`` and ``l1d_unit_atomics``.
       Its mismatches, found again in bank port traces of the same tests and
       seeds, all belong to one legal case. A fill
       dropped by a snoop in its write stage still writes copy 0 in its
       install stage but frees its way, so the fill taken two cycles later
       can write the same word in copy 1 in the next cycle and leave copy 0
       of a bank given up to a load to its own deferred write. In the traces
       of those three tests and ``l1d_unit_flush_race``, every divergence of
       the copies ended with the next cycle's write and no load was granted
       a word while its copies differed. The check fails if it compares no
       word. With the deferred copy 0 write removed from a copy of the fill
       engine and the fill checker left out of the build, ``l1d_unit`` fails
       on the copy check at cycle 255, the first word left behind. This was a
       single run and is not in the mutant table. No mutant run has shown the
       assertions failing on a dropped write.
     - ``l1d_unit``, ``l1d_unit_fill_stream``, ``l1d_unit_stress``,
       ``l1d_unit_atomics`` (copy check and checkers); ``top_miss_stream``,
       ``top_fill_snoop``, ``top_random`` (checkers)
   * - CR-2
     - ``drain_lost`` is raised only for a drain word that goes ahead of
       loads. A store word behind loads on a bank that no load asks for
       (store buffer not full, the core waiting for it to empty) waits while
       buffered fills with dirty victims are taken every second cycle,
       because nothing moves the fill phase.
     - Drain progress
     - Mended for a word whose bank no load asks for. ``drain_lost`` is now
       also raised for such a word, so that a bank request of a drain lane
       loses at most four cycles in a row to fills, and five with a snoop read
       (microarchitecture, L1 data cache, Drain and fill progress), checked by
       ``a_drain_word_bound``. A word behind a load stream on its own bank is
       still unbounded (CR-8).
     - ``l1d_unit_drain_progress`` (9 cycles lost before the change, at most
       4 after it)
   * - CR-3
     - Once ``mark_strike_reg`` is set, every take waits until the mark is
       freed, and any refusal of the marked word clears its age (a drain word
       ahead of loads, an atomic read or a lost clash), not only a whole-line
       access.
     - Fill progress
     - Open. A hang was later found on a case the review had not listed.
       The mark compare left out the read valid, so an idle pipe that still
       drove the marked word (all zero on ``top_vm_pma_gap`` at seed 1012)
       counted as a refusal every cycle and kept the strike, and with it every
       fill, for good. The compare now takes only a valid read, and
       ``a_mark_freed_0`` and ``a_mark_freed_1`` assert that a mark is free
       16 cycles after the last refusal of its pipe. Refusals of the marked
       word renewed it without a limit of its own. The drain, snoop, atomic
       and MSHR blocks were not read for a dependency on a fill. Mended: the
       strike is freed after ``STRIKE_LIMIT`` cycles, counted in
       ``strike_age_reg``, and ``a_strike_limit`` bounds ``load_starved``
       (microarchitecture, L1 data cache, Drain and fill progress). Strikes
       of the two pipes share the count (CR-9).
     - ``l1_banks_mark`` and ``top_vm_pma_gap_s1012`` (idle pipe on the
       marked word); ``l1d_unit_strike_limit`` (a strike of 31 cycles before
       the change)
   * - CR-4
     - The load read address and enable of every bank now follow the S3
       grants, and with them the drain arbitration, the mark compares,
       ``clash`` and ``borrow_first``. The RAM address is usually the
       tightest input of a bank.
     - Minor (timing)
     - Open. ``make synth`` of a later tree times it. The stitched run passes,
       and the worst path into a bank macro address pin keeps +948.2 ps, but
       ``bsk_l1_banks`` has no layout under the budget of that tree. The
       proposed fix chooses the address of each copy from ``own_free`` and
       ``borrow`` and lets the clash decide only the grant.
     - None
   * - CR-5
     - ``a_skip_no_take`` asserted that ``skip_take_reg`` blocks a take, which
       ``take_ready`` already contains, so it could not fail.
     - Weak assertion
     - Mended. ``a_skip_no_take`` and ``a_skip_no_take_late`` now check the
       FB-4 rule from ``load_blocked``: the first cycle after the refusal
       with no fill in control-pipe stage 2 takes no fill. ``a_skip_ends``
       asserts that the skip is over two cycles after the last refusal. No
       cover point counts the refusals, so a test that passes does not show
       that the rule was reached.
     - Same tests as CR-1
   * - CR-6
     - ``MARK_AGE_LIMIT`` repeated its width, the mark registers had no
       ``_next`` terms, and the word capture had no label. The ``{29'd0,
       ...}`` bank pads assume three bank bits, and the new ports split the
       ``maint_*`` group.
     - Style
     - Mended for the first three: the limit is all ones of ``MARK_AGE_W``,
       ``mark_valid_next`` and ``mark_strike_next`` feed the registers, and
       the capture is labelled. Open for the pads and the port order, which
       were left as they are to keep the change small.
     - Lint and the tests of CR-1

Review of the drain bound and the strike limit
----------------------------------------------

The fixes of CR-2 and CR-3 were reviewed from the requirements and the changed
plan sections, before their RTL was merged. The reviewer found that the drain
bound holds under its stated rules and that the limit holds for a single
strike. The rows below are the findings. A row marked open keeps the RTL as it
is.

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - CR-7
     - The plan did not say that only a valid S3 read takes, renews or
       matches a mark, raises a strike, makes a clean fill give up a copy 0
       bank or counts as a load asking for the bank. An idle pipe on its own
       marked word would keep the mark, and turn the hang of CR-3 into
       strikes of the limit with one fill between them.
     - Hang
     - Mended. The plan defines a load once as a valid S3 read. The RTL
       already formed every such term from ``s_lp_s3_rd_valid``, the mark
       compare since the fix of CR-3.
     - ``l1_banks_mark``, ``top_vm_pma_gap_s1012``; ``a_mark_freed_0`` and
       ``a_mark_freed_1``. No test puts an idle pipe on its marked word
       beside dirty fills and a drain word to bank 0.
   * - CR-8
     - A store to a bank that a load stream reads in every cycle is never
       written while the store buffer has room, and the mode-change limit,
       which includes the drain time, is then unbounded. With loads in every
       other cycle the word waits out a whole burst of dirty fills while
       ``a_drain_word_bound``, restarted in each load cycle, passes.
     - Drain progress
     - Open. The proposed fix sends a drain word ahead of loads after a fixed
       wait and checks the whole wait.
     - None. No test builds the case.
   * - CR-9
     - One ``strike_age_reg`` serves both pipes. A strike of pipe 0 raised 20
       cycles after one of pipe 1 is cleared with it, and pipe 0 can meet a
       dirty fill at its next try, so the grant by s+32 fails for the later
       strike.
     - Fill and load progress
     - Open. The proposed fix keeps an age count per strike bit and bounds
       the hold-back by twice the limit.
     - None. No test overlaps the strikes of the two pipes.
   * - CR-10
     - The plan did not define what sets a strike bit, how ``load_starved``
       is formed, the reset and clear values of ``strike_age_reg``, or
       whether UpgradeAck and way-flush passes are held back.
     - Specification gap
     - Mended in the plan. The RTL already sets a strike bit only when
       whole-line accesses hold both copies of a valid marked read's bank,
       forms ``load_starved`` from the two strike registers and holds back
       UpgradeAck passes but not way flushes.
     - Same tests as CR-3
   * - CR-11
     - If a way flush could start before the last fill ended t+3, its copy 0
       read could follow a snoop read and move the drain grant to T+6.
     - Specification gap
     - Open, by reading only. A flush starts only with no fill in the victim,
       write or install stage, and no fill is taken while it runs, so its
       read does not meet the fills of the bound. No flush row was added to
       the table.
     - None
   * - CR-12
     - A way disable walks the set with two fill-engine passes per set, so
       one way takes at least 256 cycles plus the strikes it meets, against a
       limit of the drain time plus 64 cycles.
     - Specification gap
     - Open. The walk time and how a way disable meets the mode-change limit
       are not stated.
     - None
   * - CR-13
     - The mark window was given as 15 cycles in one place and 16 in others,
       and the limits recurred in prose, checks and tests.
     - Text
     - Mended. The mark window is named once, ``STRIKE_LIMIT`` is derived from
       it, the drain figures stand in the table only, and the bound states
       that it relies on one snoop at a time.
     - None
   * - CR-14
     - ``l1d_unit_drain_progress`` never reaches 5 lost cycles, a partial
       word or a load on the word's bank, and ``l1d_unit_strike_limit`` has no
       overlap of the pipes.
     - Weak test
     - Open. The testbench already holds the WritebackAck latency at 2 to 4
       cycles in both tests. The test reached 4 lost cycles, the bound without
       a snoop.
     - None

Review of the kept MSHR entry
-----------------------------

The entry kept for the oldest refused load was reviewed from the requirements
and the changed plan section, before its RTL was merged. The reviewer found
that the miss-stream target holds with 31 usable entries, and that merges and
allocations of the holder's line in the cycle of a refusal, both pipes refused
at once, cap modes of 1 and 2, drain-lane and uncached requests, errors and
resets are sound. The rows below are the findings, each mended in the plan
before the RTL.

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - KE-1
     - The holder was known by its LQ index alone. A rollback squashes the
       holder, and a new load at the same index misses on another line. Each
       of its refusals restarted the count, and at an MSHR cap of 1 no other
       load could ever allocate.
     - Hang
     - Mended. The holder is known by LQ index and line together, only its
       own refusal restarts the count, and an index match alone never
       replaces the line. The count then frees the entry after 16 free
       cycles.
     - ``mshr_unit_keep`` (the holder's index on another line)
   * - KE-2
     - The kept entry held ``m_wake_mshr_free`` high, so every waiting load
       was issued again and refused while only the kept entry was free. A
       core that does not issue the holder first let the count expire with
       the holder alive, again and again.
     - Starvation
     - Mended. The level counts only the entries beyond the kept one, and the
       holder replays with wake NOW, marked by the MSHR file in its S4 cycle.
     - ``mshr_unit_keep``, ``pipe_kept``, ``top_miss_stream_mshr``
   * - KE-3
     - A split load whose second part held the entry replayed on the first
       part's fill, so the entry stayed free for the whole count.
     - Minor (throughput)
     - Mended. A second part that holds the entry decides the wake of a split
       load whose parts both replay.
     - ``pipe_kept`` (split cases)
   * - KE-4
     - A young load could take a free entry while an older refused load
       slept, so refused loads were not served strictly in age order and the
       stated bound of one kept entry per older load was wrong.
     - Text
     - Mended. A load refused in the cycle in which the kept entry ends may
       take it, and the plan states the bound of two kept entries per older
       refused load.
     - None
   * - KE-5
     - The plan gave the free time of the kept entry as three cycles, but
       each takeover by an older load adds a turn around the core and
       restarts the count.
     - Text
     - Mended in the plan text, which gives the turn, the takeovers and the
       31 entries that the other loads see in a saturated stream.
     - ``top_miss_stream_mshr``
   * - KE-6
     - A load issued on the level can be refused again, and which refused
       load gets a freed entry is now decided by a rule, but the interface
       document did not say so.
     - Text
     - Mended. The interface document gives the rule, the level and the
       NOW replay of the holder.
     - None
   * - KE-7
     - The new text named the mechanism a reservation, the term of the LR/SC
       reservation in the same section, and said that the drain's stores are
       older than every load in the LQ, which holds committed loads.
     - Text
     - Mended. The mechanism is the kept entry (``bsk_mshr_keep``,
       ``KEEP_LIMIT``), and the claim names uncommitted loads.
     - None

Audit of refused requesters
---------------------------

With the kept MSHR entry in the plan, every other place where a requester is
refused, told to come back and then meets newer requesters first-come was
looked for in the RTL. The audit read the RTL, and the rows marked simulated
were run with probes that are not part of the suite. Rows AR-1 and AR-2 share
the cause of the MSHR fault and are mended with it. The others concern other
resources and stay open.

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - AR-1
     - A drain lane asks for an ownership MSHR only in its control-pipe
       turns. With fills taken every second cycle those turns fall in the
       cycles opposite to the ones in which entries free, and a load miss in
       the free cycle takes the entry. Simulated: a lane was refused 15 times
       in a row and got in only when a cycle had no load miss. With DSC on
       the store does not hold commit, so a load loop keeps it out for good.
       An AMO or SC asks through drain lane 0 in the same way.
     - Starvation
     - Mended. A lane refused for want of an entry becomes the holder of the
       kept entry, ahead of any load holder.
     - ``mshr_unit_keep`` (lane cases, which fail on the RTL before the
       change)
   * - AR-2
     - A re-execution that gets RETRY with wake MSHR waits on the level and
       meets the race of the MSHR fault.
     - Starvation
     - Mended. The re-execution's miss carries its LQ index, so it takes the
       kept entry like a load, and its RETRY is woken with NOW.
     - None apart from the load cases
   * - AR-3
     - A fill deferred because the writeback buffer is full retries only at
       its round-robin turn, and a freed buffer entry goes to the first dirty
       victim pass. Simulated on ``top_miss_stream_dirty``: one fill was
       deferred four times and installed 331 cycles after its first
       deferral while about 86 other lines were installed. If the MSHR serves
       a drain lane, nothing bounds it.
     - Starvation
     - Open. A buffer entry kept for the oldest deferred fill would bound it.
     - ``top_starve_wbb``, ``top_starve_wbb_slow`` and ``top_starve_wbb_owned``
       print the wait. A fill was installed up to 3,481 cycles after its last
       Data beat, behind 208 later lines, and every run ended
   * - AR-4
     - With one or two ways enabled, a fill of the same set can evict a line
       two cycles after its install, before the load woken by its fill reads
       it, and the load misses again. Loads get no hold on a fresh line.
       Reading only.
     - Starvation
     - Open.
     - ``top_starve_set_*``. While rollbacks send younger loads of the set
       again, the oldest load waits for the whole run with one or two ways
       enabled, and those tests fail (Starvation probes of the test plan)
   * - AR-5
     - The refused-read mark of a pipe is taken by the next refused load while
       it is free, so a load refused while another word holds the mark has no
       priority, and the bound of the bank order holds only for the load that
       took the mark. Simulated in a unit bench of ``bsk_l1_banks`` on the
       stream of FB-1: one load was refused 333 times in a row while 166
       newer loads of its pipe were granted.
     - Starvation
     - Open. The bound holds for a single refused load per pipe.
     - None
   * - AR-6
     - The oldest part waiting for a DTLB slot displaces the youngest slot
       only if no lower port displaced in the same cycle and the youngest
       slot's owner is not looked up then. Parts between it and the youngest
       holder can take each freed slot first. Reading only.
     - Starvation
     - Open. The bound is the number of parts between the oldest part and
       the youngest slot holder, not two lookups.
     - None
