Bushshrike-LSU microarchitecture
================================

Bushshrike-LSU keeps memory order without an address CAM on either queue. Every
store-queue operation gets a store sequence number (SSN). A load finds the store
it should forward from by prediction and reads exactly that store-queue slot. An
in-order verification pass before commit checks every load against an
address-indexed SSN Bloom filter (SSBF), and the few loads the filter cannot clear
are re-executed against the L1. Decoupled store completion (DSC) lets a verified
store complete while its checkpoint is still live, and silent deterministic
replay (SDR) rebuilds register state after a rollback from load values kept in
the load queue. The mechanisms follow the Decoupled Store Completion and Silent
Deterministic Replay slides (sections SQIP, SVW and DSC/SDR), at the sizes and
with the ISA of this unit.

The design runs on one clock at 333 MHz (3.0 ns) with one synchronous reset. The
port-level behaviour is specified in the interface document. This document
explains how the unit produces it.

Units
-----

=========================== ====================== =============================================
Unit                        Module                 Contents
=========================== ====================== =============================================
SSN and checkpoint tracker  ``bsk_ssn_tracker``    SSN counters, LQ pointers, 16 checkpoint
                                                   marks, dispatch assignment, rollback restore,
                                                   SSBF wrap-reset trigger
Load queue                  ``bsk_lq``             256 entries, dispatch and execute fields,
                                                   committed values kept for replay
Store queue                 ``bsk_sq``             128 entries in slot SSN mod 128, address and
                                                   data copies, wake broadcast
DSC/SDR controller          ``bsk_dsc``            completion eligibility, silent replay port
Forwarding predictor        ``bsk_fwd_pred``       store sets, last-store table, wait marks,
                                                   training
Load pipes                  ``bsk_load_pipe``      two instances, AGU, DTLB, tags, forwarding,
                                                   data, align, split accesses
Store-address pipe          ``bsk_store_pipe``     AGU, DTLB, checks, SQ writes, ownership hint
SSBF                        ``bsk_ssbf``           128 rows of 8 byte-masked stamps in RAM
                                                   copies, row events, conservative reset
Verify pipe                 ``bsk_verify``         in-order verification, re-execution, commit,
                                                   rollback requests
Store buffer                ``bsk_sb``             8 line entries, adjacent coalescing, two
                                                   drain lanes
L1 data cache               ``bsk_l1d``            32 KiB, 8 ways, two data copies, four tag
                                                   copies, 32 MSHRs, writeback buffer
Coherence and snoop unit    ``bsk_snoop``          snoops, SSBF events, snoop answers
Atomics and ordering        ``bsk_atomics``        operations performed at the commit point,
                                                   SFENCE.VMA, reservation set and clear
L1 atomic engine            ``bsk_l1_atomic``      AMO and SC on a locked line, AMO ALU, LR
                                                   reservation and snoop hold, uncached loads
DTLB and access checks      ``bsk_dtlb``,          48 entries, Sv39 and Sv48, PMP, PMA, walker
                            ``bsk_dtlb_wait``,     port, wait table of the missing parts
                            ``bsk_pmp``,
                            ``bsk_pma``
CSRs and counters           ``bsk_csr``,           mode and status registers, mode change
                            ``bsk_reconfig``,      sequencer, event counters
                            ``bsk_counters``
Way-disable flush walker    ``bsk_l1_flush``       eviction requests for disabled L1 ways
Top                         ``bsk_lsu``            instances and wiring only
=========================== ====================== =============================================


Sequence numbers and program order
----------------------------------

SSNs are ``BSK_SSN_W`` bits (20 by default) and are compared modulo 2^20. The
comparison is exact because every SSN that is ever compared lies within 2^18 of
``ssn_verify``. The SSBF conservative reset, triggered each time ``ssn_verify``
crosses a multiple of 2^18, removes every older stamp from the filter, and the
store queue holds only 128 stores. A smaller ``BSK_SSN_W`` (10 in the wrap test)
exercises the wrap quickly.

The tracker keeps ``ssn_dispatch``, ``ssn_verify`` and ``ssn_complete``, and the LQ
pointers ``lq_tail``, ``lq_commit`` and ``lq_head``. Each load records
``ssn_older``, so program order between a load and a store is a comparison of the
load's ``ssn_older`` with the store's SSN. A checkpoint mark is the pair
{``lq_tail``, ``ssn_dispatch``} at the checkpoint's creation. A checkpoint holds
at most 128 loads and 64 stores, so a single checkpoint never fills either
queue.

Load path
---------

Each load pipe has four stages and returns an aligned hit four cycles after
issue.

======= =========================================================================
Stage   Work
======= =========================================================================
S1      AGU, split detection, DTLB request, tag-copy read, SQ read at the
        predicted slot
S2      DTLB answer, tag compare, hit way registered, SQ entry check, MSHR match
S3      PMP and PMA answer, forwarding decision, data-bank address and grant,
        MSHR allocation
S4      data from the pipe's own data copy, merge, align, sign-extend, result and
        LQ write
======= =========================================================================

A predicted SSN ``p`` forwards when ``ssn_complete < p <= ssn_older``, the store
has its address and data, it is a plain store, and its bytes cover every byte of
the load. A store that is not ready replays the load with wake STORE. A partial
overlap, an atomic, or a split load replays it with wake COMPLETE. When there is
no overlap, a load whose prediction carries a wait mark replays with wake
COMPLETE on ``p`` (a delayed load), and any other load reads the L1 and counts a
prediction miss.

Split loads
```````````

A load that crosses an 8-byte boundary goes through the pipe as two parts in
consecutive cycles. S1 keeps the second part in a register and gives it the stage
in the next cycle, so ``s_ld_ready`` is low for that cycle. Each part is
translated and checked on its own. S4 holds the first part for one cycle and
merges it with the second. The first part decides the result when it misses the
DTLB or faults. Otherwise the part with the higher outcome in the order DTLB
miss, fault, DEFER, REPLAY decides, and the first part wins a tie.

Each part carries its own virtual address: the first part the address of the
load, the second part the first byte of the next 8-byte word. The tval of a FAULT
result, which is also the value written into the LQ and later sent with the FAULT
request, is the address of the part that decides the result. A page fault or an
access fault (PMP, PMA or a bus-error record) of the second part therefore gives
the second part's address, whether or not the split crosses a page. For example,
a 2-byte load at ``0x50000FFF`` whose second byte lies on a page with A clear
reports ``0x50001000``. An uncached split is an address-misaligned fault of the
whole load, so it reports the load's address whichever part finds it. S4 keeps
the first part's address next to its outcome for this case and for a fault of
the first part.

Rollback
````````

A rollback squashes, in its own cycle, every pipe occupant whose LQ index lies in
[``rb_lq_ptr``, ``rb_old_lq_ptr``): the access in S1 (a held second part too), in
S2, S3 and S4, the first part held in S4, and the result registers, whose valid
is withheld in that cycle. A squashed access sends no result and writes nothing
into the LQ. A final result of a performed operation is the exception. It always
writes the LQ, and the rollback only keeps it from the core.

You can also keep an issue that was waiting for ``s_ld_ready`` when the rollback
came and send it later, so a load issue can belong to a squashed load although no
rollback is in progress. S1 therefore also drops every load issue and
re-execution whose LQ index is not allocated when S1 takes it, that is, lies
outside [``lq_head``, ``lq_tail``). The rollback has restored ``lq_tail`` to its
mark, and you do not dispatch that index again while you still hold the issue,
so the index stays outside the range until the issue has gone. A load is
allocated from the cycle after its dispatch, which is also the earliest cycle in
which it can be issued. A dropped issue sends no DTLB lookup, takes no wait-table
slot, keeps no second part and leaves the pipe in S1, so it gives no result, no
wake and no LQ write. Its tag-copy and SQ slot reads still go out, because they
change no state, and gating them would put the compare on the RAM enables.

The range is compared on the 8-bit index with a 9-bit length
(``lq_tail - lq_head``), so a full LQ covers every index. Both pointers are
tracker flops. The compare has the form of the S1 rollback compare (the index
minus the range start, against the range length), but its start and length come
straight from flops, whereas the rollback range comes through the mark-table read
on ``s_ckpt_rb_id``. The allocation term is therefore shorter than the rollback
term beside it, and it is one more input of the drop gate in front of the S2
valid, the second-part valid and ``m_tlb_valid``. All three end in flops, since
the DTLB registers its lookup valid before it uses it. Later stages need no such
check, because an access that S1 has taken is allocated and only a rollback can
squash it, which the stage it is in sees in the rollback cycle.

Forwarding prediction
`````````````````````

``bsk_fwd_pred`` is a store-set predictor. Every load PC and store PC that has
met in a re-execution belongs to a store set, and the last-store table remembers
the two youngest dispatched stores of each set. A load is predicted to forward
from the youngest of them that lies in (``ssn_complete``, ``ssn_older``]. When
that store does not cover the load and the load's PC has re-executed recently,
the load waits until the store has completed and then reads the L1. Stores
complete in SSN order, so the load's ``nvul`` is then at least the SSN of every
store of its set that is older than the load.

======================= ======= ==================== =========================================
Table                   Entries Entry                Storage
======================= ======= ==================== =========================================
Load-PC table           512     valid, set id (6),   set ids in 4 ``bsk_ram_1r1w`` copies of
                                wait confidence (2)  512 x 6, valid and confidence in flops
Store-PC table          128     valid, set id (6)    set ids in 4 ``bsk_ram_1r1w`` copies of
                                                     128 x 6, valid bits in flops
Last-store table        64      two instances, each  flops (2,688 bits)
                                valid and SSN (20)
Slot table              256     valid, SSN[11:8],    flops, indexed by SSN[7:0]
                                store PC fold,
                                atomic
Wait marks              256     one bit              flops, indexed by LQ entry
======================= ======= ==================== =========================================

The load-PC table is indexed by a 9-bit XOR fold of PC[16:1] and the store-PC
table by a 7-bit fold. A set id is 6 bits, so there are 64 sets. A set-id RAM
has one copy for each dispatch slot and one for training, because
``bsk_ram_1r1w`` has one read port. Every copy takes the same training write.

Dispatch and prediction take two cycles, as before.

======= ================================================================================
Cycle   Work
======= ================================================================================
``t``   The group is accepted. Each slot reads its own copy of both set-id RAMs, and
        the valid bits and confidence of its load-PC entry are registered.
``t+1`` A load takes its set's instances from the last-store table, or the youngest
        older store of its own group that has the same set id. It selects the youngest
        instance in (``ssn_complete``, ``ssn_older``]. A store with a valid store-PC
        entry writes its set in the last-store table, in slot order. The wait mark of
        every LQ slot of the group is written.
``t+2`` The prediction and its SSN appear on the prediction port.
======= ================================================================================

The last-store table write moves the youngest instance into the older position
and puts the new store in the youngest. Two stores of one group with the same
set leave the two of them. A load sees the table as written by every group
accepted before its own, and its own group through the slot compare.

A rollback can squash both instances of a set, and a merge can move a store PC
to a set whose entry is still empty. A load whose set then has no instance at all
would read the L1 ahead of the store it collided with. When such a load's
confidence is at least 1, it predicts its own ``ssn_older``, the youngest store
older than the load, provided that store has not completed. The load forwards
from that store when it covers the load, and otherwise waits for it, and with it
for every older store.

A load's wait mark is set when its prediction hits, its load-PC entry is valid
and its confidence is at least 1. Every other LQ slot of the group clears its
mark. The load pipe reads the mark in S2 by LQ index and registers it into S3.

Training comes from verify at the end of every re-execution whose deciding stamp
came from a store entry of the SSBF (its ``ssn`` or ``prior``), whether the value
matched or not. The SSBF returns that source with each lookup. A floor, alias or
event stamp names no store that the load met, so it never trains. A stamp of an
AMO or SC, or of a store younger than the load (a stamp left while verification
restarted), does not train. The slot table is indexed by SSN[7:0] rather than by
SQ slot, so that a store's entry outlives its completion. A re-execution starts
only once ``ssn_complete`` has reached the load's ``ssn_older``, so at most 128
SSNs have been dispatched beyond it, and the entry of any store within 128 SSNs
of the load is still there. An entry whose SSN[11:8] differs from the stamp's
has been reused and does not train. Training takes three cycles:

======= ================================================================================
Cycle   Work
======= ================================================================================
``u``   Verify sends the load PC and the stamp SSN.
``u+1`` The slot table gives the stamping store's PC fold, and both training copies
        are read. A request whose stamp is younger than the load's ``ssn_older`` is
        dropped here.
``u+2`` The merge is formed and written into every copy, the valid bits and the
        confidence.
======= ================================================================================

The merge follows the store-set rule:

================================= ===========================================================
Entries before                    Both entries after
================================= ===========================================================
neither valid                     a new set, whose id is the 6-bit XOR fold of the load's
                                  PC[16:1]
only the load entry valid         the load's set
only the store entry valid        the store's set
both valid                        the smaller of the two set ids
================================= ===========================================================

Only the two entries change. Other members of a set that loses its id keep the
old id until they train again. The load entry's confidence becomes 3. A
training request that comes in the cycle after another reads its copies before
the first write lands, so it takes the first request's written values by index
compare. A dispatch read
in a write cycle gets the old set id, which only changes one prediction.

Every 8,192 committed loads, every nonzero confidence falls by 1, so a load
stops waiting between two and three periods after its last re-execution. Its set
stays, so it still forwards from a covering store. A delayed load that was right
to wait does not re-execute and is not trained, so it also stops waiting after
three periods. It then pays one re-execution, which sets its confidence to 3
again. That is one re-execution per colliding load PC every 24,576 committed
loads at most, which the target can carry. Recognising a delay that was needed
would take the commit stamp of every delayed load back to the predictor, and was
left out.

A rollback leaves instances in the last-store table for stores that it squashed.
Left there, such an instance would hide the set's older live instance, and it
would name a different store once its SSN is dispatched again. The stores that a
rollback squashes are the uncommitted ones in (``rb_ssn``, ``rb_old_ssn``], that
is, above the younger of ``rb_ssn`` and ``ssn_verify``. A committed store stays
in the last-store table, because its replay is discarded at rename and writes no
new instance. In the cycle after the rollback every instance whose SQ slot lies
in the squashed range is invalidated. The range holds at most 128 SSNs, and all
stores between ``ssn_complete`` and ``ssn_dispatch`` sit in distinct slots, so
the slot compare is exact for every live instance. It can also invalidate an
instance that completed long ago, which could no longer be predicted. No group
reaches its last-store table stage in that cycle, because dispatch is held in
the rollback cycle and the one after. A squashed load's wait mark is written
again when the load is dispatched again.

Prediction off reports no hit, so it disables both forwarding and delay. A
predictor flush clears every valid bit of the two PC tables and the last-store
table, every confidence, every wait mark and the committed-load count of the
decay, in one cycle. A group accepted in the flush cycle already finds the PC
tables empty. Training requests in their second or third cycle are dropped.

An instance that stays in the last-store table while 2^19 stores go by would
come back into the modular window and name an unrelated store. Every SSBF
conservative reset, which comes at least once every 2^18 stores, therefore also
clears the valid bits of the last-store table.

With DSC off a store completes only when its checkpoint retires. A load delayed
on a store of its own checkpoint would wait at verification for a store that
cannot complete and end in a SPLIT rollback. While ``DSC_OFF`` is set, a load in
S3 ignores its wait mark, so a marked load forwards or reads the L1 like an
unmarked one. With ``SSBD`` set, a load waits for ``ssn_complete`` to reach its
``ssn_older`` before any prediction is looked at, so the mark has no effect and no
load is counted as delayed.

``cnt_dlay`` counts the results of delayed loads.

Each load records ``nvul``, a pair of an SSN and a 3-bit event count ordered by
SSN and then count. A forwarded load records (``p``, 0). A load that reads the L1
records (``ssn_complete``, event count) as they are in its bank-read cycle, so a
store written into the L1 in the same cycle is treated as unseen.

A load that crosses an 8-byte boundary goes through its pipe as two parts in
consecutive cycles, each translated and checked on its own. The parts merge in
S4 and the load's ``nvul`` is the smaller of the two. A miss allocates or merges
into an MSHR and the load replays on the fill.

Store path
----------

The store-address pipe runs the AGU, the DTLB and the access checks, then writes
the SQ address fields. It reads its own tag copy, and when the line is absent or
Shared it sends an ownership hint so that the drain usually finds the line
writable. Store data goes straight into the SQ. When a store has both halves its
SSN is broadcast on the wake port.

======= =========================================================================
Stage   Work
======= =========================================================================
S1      pick the second part, a held store or the new issue, AGU, split
        detection, DTLB request, tag-copy read
S2      DTLB answer, tag compare, hold on a miss
S3      PMP and PMA answer, ownership hint, first part kept
S4      SQ address write
======= =========================================================================

A store that misses the DTLB goes into one of two hold entries and is looked up
again from its first part after the next ``m_wake_tlb`` pulse. While a hold
entry or a second part is valid, ``s_sta_ready`` is low. A held store never
waits for verification, because no wait-table slot stays with an access that
already has its answer (see Freeing slots).

An issue is taken only for a store that is dispatched. The pipe compares the
issued SSN with ``ssn_dispatch`` in S1 and drops an issue whose SSN is younger,
unless that SSN is dispatched in the same cycle. A squashed store issue that the
core still holds after the rollback is taken this way. It then makes no DTLB
lookup, takes no hold entry or wait-table slot, writes no SQ entry and is never
broadcast. The core dispatches that SSN again only after the issue is taken or
withdrawn, so the check never drops the store that is dispatched again. Work
that was already in the pipe at the rollback is squashed by SSN in the rollback
cycle. The store-data port is always ready, so a store-data issue is never held
across a rollback.

A fault is written into the SQ with its cause and tval. The tval is the virtual
address of the first byte of the part that faults, so a fault of the second part
of a split store reports the start of its 8-byte word, whether or not that word
lies on the next page. A split store to I/O faults as misaligned as a whole and
reports the store's own address.

Verification and commit
-----------------------

The verify pipe walks loads and stores in program order, never past the
horizon, and verifies up to two loads and one store per cycle. It reads both LQ
parity banks and the SQ ahead of the commit point, looks the loads' granules up
in the SSBF two cycles later and commits in order. Whenever it has to wait it
restarts from the commit point.

The verify pipe is built from these modules.

======================= =============================================================
Module                  Contents
======================= =============================================================
``bsk_verify``          instances, stamp return, commit
``bsk_verify_fetch``    LQ and SQ reads ahead of the consume point, record buffers
``bsk_verify_issue``    record fields at the consume point, SSBF lookups and stamps
``bsk_verify_order``    what is consumed in each cycle, inside ``bsk_verify_issue``
``bsk_verify_decide``   commit decision on the returned stamps
``bsk_verify_rx``       re-execution, predictor training, rollback requests
``bsk_verify_wait``     wait report at the commit point, SPLIT requests
======================= =============================================================

A store verifies once its address and data are present and it has no fault. It
writes (SSN, 0) into its granule, or both granules of a split store, before any
younger load reads the filter. A load takes its granule's stamp and commits when
the stamp is not newer than its ``nvul``. Otherwise it is re-executed: once
``ssn_complete`` has reached its ``ssn_older``, the verify pipe injects it into the
load pipe of its parity ahead of issued loads. The re-execution reads the L1 only
and compares its value with the LQ value. A match commits. A mismatch writes the
new value, commits and requests a MISMATCH rollback to the load's checkpoint.
Replay then delivers the new value, so every rollback makes progress. Either way
the predictor is trained with the store that last stamped the granule, when the
stamp came from a store entry.

A faulting load or store stops verification with a FAULT rollback request.

SSBF
----

The filter has 128 rows of 8 entries. A row covers a 64-byte line and an entry an
8-byte granule. The row index is a hash of PA[47:6] modulo the active row count.
Hash 0 takes the low line-address bits and hash 1 XOR-folds the line address. The
active size is 1,024, 512, 256 or 128 entries.

An entry holds what the youngest store to its granule left there:

=========== ====== ==============================================================
Field       Bits   Contents
=========== ====== ==============================================================
tag         6      partial tag of the line, PA[18:13]
``ssn``     20     SSN of the youngest verified store to the granule
``mask``    8      bytes of the granule that store wrote
``prior``   20     stamp that covers every other byte of the granule
=========== ====== ==============================================================

Each row also keeps an alias stamp, which covers every store that left an entry of
the row for a store of another line, and a line-event stamp (SSN and event
count). A valid bit per entry, per alias stamp and per event stamp is kept in
flops.

A store verify writes its granule (two for a split store, one per cycle) with its
SSN and its byte mask. When the entry holds the same tag, ``prior`` becomes the
old ``ssn`` if the old mask has a byte outside the new one, and keeps its value
otherwise. When the entry holds another tag, the old ``ssn`` and the alias stamp
are merged into the alias stamp, and ``prior`` takes that merged value. An
invalid entry contributes nothing to the merge, because its RAM word is
undefined, so ``prior`` then takes the alias stamp, or the floor when the alias
stamp is invalid. Store stamps only grow, because a verifying store is younger than every
earlier store. An AMO or SC stamps all 8 bytes.

A lookup carries the load's byte mask for the granule (each part of a split load
its own). It takes the entry's ``ssn`` when the tag matches and the masks share a
byte, the entry's ``prior`` when the tag matches and they share none, and the
alias stamp when the tag differs. An invalid entry gives nothing, because no store
has reached it since the last conservative reset. The result is the largest of that stamp, the
row's event stamp and the floor. A load that touches none of the bytes of the
youngest store to its granule is therefore checked against the store before it,
so a load next to a store in the same doubleword does not re-execute.

A snoop invalidation or downgrade is an event, and so is the L1's own eviction
of a line whose slot is marked (see Line marks under L1 data cache). An
eviction of an unmarked line writes no row, because no uncommitted load can
depend on that line. The event count increments and the row's event stamp takes the larger of
itself and (``ssn_complete``, event count). The write is made before the snoop is
answered and before an evicted line leaves. An event never lowers a store stamp,
so a verified store that has not completed keeps its stamp. The event count clears
when ``ssn_complete`` moves. If it would overflow, the event stamps
(``ssn_complete + 1``, 0).

While a store above ``ssn_complete`` already has bytes in the L1 (the first half of
a line-crossing store, or a second drain lane that finished first), an event
stamps (that SSN + 1, 0). Without this, a load that forwarded from that store
would keep its stamp across a later write by another agent and commit the
store's bytes after an older load had seen the other agent's flag.

A conservative reset clears every valid bit in one cycle and sets the floor to
the largest stamp that can be in the filter. Size and hash changes and the SSN
wrap trigger it.

The entries sit in three 1,024 x 54 copies behind ``bsk_ram_1r1w``, one per lookup
port and one for the store write, which reads the old entry before it writes all
three copies. The store write takes two cycles: the old entry is read in the
first, and the new entry and the alias merge are formed and written in the
second. A store that follows a store to the same entry takes the first one's new
entry by index compare, and so does a lookup that read its copy while that entry
was being written. The lookup stays two stages: the copy is addressed in the
first, and in the second the tag and mask select, the alias, event and floor
stamps are compared in parallel and the result is registered. The event and alias
stamps (128 x 23 and 128 x 20 bits) and the 1,024 entry valid bits are flops,
each array within the flow's default limit of 4,096 bits.

A lookup in a store's write cycle cannot wait for the merged entry. When the
store has the lookup's tag and shares a byte with it, the lookup takes the
store's SSN as the entry stamp. Otherwise the store leaves the lookup's bytes as
they were, and the lookup is answered from the entry and the alias stamp as they
stood before the write. That answer can be lower than the merged entry gives a
cycle later, because the merge widens ``prior`` and the alias stamp, and it is
never lower than the youngest store to the lookup's bytes.

The row write of a line event is made in the cycle after the event, from
registers at the filter's input, to keep the L1's event path short. The stamp
and the row are taken in the event cycle. A lookup in the cycle of the row write
compares its row with the held event and takes the larger stamp, so a lookup in
the event cycle still sees the event, as above. A lookup's cycle is the cycle of
its first stage (the RAM copy read). The event, alias and valid registers are
read in its second stage, indexed by the registered lookup index. The row write
takes the larger of the held stamp and the row's stamp in the write cycle, from
the row register, so a second event to the row in the next cycle is compared
with the first after it has landed.

A store or an event taken in the cycle of a conservative reset would land after
the clear, in a row picked under a size and hash that the reset may retire. The
floor is raised to its stamp in the next cycle instead. A held event of that kind
counts for every lookup in that cycle, and a store is still seen by the index
compare of the lookups issued with it.

The filter's invariant is stated over verified stores in two parts. The contents
never under-report: for every granule, the entry's ``ssn`` (or, for a line whose
tag the entry does not hold, the alias stamp), raised to the row's event stamp
and the floor, is never older than the youngest verified store to the granule
nor than the last event on its line. A held event, and a store taken in a reset
cycle, count as contents in the one cycle before they land, and a store counts
from the cycle it is taken, through the write bypass, until its entry write
lands. A lookup answers for its bytes: for every
byte in its mask, it is never older than the youngest verified store that wrote
that byte, nor than the last event on the line. The first part is the
requirement's third invariant as worded. The second is what verification relies
on, and it is weaker only for a lookup none of whose bytes the youngest store
wrote, which then gets ``prior``. Per entry with a matching tag, ``prior`` is
never older than the youngest verified store to a byte outside ``mask``. A store
stamp is younger than every verified store, so a lookup that shares a byte with
``mask`` can take ``ssn`` alone, even when a stamp of a store that a rollback
squashed left ``prior`` above it.

Decoupled completion and silent replay
--------------------------------------

With DSC on, every verified store may complete. With DSC off, a store may
complete only once its checkpoint has retired. The DSC controller gives the
store buffer the oldest of ``ssn_verify`` and the oldest live checkpoint's mark,
raised to ``ssn_verify`` as it stood when DSC went off, so that a switch never
holds back a store that had already committed. The DSC-off limit is registered,
so the mode bit only selects between it and ``ssn_verify``, and a retired
checkpoint releases its stores one cycle later.

DSC off brings back the checkpoint/store deadlock of the reference slides: an
operation that needs ``ssn_complete`` to reach its ``ssn_older`` waits for a store
of its own checkpoint, which retires only after the operation commits. Verify
reports where it waits, with the operation's checkpoint and ``ssn_older``. An LR
with rl that holds its DATA result waits at the commit point for ``ssn_complete``
like a FENCE W,R, so it is reported as a wait for ``ssn_complete`` too. Verify
keeps the dispatch fields of the next operation to verify in a register, so the
wait shows in every cycle, also while the LQ entry is read again for a new
result. An operation dispatched right at that point, as after a rollback, is
taken from its dispatch slot, because the LQ read would show it three cycles
later. The DSC controller keeps the last load result of every LQ entry and
takes a result at the commit point in its own cycle. It also keeps the SSN part
of every checkpoint mark and answers in the same cycle whether the store lies in
the operation's own checkpoint and is still incomplete. Verify then raises a
SPLIT request at the operation in the cycle after its conditions, and the core
splits the checkpoint there. Eligible stores move in order from the SQ into the
store buffer. The fill skips every SSN that ``ssn_complete`` has already reached,
which can only be an AMO or SC completed by the atomics unit, without looking at
its slot. The tracker frees an SQ slot once ``ssn_complete`` reaches its SSN, so
with DSC off a younger store, possibly squashed since, can hold the slot by the
time the fill gets there. A store merges into the youngest entry when that
entry holds the same line, has not started to drain and holds the store's
immediate predecessor. A store that spans two lines takes two entries, and the
first completes to the SSN before the store, so ``ssn_complete`` passes the store
only once both halves are written.

Entries drain in order through two lanes, described under Store drain below.
``ssn_complete`` moves to an entry's SSN once it and every older entry have been
written.

A rollback to checkpoint ``k`` restores ``lq_tail`` and ``ssn_dispatch`` from mark
``k``, squashes the uncommitted operations after it with their pipe and verify
work, and resets the horizon to the commit point. Committed state stays: the
commit pointers, the store buffer and the SQ slots of committed stores. The core
then dispatches again from the checkpoint. Operations behind the commit point
are silent: a silent load gets its value from the LQ on the replay port and a
silent store keeps its SSN and is dropped. Silent loads never read the L1, so
neither younger own stores nor other agents' writes can reach them, and replay
sends no request to the cluster.

L1 data cache
-------------

The L1 holds 32 KiB in 64 sets of 8 ways of 64-byte lines. It is indexed by
PA[11:6], which equals VA[11:6], so the tag read starts before translation.

=================== ========================================================
Array               Organization
=================== ========================================================
Data                2 copies x 8 banks (PA[5:3]) x two 256 x 64 single-port
                    RAMs; copy ``p`` is read by load pipe ``p`` (by the other
                    pipe when a whole-line access holds the bank), fills and
                    the drain write both
Tags                4 copies (load pipe 0, load pipe 1, store probe, control)
                    x 8 per-way 64 x 36 1R1W RAMs
State, LRU          valid, MESI and pseudo-LRU bits in flops
MSHRs               32 entries in flops: read, ownership and uncached kinds
Writeback buffer    8 lines
=================== ========================================================

The cache is built from these modules.

======================= =============================================================
Module                  Contents
======================= =============================================================
``bsk_l1d``             instances and wiring
``bsk_l1_lookup``       load pipe tag copies, S2 compare, cancel tracking
``bsk_l1_probe``        store probe tag copy and ownership hint filter
``bsk_l1_banks``        bank arbiter and the two data copies
``bsk_l1_ctrl``         control tag copy, control pipe and its stage-2 actions
``bsk_l1_state``        line state, pseudo-LRU, stage-2 compare and victim choice
``bsk_l1_marks``        line marks of the evictions, inside ``bsk_l1_state``
``bsk_l1_fill``         fill engine, way-flush requests, whole-line bank grant
``bsk_l1_victim``       victim choice among enabled, unlocked ways
``bsk_l1_lanes``        drain lane hand-over to the atomic engine
``bsk_l1_drain``        the two drain lanes, lock slots, partial-word merge
``bsk_l1_atomic``       AMO and SC on a locked line, reservation, uncached loads
``bsk_mshr``            MSHRs, request channel, response buffer
``bsk_mshr_alloc``      allocation choice and the miss answer to S3
``bsk_mshr_keep``       entry kept for the oldest refused load
``bsk_wbb``             writeback buffer and writeback channel
``bsk_snoop``           snoop channel and answers
======================= =============================================================

Each bank of each copy takes one access per cycle. Whole-line accesses go first,
then the drain, then the atomic word read, and loads take what is left. A tag or
state change to a set cancels loads in flight to that set, and they replay.

============================== ================================== ==========================================
Requester                      Banks                              Order
============================== ================================== ==========================================
Whole-line access (fill write, all 8 banks of one copy            first, except that the copy 0 write of a
victim read, snoop read,                                          clean victim in t+2 gives up every bank
way-flush read)                                                   that a load or the atomic word read asks
                                                                  for (see Fill pipeline)
Drain word, and the atomic     one bank, both copies for a write, ahead of loads only while the store buffer
engine's word write on drain   either copy for a partial-word     is full, the atomic engine holds drain
lane 0                         read                               lane 0, or a snoop, victim or way flush
                                                                  waits for a locked line
Atomic word read               one bank, either copy              ahead of loads
Load S3 read                   one bank, its own copy, else the   last
                               other copy
============================== ================================== ==========================================

A load reads its own copy when its bank is free there, and otherwise the same
bank of the other copy, so the data of S4 can come from either copy. The drain
leaves a bank free for a load that has to read the other copy, as it does for a
load that reads its own copy. A load that gets neither copy replays with wake
NOW.

In every rule of the bank order a load is a valid S3 read (``s_lp_s3_rd_valid``
with its set, way and bank). An idle pipe still drives a set, way and bank, and
these never take, renew or match a mark, raise a strike, make a fill give up a
bank or count as a load asking for a bank.

When a load must read the other copy and the load of that copy's own pipe asks
for the same bank, one of them is refused. Each pipe keeps a refused-read mark,
the word (set, way and bank) of a load of that pipe that was refused. The mark
is taken by the next refused load of the pipe while it is free, and freed when
a load of that word is granted on the pipe, or at the end of the mark window,
the 16 cycles after the last refusal of that word. A load whose word is its pipe's mark goes first, the
one with the older mark when both are marked, and otherwise the load of the
copy's own pipe goes first.

A load is refused by whole-line accesses only when they hold its bank in both
copies in one cycle. In a stream of clean fills that never happens, because
every cycle has at most one copy held whole (copy 1 in t+2, and copy 1 for a
snoop read in other cycles) and the copy 0 banks written in t+3 are only those
that were asked for in t+2. While no snoop, atomic word read or drain goes ahead
of the loads, a load is then refused only by the other pipe's load on the same
bank. A load that is refused while its pipe's mark is free, and that comes back
to S3 within the mark window, is refused at most once more, by a load of the older
mark of the other pipe, whose mark is then freed. It is granted at its third
try at the latest.

The two copies are both held while a dirty victim is read from copy 0 in t+2,
and while a snoop read of copy 1 meets a copy 0 write in t+3. After a load is
refused in such a cycle, the fill engine takes no fill in the next cycle in
which it could take one, that is the next cycle without a fill in control-pipe
stage 2 (a take in the cycle of the refusal itself still goes ahead). The bank
cycles of the fills behind it then move by one cycle. When fills arrive at the
rate of the response channel rather than that of the fill engine, the next
fills fall back into the old phase, so the skip alone does not always help.
When a marked load is kept out of both copies again, the fill engine therefore
takes no fill until that mark is freed, for at most ``STRIKE_LIMIT`` cycles
(see Drain and fill progress). The fills already taken end their bank
cycles within three cycles, and a load comes back no sooner than four cycles
after its S3, so the marked load then finds a copy free. With dirty victims a
marked load is refused at most once more for the older mark of the other pipe,
and it is granted at its fourth try at the latest.

The control pipe has two stages. Stage 1 picks one requester and reads the
control tag copy, and stage 2 compares the tags and acts. The order is fill
engine, snoop, older drain lane, younger drain lane, way flush, and no requester
is picked in two cycles in a row. A requester that has lost three arbitrations
in a row goes ahead of every requester that has not, so each one gets a slot
within 12 cycles and the way flush cannot be starved by a snoop and a drain lane
that take turns. Fills go through the fill pipeline described below. A way
flush uses the fill engine only while no fill is in that pipeline, and after
each fill at most. A fill that chose its way before a way-disable change
therefore installs before the walk looks at its set, and the walk evicts it. It reads the way's tag in one pass and evicts the line in a
second pass, so that the MSHR lookup of the second pass sees an upgrade
outstanding for it.

Fill pipeline
`````````````

The fill engine takes one received line every two cycles, which is the rate of
the response channel. A fill needs one control-pipe pass. Its stage 2 chooses
the victim and evicts it, the new tag is written into every tag copy in the
next cycle, and the line becomes valid in the install cycle through a second
write port of the state flops, which needs no pass. Between the eviction and
the install the way is in I, so no lookup can hit it, and the victim choice of
any other fill skips it.

.. list-table::
   :header-rows: 1
   :widths: 10 45 45

   * - Cycle
     - Clean victim
     - Dirty victim
   * - t
     - taken, stage 1, fill-buffer read of beat 0
     - as for a clean victim
   * - t+1
     - stage 2: victim chosen, line event (an SSBF row write when the
       victim's slot is marked), victim set to I, pseudo-LRU touched, beat 0
       registered, read of beat 1
     - as for a clean victim, and a writeback-buffer entry allocated
   * - t+2
     - new tag written, new line written into copy 1, and into the banks of
       copy 0 that no load or atomic word read asks for in this cycle
     - new tag written, victim read from copy 0, new line written into copy 1
   * - t+3
     - install, the copy 0 banks given up in t+2 written
     - copy 0 written, victim data into the writeback buffer, install

The tag is written one cycle after stage 2, from a registered way, to keep the
victim choice off the tag RAM write enables. A lookup that reads the tags in
t+2 gets the old tag, because a 1R1W RAM returns old data, but its stage 2 in
t+3 still sees the way in I, so it cannot match. The install is in t+3 for both
kinds of victim.

The next fill can be taken in t+2, so its bank cycles start in t+4 and never
meet those of the fill ahead. This rate holds for clean victims. A dirty victim
holds a writeback-buffer entry from its stage 2 to its WritebackAck, at least 5
cycles in the L1 and on the writeback channel plus W, the cycles the L2 takes to
acknowledge the Writeback (1 to 20 in the L2 model, ``l2_wb_lat_max``), so dirty
victims stream at 8 lines per 5 + W cycles. A fill that finds the buffer full is deferred.

The buffer size comes from the dirty miss stream (``top_miss_stream_dirty``,
20-to-24-cycle L2). There the response channel carries two Data beats and a
WritebackAck per line, so it allows one dirty line per 3 cycles. With 4 entries
an entry was held 18.6 cycles on average, so that rate needs about 6.2 entries in
use, and the next power of two is 8. With 8 entries the mean holding time grows
to 24.8 cycles, because more WritebackAcks wait behind Data beats, and the
buffer allows 0.322 lines per cycle, just under the channel's 0.333. The data of
8 lines is 4,096 bits, which is still within the flop limit.

Both beats are kept in a 512-bit line register for the copy 0 write of t+3.
The banks take one whole-line operation per copy and cycle, and the two copies
can do different operations in one cycle. A snoop read uses copy 1 in the cycle
after the snoop's stage 2. That cycle is never t+2 of a fill, whose t+1 is the
fill's own stage 2, so it can only meet the copy 0 write of t+3.

The copy 0 banks that a clean victim gives up in t+2 are written in t+3,
when copy 0 is otherwise free, from the line register and the registered way.
Copy 0 then holds the new line one cycle after copy 1. No read of the new line
can fall between the two writes, because the line is installed in t+3 and the
first load that can hit it reads a bank in t+5. The next fill's bank cycles
start in t+4, so the copies are equal again before they begin.

The install sets the line's state from the grant (S, E, or M when a drain lane
waits on the MSHR and takes the line at once), gives the waiting lane its
grant, ends the MSHR and raises a set change. The state flops and the set
change have two write ports, one for control-pipe stage 2 and one for the
install, and the two never write one way in the same cycle, because the way
being installed is invalid and skipped by every other pass. Loads and the store
probe compare their set with both changes.

Back-to-back dirty fills would hold every bank in every cycle. A fill is
therefore not taken in the cycle after a drain word lost its bank to a
whole-line access, unless the word is behind loads and a load asks for the same
bank. The rule and its bound are given in Drain and fill progress below. The
takes that load refusals hold back are described with the bank order above.

A victim pass that finds no candidate, or a dirty victim with the writeback
buffer full, defers the fill and writes nothing. An UpgradeAck takes the fill
engine for one pass, whose stage 2 sets the Shared line to E or M. A fill or
UpgradeAck that a snoop has dropped goes through the pipeline without bank or
tag writes and ends at the install stage like any other. A drop mark that is
already in the MSHR when the fill's stage 2 runs (a fill that was deferred and
snooped before its retry) clears the victim choice there, so the fill evicts
nothing and carries no line operation into the next cycle. The write and
install stages therefore check only the snoop of their own cycle.

Drain and fill progress
```````````````````````

Two hold-backs of the fill engine keep the banks from being taken by fills for
good. A drain word that loses its bank holds back one take, and a marked load
that is kept out of both copies holds back every take for a while (a strike).
Both are raised in ``bsk_l1_banks`` and acted on by ``bsk_l1_fill``.

A drain lane loses a cycle when a whole-line access holds its bank in either
copy for a full-word write or a merge write, or in both copies for the read of
a partial word. The lost cycle raises ``drain_lost`` when the word goes ahead of
loads, and also when no load asks for the word's bank in that cycle. Only a
word behind loads whose bank a load asks for raises nothing, because the load
would take the bank even without the fill. As with the banks given up in t+2,
the S3 read requests decide and the grants do not, to keep the grant logic off
this path. The fill engine takes no fill in the cycle after ``drain_lost``.

The bound follows from the fill pipeline and from the snoop unit, which takes
one snoop at a time. The control pipe never picks the fill
engine in two cycles in a row, and a fill holds banks only in t+2 and t+3.
Suppose a bank request of a lane is first refused in cycle T. It can meet only
the fills taken in T-2 and T, whose bank cycles end in T+3, because every lost
cycle keeps the fill of the next cycle out. The request is therefore granted in
T+4 at the latest. A snoop read of copy 1 can fall into T+4 and push the grant
to T+5, and a second snoop read cannot follow within the bound. A way flush reads copy 0 only with the fill pipeline
empty and takes no fill while it runs, so its read meets no fill in the bound
either.

============================== ===================== ===================
Whole-line accesses            Cycles lost at most   Granted in cycle
============================== ===================== ===================
Fills                          4                     T+4
Fills and one snoop read       5                     T+5
============================== ===================== ===================

The count of lost cycles starts again after a cycle in which a load asks for the
bank while the word is behind loads, and after a cycle in which the other lane
holds the bank (the lane order and the merge rule above). Each bank request
meets the bound on its own, so a partial word takes at most twice as long.

A strike bit of a pipe (``mark_strike_reg``) is set when whole-line accesses
hold the bank of a valid read of the pipe's marked word in both copies. It is
cleared when the mark is freed, and at the limit. ``load_starved`` is the OR of
the two strike bits, so it comes from registers, and it holds back every take
of the fill engine, fills and UpgradeAck passes alike. Way-flush passes are not
held back. In the last cycle of the limit both strike bits are cleared and the
marks are kept, so that the marked loads still go first on a borrowed bank.

======================= ======= ==============================================
Name                    Value   Meaning
======================= ======= ==============================================
mark window             16      cycles after a refusal in which the mark lasts
``STRIKE_LIMIT``        30      longest run of ``load_starved``, twice the mark
                                window less 2
``strike_age_reg``      5 bits  cycles in a row with ``load_starved`` high,
                                0 at reset and in every cycle without it
======================= ======= ==============================================

The limit is the longest hold-back that the bank order can use. Let the strike
be raised by a refusal in cycle s. The fills taken up to s end their bank cycles
in s+3. A marked load keeps its mark only if it comes back within the mark
window of each refusal. After the strike it is refused at most once more, for the older
mark of the other pipe, and it is granted at its next try, in s+32 at the
latest. A fill taken in cycle t first holds a bank in t+2, so takes held back
from s+1 to s+30 keep every such try clear of fills. A longer strike could not
help, because a load that is still refused was refused by a drain word or the
atomic word read going ahead of loads, or by a clash, and none of these waits
for a fill. A new strike needs the marked load to be kept out of both copies
again, which takes the bank cycles of a fill taken after the limit, or a snoop
read beside a copy 0 access.

A mark is renewed only by a refusal of a valid read of its word. An idle pipe
still drives a set, way and bank, and a compare without the read valid kept a
mark, and with it a strike, alive for good. The limit also bounds any other
case in which refusals keep renewing a mark.

Two bound checks in ``bsk_l1_banks_sva`` cover these rules:

- ``a_strike_limit``: ``load_starved`` is never high for more than
  ``STRIKE_LIMIT`` cycles in a row.
- ``a_drain_word_bound``: no bank request of a drain lane loses more cycles in
  a row than the last row of the table, counted as above.

The unit tests ``l1d_unit_drain_progress`` and ``l1d_unit_strike_limit`` build
both cases. The first holds 32 received lines behind a full writeback buffer,
releases them so that dirty fills are taken every second cycle, and drains full
words to a bank that no load reads, with the store buffer never full and no
snoop, so the first row of the table applies. The second issues a hit load
every six cycles beside a dirty miss stream, and once a strike is raised it
sends both drain lanes ahead of loads to the load's bank, so the marked load
keeps being refused. It runs twice on each pipe. No hold-back may last longer
than ``STRIKE_LIMIT``, and at least one strike must run to the limit while its load is
still refused.

Pinned ways
```````````

A line in S whose MSHR is an upgrade (CleanUnique, from a drain lane or from the
store probe) keeps its way until the UpgradeAck or the Data response has been
applied, and the MSHR records that way. The victim choice of a fill skips every
way of the fill's set that an upgrade MSHR other than the fill's own one holds.
These are the pinned ways.

The mask of pinned ways is a register in the MSHR file. Its next value is formed
in the cycle in which a fill is offered to the fill engine, from the set of the
offered line and without the offered MSHR. The offer comes straight from the
MSHR flops, and the fill engine takes it in the cycle in which stage 1 picks
it. Neither stage of the control pipe ever holds, so the fill is in stage 2 in
the next cycle, where it reads the register and the victim choice starts from
a flop. The register is written in every cycle, and stage 2 reads it only for
a fill. A fill that finds no candidate, because every enabled and unlocked way
is pinned, or that finds a dirty victim with the writeback buffer full, is
deferred and offered again, and the register is formed again at that offer.

An MSHR changes its kind, line and way only when it is allocated. The register
must equal what stage 2 would collect from the MSHR flops, so the changes made
in the stage 1 cycle are applied to its next value:

- An upgrade allocated in that cycle (from a drain lane or the store probe)
  whose line is in the offered set adds its way.
- An MSHR whose fill ends in that cycle, or that takes an error response on
  the response channel in that cycle, is left out. An UpgradeAck does not free
  the MSHR, which stays busy until its pass through the fill pipeline ends.

Load misses never allocate upgrades, and an uncached MSHR never pins a way. An
allocation or a free made in the stage 2 cycle itself is not in the register,
and a collection in stage 2 would not have seen it either, because the MSHR
flops change at the end of the cycle. A store-probe upgrade of the same way in
that cycle is dropped by the set change of the eviction. A drain lane is never
in stage 2 together with the fill, and from the next cycle the evicted way is
in I, so no later lookup can start an upgrade on the old line. The victim choice
therefore sees exactly the pinned ways it saw when the mask was collected in
stage 2, and no stage or cycle of latency is added. The MSHR checker asserts in
every cycle that the register equals that collection, and the control-pipe
checker asserts that the fill in stage 2 is the one offered a cycle earlier and
that its victim is never a pinned way.

The mask serves fills only. A way-flush pass reads no mask. Its eviction pass
looks the line up in the MSHR file and tries again later while an upgrade for
the line is outstanding.

MSHR allocation
```````````````

A load miss in S3 merges into the MSHR of its line or takes a free entry. Each
cycle at most two entries are allocated. The other requesters come first, in
the order drain lane, uncached store, uncached load of the atomic engine and
store-probe hint, and take slot A. The load misses of pipe 0 and pipe 1 take
what is left, in that order. A load miss that can neither merge nor allocate
is refused and replays with wake MSHR.

Without more, a freed entry goes to whichever miss reaches S3 first. A load
issued again on ``m_wake_mshr_free`` reaches allocation three cycles after the
level, and a miss issued in between takes the entry, so under a miss stream
the same old loads can be refused again and again while younger misses take
every entry that frees. The MSHR file therefore keeps one entry for the oldest
refused load, the holder. ``bsk_mshr_keep`` holds a valid bit, the holder's
line and LQ index, and a count of free cycles.

- A refused load miss becomes the holder when there is none, when the kept
  entry ends in the same cycle, or when the load is older than the holder. Age
  is the distance of the LQ index from ``lq_commit``, so the load pipe passes
  the LQ index of its S3 load (``s_lp_s3_lq_idx``) with the miss. When both
  pipes are refused, the older load is taken. The holder is known by its LQ
  index and line together, because a rollback can put another load at the
  same index.
- While an entry is kept, the store-probe hint and every load miss on another
  line allocate only when two entries are free, so that one stays for the
  holder. Two such allocations in one cycle would need three free entries, and
  the second is refused. A load miss on the holder's line allocates as
  before, whichever load it is, because the holder then merges into it.
- Drain-lane and uncached requests are not held back. They belong to
  committed stores and to the atomic at the commit point, which are older than
  every uncommitted load, and at most 128 stores and one atomic can come ahead
  of the holder.
- A drain lane whose ownership request is refused, because no entry is free,
  becomes the holder itself and takes the kept entry from a load holder. The
  lane asks only in its control-pipe turns, which can fall in the cycles
  opposite to those in which fills free entries, so without the kept entry a
  load miss in the free cycle would take every entry first. While a lane
  holds the entry no load takes it over, and a second lane waits for the
  first to allocate. The holder lane is known by its line.
- The kept entry ends when an entry is allocated for its line by any
  requester, when a load miss on its line merges or allocates, at a reset, and
  after ``KEEP_LIMIT`` (16) cycles in which an entry was free and the holder
  did not allocate. A new refusal of the holder, at the same index and line,
  starts the count again. The limit frees an entry whose holder never comes
  back, because it was squashed, hit a line filled for another miss or is
  held by the core.

``m_wake_mshr_free`` counts only the entries beyond the kept one. It is high
while an entry can be allocated and no entry is kept, and while two can be
allocated when one is kept. The holder itself replays with wake NOW instead of
MSHR, so it comes back alone and does not wait on the level. The MSHR file
registers which pipe's S3 load took or kept the entry (``s_lp_s4_kept``), and
the load pipe turns that load's MSHR wake into NOW in S4. A split load whose
second part holds the entry replays on that part's wake even when the first
part also replays.

A refused load that is not the holder waits for the level. Each time it is
issued again and refused while it is older than the holder, it takes the entry
over, so the oldest waiting load is the holder from its first refusal after
the level rises. A younger load can still become the holder in a cycle in
which the older waiting loads sleep, so a load waits for at most two kept
entries per older refused load, beside the drain-lane and uncached requests.
The kept entry stays free from its release until the holder's next S3, which
is the holder's turn around the core (about five cycles with a core that
issues a NOW replay at once) and one more turn for each older load that takes
the entry over, up to ``KEEP_LIMIT`` counted cycles when the holder does not
come back. A split load whose first part holds the entry while the second
part waits on a fill comes back at once for the first part. In a saturated
miss stream an entry is kept in almost every cycle, so the other loads see 31
entries.

Line marks
``````````

Another agent can write a line unseen once it has left the L1, so an uncommitted
load that read the line, or that forwarded from a store whose bytes are in it,
must meet an SSBF event when the line leaves. A line that no such load can
depend on needs none. The L1 keeps a mark for every line slot (set and way) that
says whether such a load may still exist, and a fill's or a way flush's
eviction writes the SSBF row only when the victim's slot is marked. The line
event on ``m_ev_valid``, which the reservation watches, is raised for every
eviction as before, and every snoop of a held or received line writes the row
as before.

The marks sit in ``bsk_l1_marks`` in flops, as two planes. One plane belongs to
the current generation and the other to the one before it. A plane holds a bit
for each of the 512 slots, a forward bit and a late-forward bit. A generation
starts with a register that takes ``lq_tail`` (the start pointer).

======================================== ======================================================
Event                                    Marks
======================================== ======================================================
Load bank read (S3 grant, either pipe,   sets the slot's bit in the current plane
re-executions included)
Load forward (S3 decision, either pipe)  sets the current plane's forward bit, and its
                                         late-forward bit when ``sb_l1_ssn_valid`` is high
Store-data bank write (drain lanes and   sets the slot's bit in the current plane when a
the atomic engine)                       forward bit is set in either plane or a load
                                         forwards in the same cycle
Generation advance                       clears the other plane, which becomes the current
                                         one, and registers ``lq_tail`` as the start pointer
Reset                                    clears both planes and the start pointer
======================================== ======================================================

The generation advances in every cycle in which ``lq_commit`` has reached the
start pointer. The pointer is reached when ``lq_commit`` minus the pointer,
modulo 512, is below 256. Before it is reached the pointer lies 1 to 256 entries
ahead of ``lq_commit``, so the compare never advances early. A rollback that
moves ``lq_tail`` below the pointer makes the generation wait for the loads
dispatched again into those entries, which only delays it.

An eviction in control-pipe stage 2 writes the row when the slot's bit is set
in either plane, when a load bank read or a marking store-data write of the slot
is made in the same cycle, or when a late-forward bit is set in either plane or
would be set in that cycle.
The plane bits of the stage-2 set are selected by the registered set and then by
the victim way (or the flush way), beside the tag selection that forms
``m_ev_line``.

A bit, a forward bit or a late-forward bit set in a cycle of generation ``g`` is
cleared no earlier than the advance that starts generation ``g+2``, and that
advance waits until every load dispatched before generation ``g+1`` started has
committed. A load that reads, or forwards, in a cycle of generation ``g`` was
dispatched before that cycle, so what it set stays until it commits or is
squashed. A load that forwards from a store depends on the store's line from the
store's bank write on, and it forwards only while ``ssn_complete`` is below the
store's SSN:

- Forward before the write. The load's forward bit is still set at the write,
  so the write marks the slot, and the mark stays while the load is live.
- Forward in the write cycle. The write marks the slot by the same-cycle term.
- Forward after the write. The store has bytes in the L1 and has not completed,
  so ``sb_l1_ssn_valid`` is high and the late-forward bit is set. Every eviction
  then writes its row until the load has committed.

A load that reads in the eviction cycle itself is covered by the same-cycle
term. A slot keeps its bit across a new install, which only costs an event when
the new line leaves.

A mark lasts up to two generations, so a load's read keeps its slot marked
until up to two LQ turns after it. In the dirty miss stream the victims are
lines that only stores wrote, while no load forwarded, so their evictions write
no row. While a load that forwarded is live, every store write marks its slot,
so the evictions of written lines write their rows as before this change.

Snoop progress
``````````````

A snoop never waits for a response of the cluster. It waits only for the
control pipe, for the end of a drain lane's or an atomic's line lock, for the
reservation hold and for writebacks of its own line. None of these waits for
the L2, so every snoop is answered within the bound of the interface document
even when the L2 holds every response while a snoop is unanswered.

A snoop whose line has an MSHR with its response received but not applied (a
Data fill waiting for the fill engine or in the fill pipeline, or an
UpgradeAck) does not wait for the install. Stage 2 answers it at once and marks
the MSHR:

- An Invalidate marks the fill dropped. The install writes no state and ends
  the MSHR, so the waiting loads and lanes look the line up again and miss. An
  UpgradeAck that is marked leaves the line as the snoop left it.
- A Downgrade marks the fill Shared. The line is installed in S, no lane is
  granted, and an UpgradeAck leaves the line in S.
- The answer is SnoopData from the fill buffer when the fill was granted M and
  no earlier snoop has marked it, and SnoopAck otherwise. The SSBF row event is
  written as for a line in the L1, and the reservation is cleared.

The two Data beats of a line arrive in consecutive cycles, and the L2 never
snoops a line between them. A snoop accepted in the cycle of beat 0 reaches
stage 2 two cycles later, after beat 1. The fill buffer has one read port. A
snoop that needs it blocks new fill takes for up to three cycles and reads beat
0 and beat 1 in the first two cycles in which the fill pipeline does not read. The install compares the snoop of its
own cycle with its MSHR, so a mark made in the install cycle still applies.

A snoop that waits for a line locked by a drain lane makes stage 2 refuse any
new grant of that line, so that one snoop waits for the locks already taken and
no more. The refused lane looks the line up again. While a snoop waits for a
lock the drain takes its bank slots ahead of loads and the fill engine takes no
new fill, so every locked word is written within two cycles of its turn (a
partial word needs a read and a write). Every entry older than a locked one is
locked or written, and a lane takes a new entry only while its granted entries
have at most two words left, so the snoop waits for at most ten words per lane
(two, and an entry of eight). A snoop is
held by the reservation for at most 64 cycles from its acceptance, however
often the reservation is set meanwhile. A snoop answer goes onto the writeback channel
ahead of writebacks that are ready, except that a SnoopAck for a line in the
writeback buffer waits for that line's Writeback, as before.

The bound of the interface document (160 cycles) is the sum of these waits.

============================================================ ==============
Wait                                                         Cycles at most
============================================================ ==============
Reservation hold                                             64
Control-pipe slot and stage 2 of the first lookup            13
Locks taken before the lookup: 20 drain words (10 per lane), 40
or one atomic (12)
Control-pipe slot and stage 2 after the release              13
Line data from copy 1 or from the fill buffer                5
Capture and Writeback of the same line, behind up to seven   18
other writebacks
Message in progress on the writeback channel                 2
Total                                                        155
============================================================ ==============

Store drain
```````````

Each drain lane is a short pipeline of store-buffer entries. It has one lookup
in flight at a time and holds up to four entries in its slots (0 to 3). The
store buffer starts entries in order, at most one per cycle, and names the slot
with the request. The store buffer raises the request in the cycle the entry
starts, and the L1 sends the lookup into the control pipe in that cycle. Stage
2 finds the line in E or M, sets it to M and locks it in the named slot, and
the grant reaches the store buffer in the next cycle.

A lane writes the words of its oldest entry that still has words to write, one
word per cycle, and goes on to its next entry in the cycle after the last word.
A granted entry whose lane has nothing older to write starts in the grant
cycle. The lane can start its next entry in the grant cycle of the one before,
so its lookups reach the control pipe every other cycle, between those of the
other lane, while the words are written. A word that loses its bank to a load
delays only the writes, and the two lanes write two words in one cycle when
their banks differ, so the drain catches up once the loads leave the banks
free. In the example below every entry holds one word, and the word of entry 0
loses its bank to a load in t+2. Entries 0 and 1 are both released in t+3.

================ ===================================== =====================================
Cycle            Lane 0                                Lane 1
================ ===================================== =====================================
t                request entry 0, stage 1
t+1              stage 2                               request entry 1, stage 1
t+2              grant, word lost to a load, request   stage 2
                 entry 2, stage 1
t+3              write and release entry 0             grant, write, release, request
                                                       entry 3, stage 1
t+4              grant, write, release, request        stage 2
                 entry 4, stage 1
t+5              stage 2                               grant, write, release
================ ===================================== =====================================

A lane takes a new entry when all of the following hold at the start of the
cycle, and the grant of the cycle is the only input that is not a register:

- its lookup has been answered, or is granted in this cycle,
- it has a free slot,
- its granted entries, the one granted in this cycle included, have at most
  two words left to write,
- no started entry of the other lane that has not released its line holds the
  same line.

The bank grant of the cycle is not among these inputs, so the lane choice does
not lie on a path from the bank arbiter to the control pipe. The limit of two
words left lets the next grant arrive in time for its first word to follow the
last word of the current entry, and it bounds the locked words of a lane to ten
(see Snoop progress).

The word count of the requested entry is formed from registers, so the grant
only selects it. An entry whose line is held by a started entry of one lane goes
to that lane, behind the entry that holds it. That lane writes its entries in
order, so the two entries reach the line in entry order, and the line stays
locked until the younger one releases its slot. Stage 2 grants such a lookup
like any other, because the line is in M. In a stream of stores that alternate
between two lines, each line therefore stays in one lane, and an entry does not
wait for the release of the older entry of its line.

Any other entry goes to the lane that did not take the entry before it when that
lane can take it, and otherwise to the other lane. The two oldest entries are
then in different lanes whenever both lanes take entries in turn, and they are
written in one cycle when their banks differ.

Lines are released in entry order across both lanes. The store buffer keeps a
release pointer at the oldest started entry that has not released its line.
In each cycle the pointer entry and the one behind it release their slots,
each once all its words are written, a last word written in that cycle
included. A written entry therefore keeps its lock until every older entry has
been written, so that another agent never sees a store before an older one.
An entry dropped by a grant error holds no lock and is passed by the pointer.
An uncached entry starts only once every older entry is done, and no cached
entry starts while an uncached store waits for its done pulse, so the pointer
passes an uncached entry when it starts without letting a younger store
become visible before it. ``ssn_complete`` moves to an entry's SSN once it and
every older entry are done (released, dropped, or acknowledged on the uncached
port), as before. The store buffer counts the entries that retire in a cycle
as free in that cycle, so a store read from the SQ can take an entry in the
cycle in which the head entry leaves a full buffer.

The L1 keeps track of which lane holds the older lookup. A lane whose lookup
hits before the older lookup has its grant looks again, and it stops asking
while the older lane waits for a fill, so a locked line never waits on the
cluster. A miss allocates an MSHR (ReadUnique, or CleanUnique for a Shared
line) and the lane waits for its fill or upgrade, which grants it the line at
once when it is the older lane. Every entry older than a granted one is
therefore granted or written.

A full word needs its bank free in both data copies and is written in one
cycle. A partial word is read from whichever copy the loads leave free, merged
with the store bytes as it leaves the bank and written into both copies in the
next cycle, or later from a register when the bank is taken. The other lane
stays off that bank until the merge is written. ``s_dr_wr_ready`` rises only
when a word is written into both copies, which for a partial word is the
merge write, so a slot is never released with a merged word still in its
register. Two lanes write in one cycle when their banks differ. The word
carries its slot, which gives the set and way of the write.

Note that the control pipe takes one lookup per cycle and every entry needs
one. An entry of one word, as in a stream of stores to random lines, is
therefore drained at one per cycle at most, and a cycle in which no lane can
take its turn in the control pipe is lost for good. A lane misses its turn
while its granted entries have three words left to write, while all four slots
are taken, and while the next entry waits for the other lane to release its
line.

The snoop unit takes one snoop at a time, writes the SSBF event, and answers
with SnoopData for a dirty line or SnoopAck otherwise. A snoop to a line locked
by the drain waits for the release (see Snoop progress). The cluster protocol
and the outcome of every race are given in the interface document.

Atomics and ordering
--------------------

AMO, SC, uncached loads and SFENCE.VMA get a DEFER result in the load pipe and
are performed when verification reaches them. The verify pipe stops at such an
operation and hands it to ``bsk_atomics``. The unit waits until ``ssn_complete``
equals the operation's ``ssn_older``, reads the AMO or SC operand from the SQ
through a load pipe's forwarding port, marks the operation performed and sends
it to the L1 atomic port. Its result goes back through the load pipe of the
operation's parity, which writes the LQ with the value valid and gives the final
result four cycles later. The operation then commits. For AMO and SC the unit is
the second source of ``ssn_complete`` in the tracker. The two sources never act
together, because the store buffer holds nothing older than a performed
operation and nothing younger has verified.

In the L1, ``bsk_l1_atomic`` takes drain lane 0 while the store buffer is empty.
It obtains the line in M with ReadUnique, or CleanUnique from S, locks it against
snoops and victims, reads the word in the cycle after the grant, registers the
ALU result a cycle later and writes both data copies. The lock lasts at most 12
cycles. An uncached load goes out as one ReadNoSnoop through an uncached MSHR.

SFENCE.VMA waits for older stores like the others, flushes the DTLB through its
flush port, and raises a REFETCH request once it has committed. A walk that was
requested before the flush, or across a change of ``satp`` or of the translation
regime, is discarded when it returns.

LR/SC reservation
`````````````````

An LR takes its reservation where its committed value is read, and every line
event from there on can end it. The value of an LR that passes its stamp check
is the one the SSBF vouched for at its lookup. An event in the lookup cycle
reaches the lookup, so it sends the LR to re-execution. The value of a
re-executed LR comes from the L1 read of its last re-execution. A line event is
any of these, which the L1 raises on ``m_ev_valid`` whether or not it writes the
SSBF row: a snoop Invalidate or Downgrade, an eviction for a fill, and an
eviction by the way-disable flush walk. A line that is evicted and fetched
again therefore always leaves an event behind it.

The reservation is watched in two places, one after the other, with no gap
between them:

=========================== ==================================================
Span                        Watched by
=========================== ==================================================
From the LR's start cycle   ``bsk_atomics``. It keeps a watch of its own for
to its commit cycle         the SSBF lookup ports and one for the
                            re-execution port.
From the cycle after the    ``bsk_l1_atomic_resv``, which holds the
commit to the SC            reservation as a valid bit and a line address.
=========================== ==================================================

The start cycle is the cycle of the LR's SSBF lookup, or the cycle in which its
last re-execution is sent into the load pipe. The re-execution reads the L1 a
cycle or two later, so an event in between ends the reservation without need.
That costs at most a failed SC.

In ``bsk_atomics`` the lookup watch follows the verify pipe, which decides a
load exactly two cycles after its lookup. For each lookup port it registers the
line and a clean bit for two cycles, and an event on that line clears the bit.
The re-execution watch is a line and a clean bit, loaded whenever a
re-execution is sent and cleared in the same way. When an LR commits, its
reservation is clean if a lookup watch of its line issued two cycles earlier,
or the re-execution watch of its line, is still clean and no event on the line
comes in the commit cycle. A clean LR sets the reservation (``s_resv_set``) in
the next cycle, and an event in that cycle drops the set in the L1. An LR that
is not clean clears the reservation instead (``s_resv_clear``), so that an SC
can never succeed on an older LR's reservation. FAULT requests and bus errors
clear it too.

Verify decides up to two LRs in a cycle and names only the younger one
(``lr_line``). Its watch alone decides the set or the clear, because the older
LR's reservation would be replaced at once. So ``s_resv_set`` and
``s_resv_clear`` are never asserted together, and a bound checker asserts it.

A watch that begins earlier than the LR's start cycle is still safe, because it
only sees more events. The two watches can both match only in that way, since
verification stops while a re-execution runs and restarts behind it. Note that
the lookup watch relies on the two-cycle distance between lookup and decision in
the verify pipe. A bound checker asserts that every LR that commits has a
lookup of its line two cycles before or a re-execution of its line.

In the L1 the reservation is cleared by every SC, by every line event and snoop
lookup of the line, and by a clear from the core. An SC succeeds only with a
valid reservation on its line at its start and at its grant, and only if its
own lookup never found the line absent. The L1 holds off a snoop of the
reserved line for 64 cycles after the set, so that a constrained LR/SC loop
makes progress against another agent.

An SC may succeed after another agent wrote the line before the LR's start
cycle. The LR then returns that agent's value, and the LR and SC are atomic
from there on.

DTLB and access checks
----------------------

The DTLB has 48 fully associative entries with three lookup ports and pseudo-LRU
replacement. It holds 4 KiB, 2 MiB and 1 GiB pages with ASID and global bits, and
installs an Sv48 512 GiB leaf as the 1 GiB page that contains the address. The
LSU does not set A or D, so a clear A bit, or a clear D bit on a store, raises a
page fault. PMP checks 16 entries per access part. PMA is the constant table of
the interface document.

Each lookup carries its requester: the LQ index, ``ssn_older`` and part of a load
part from ports 0 and 1, or the SSN and part of a store part from port 2, and
whether the part is the first of a split access. A part that misses the entries
waits in the wait table (``bsk_dtlb_wait``), and the walker works through the
table one walk at a time. The table keeps the answer of each walk for the part
that asked for it until that part comes back, so you can hold a woken load in
the core for as long as you like and it still finds its own fault or
translation.

Wait table
``````````

The wait table has ``BSK_DTLB_WAIT_N`` slots (8 by default) in flops.

=========== ====== ==============================================================
Field       Bits   Contents
=========== ====== ==============================================================
``state``   2      FREE, WAIT (walk needed), FAULT or DONE
``page``    36     VA[47:12] of the part, sign-extended to the walk VPN
``ssn``     20     SSN of a store, ``ssn_older`` of a load
``load``    1      the requester is a load part (port 0 or 1)
``lq_idx``  8      LQ index of a load, zero for a store
``part``    1      second part of a split access
``access``  1      the walk ended in an access fault (FAULT only)
``entry``   6      DTLB entry that the slot pins (DONE only)
=========== ====== ==============================================================

Two lookups are the same requester when ``load``, ``ssn``, ``lq_idx`` and
``part`` are all equal. Program order is taken from the key {``ssn``, ``load``},
compared modulo 2^21 like an SSN, so a load sorts right after the store that its
``ssn_older`` names. Loads with the same key are ordered by their LQ position
behind ``lq_commit``, which every waiting load has not yet passed. The order is
therefore total except between the two parts of one access, which are taken in
slot order.

The DTLB registers ``lq_commit`` before the table uses it, to keep the input off
the slot choice. This gives the same order, because two positions only swap when
one lies between the old and the new pointer, and a load there committed in the
last cycle after the lookup that freed its slot, so it is neither in S2 nor in a
slot.

Lookup
``````

A translated, canonical lookup in S2 is answered in this order:

1. An entry hits. The answer is a hit or a permission fault, as before.
2. The page matches a slot in FAULT, of any requester. The lookup faults with that
   slot's cause (page fault, or access fault when ``access`` is set).
3. Otherwise the lookup misses and the part replays with wake TLB. The requester's
   own slot is rewritten as WAIT with this page. A requester without a slot takes
   a free one, ports in order 0, 1, 2. When no slot is free, the lowest port that
   needs one takes the youngest slot if its own part is older. At most one part
   takes another part's slot in a cycle, and a part that gets no slot is woken as
   described under Wake.

The lookup also decides what happens to its requester's own slot:

=============================================== ================================
Lookup of the requester                         Own slot
=============================================== ================================
misses                                          WAIT with this page
hits an entry, first part of a split            kept
hits an entry, otherwise                        freed
faults on the slot's own page, no entry hit     kept
any other fault                                 freed
second part that does not miss                  also frees the first part's
                                                DONE slot
=============================================== ================================

A FAULT slot is not freed by the lookup that reads it. A load part can fault in
S2 and still leave the pipe with another result (the other part of a split load
replays, or the lookup is squashed), and its next issue must find the same fault.
The first part of a split keeps its DONE slot, and so its pinned entry, until the
second part has a translation in the same issue. Otherwise each part's walk could
evict the other part's entry while the core holds the access. Only a DONE slot is
kept this way, and the second part frees only a DONE slot. A first part that hits
an entry never finds its own slot in WAIT or FAULT, because such a slot was taken
by a lookup of the same page that missed every entry, any install that covers the
page turns the slot into DONE, and a flush or context change frees it. The slot
is the part's own, because a rollback frees the slots of every access it
squashes. ``a_first_hit_answered`` checks this in every test outside the cycle
of a discard. In that cycle the lookup already compares against the new ``satp``
while the slot still waits for a walk of the old context, and the discard frees
it at the same edge, which ``a_discard_frees`` checks.

A FAULT slot of another requester answers every lookup of its page. RISC-V allows
this because an implementation without Svvptc may keep an invalid translation
until SFENCE.VMA. It also lets loads that share a faulting page fault without a
second walk.

Walk
````

When the walker is idle, the oldest WAIT slot is picked from the registered table
and its page goes out on the walker port in the next cycle. A miss in S2 in cycle
``t`` can therefore be requested in ``t + 2`` at the earliest. WAIT slots with the
same page stay WAIT during the walk.

``bsk_dtlb`` decodes the reply code in the cycle the reply arrives:

============ ====================================== ===============================
Code         Leaf                                   Outcome
============ ====================================== ===============================
0 none       V set, R or X set, no W without R,     installed
             superpage PPN aligned
0 none       any other                              page fault
1 page       ignored                                page fault
2 access     ignored                                access fault (``access`` set)
3 reserved   ignored                                access fault (``access`` set)
============ ====================================== ===============================

A reserved code is taken as an access fault, so a faulty walker can never
install an entry, pin a slot or invalidate overlapped entries. It goes through
the same record as code 2, and its slots answer with the access-fault cause.

The reply is applied to every slot in the cycle it arrives, including slots
that a lookup writes in that cycle:

- A faulting reply turns every WAIT slot with exactly the walked page into FAULT.
- A leaf is installed into the victim entry, and every WAIT or FAULT slot whose
  page lies inside the new entry (a 2 MiB or 1 GiB leaf covers more than the
  walked page) turns into DONE with ``entry`` pointing at it. Slots covered by the
  leaf are never walked again.

The victim is chosen among entries that no DONE slot pins, so a translation stays
in the DTLB until its requester has hit on it. At most eight entries are pinned,
which leaves at least 40 for replacement.

In the reply cycle every entry that the new leaf overlaps, and that can hit under
the same ASID, is invalidated. An overlap needs a page table that was changed
without SFENCE.VMA, but two hits would merge two frames into one PA. The field
compares against the walked page use registers only, and the reply size picks
among them.

Wake
````

``m_wake_tlb`` pulses in the cycle after every reply, and a part that was in the
pipe during the pulse replays with wake NOW. A part that missed without a slot
has no walk of its own, and neither has a part whose WAIT slot was cleared by a
flush or a context change. For these the table sets a starved flag. While the
flag is set and the walker is idle with no WAIT slot left, the unit sends an
extra pulse, at most every other cycle. Such a part then looks up again and
either takes a slot or finds every slot held by an older part.

Freeing slots
`````````````

============================================= ===================================
Event                                         Slots freed
============================================= ===================================
Lookup of the requester                       as in the table above
LQ write of a load result (DATA, FAULT or     every slot of the load
DEFER, on ``m_exe_*``)
SQ address write of a store                   every slot of the store
Rollback                                      slots of squashed loads (LQ range)
                                              and stores (SSN range)
SFENCE.VMA flush, ``satp`` or regime change   all, and the walk is discarded
Reset                                         all
============================================= ===================================

A FAULT slot is freed once its access has its final answer. For a load this is
the result written into the LQ, after which the core does not issue the load
again. For a store it is the SQ address write, and a store is issued only once.
The DTLB registers both writes and frees the slots in the next cycle. The same
write frees a slot that the second part of a split access took while the first
part faulted. A slot therefore never waits for verification or for a rollback.
The parts that hold the slots finish without help from the store-address port,
and a store held for lack of a slot gets one.

A rollback squashes the loads whose LQ pointer lies in
[``rb_lq_ptr``, ``rb_old_lq_ptr``) and the stores whose SSN lies in
(``rb_ssn``, ``rb_old_ssn``], the same ranges as the pipes, so the store at
``rb_ssn`` keeps its slot. Lookups in S1 or S2 whose requester the rollback of
the same cycle squashes take no slot, so a squashed access never leaves a slot
behind. A slot that a part takes in the cycle of a rollback or a free stays
taken.

Progress
````````

Every access that waits for a walk ends with its own fault or translation. Take
the oldest unfinished access in program order. When it misses, it gets a slot
within two lookups, because no slot holds an older requester and the order is
total. No later miss can take its slot, its walk is the next one started, and the
answer waits until it is issued again, when it finishes. For a split access the
first part's translation stays pinned while the second part walks, so both parts
translate in one issue. The next access in order then becomes the oldest. With
no more than eight waiting parts no slot is ever taken from another requester,
and every part is answered after at most one walk of its page.

A split load takes its result from the first part when that part faults, even if
the second part misses. The store-address pipe does the same for a split store. A
second part that misses while its first part faulted in S3 is not held for a walk
but goes on to write the first part's fault into the SQ, and it sends no
ownership request. A page-crossing access whose two pages both fault has one slot
per part, and each slot keeps its fault until the access has its result or SQ
write.

RAMs
----

=============================== ===================================================
Array                           Organization
=============================== ===================================================
LQ dispatch fields              2 parity banks, 1R1W, written at dispatch, read by
                                verify
LQ execute fields and values    2 parity banks x 2 copies (verify, replay), 1R1W
SQ address fields               4 copies (two forwarding reads, verify, store
                                buffer), 1R1W
SQ data                         3 copies (two forwarding reads, store buffer), 1R1W
L1 data and tags                as above
SSBF entries                    3 copies (two lookups, store write) of 1,024 x 54,
                                1R1W
SSBF valid, alias and event     flops
stamps, predictor, DTLB, MSHRs,
store buffer, state bits
=============================== ===================================================

Every RAM sits behind ``bsk_ram_1p`` or ``bsk_ram_1r1w``. The simulation view is a
behavioural model, and the ASAP7 view instantiates the platform's fakeram and
fakeregfile macros. A 1R1W RAM returns the old data when a location is read and
written in the same cycle. Units that need the new value bypass it themselves.

Mode changes
------------

A write to ``mode`` is taken by ``bsk_csr`` and stored at once. ``bsk_reconfig``
switches every mode output in the next cycle and keeps the change busy for two
more cycles, until no load that read its mode in S3 before the switch is left in
a load pipe. Verification stops at the checkpoint boundary from the write until
then, so no SSBF lookup spans a size or hash change and no store crosses a DSC
switch half verified. The SSBF conservative reset and the predictor flush are
one-cycle pulses in the switch cycle. A second write to ``mode`` waits on
``s_csr_ready`` while the change is busy, so changes never overlap.

``bsk_l1_flush`` compares ``WAY_EN`` with its value in the previous cycle. It
keeps a mask of ways still to flush and walks them one at a time through all 64
sets, one eviction request per set on the L1 control pipe. A way that is enabled
again stops at the next request boundary, and a way disabled again during its
own walk starts over from set 0. ``FLUSH_BUSY`` covers the cycle of the change,
the walk and every request that has not finished.

``bsk_counters`` holds the sixteen 64-bit event counters. Each adds the number of
its events in the cycle, up to two, and a CSR write replaces the sum.

Timing
------

The paths to watch at 3.0 ns are the AGU into the tag RAM address, the DTLB
compare feeding the tag compare in S2 (the hit way is registered and the data
RAM is clocked at the end of S3), the SSBF read (two stages), the verify chain
of two loads and one store, the two-cycle predictor lookup, the 32-way MSHR
match and the 16-entry PMP check.

The S3 miss valids come late, because they depend on the PMP and PMA answer.
The MSHR file forms the miss answer of both slots (``miss_ack``, ``miss_id``)
for each of the four pairs of miss valids from early signals: the tag-stage
matches, the last allocations, the free entries, the cap and the other
requesters. The valids then only select one of the four answers, so the path
from the PMP check to ``s4_wake_reg`` crosses a 4:1 select in the MSHR instead
of the whole allocation choice. The store probe hint is part of each answer,
because a valid miss on the probe's line drops the hint.
The holder's line is compared with the S3 miss lines as an early signal, and
the age of a refused load is compared with the holder's only on the way into
the kept-entry flops. The kept flag of a load reaches the load pipe from a flop
in S4 and only selects the NOW wake there.

The L1 bank grant of S3 goes back to the load pipe in the same cycle, and it
settles which copy a load reads and which load goes first on a borrowed
bank, from the S3 bank requests, the refused-read marks (flops), the whole-line
holds (flops of the fill engine and the snoop read) and the drain and atomic
grants. The copy 0 write enables of a clean fill's t+2 do not wait for that
result. The banks that the fill gives up are decoded from the S3 read requests
and the atomic read request alone, so a bank given up to a load that is refused
in the end costs one more bank write in t+3 and nothing else. The copy that each
load read is registered into S4, where it adds a 2:1 select in front of the
bank select of the load data.

The PMP registers (``s_pmpcfg``, ``s_pmpaddr``) are registered once in
``bsk_lsu`` before the DTLB, so the check in S3 starts from a flop instead of
the core's CSR file. The copy lags the port by one cycle. Rule 4 of the
interface document applies a PMP change only when every older memory operation
has committed and then rolls back and dispatches again every younger one, so an
access that reaches S3 after a change was dispatched at least one cycle after
it and sees the new value. The load pipe forms its S3 wake for each MSHR answer
and for the L1 path from early signals, and the late miss answer only selects
one of them.
