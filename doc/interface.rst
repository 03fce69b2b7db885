Bushshrike-LSU interface
========================

``bsk_lsu`` is the load-store unit of a checkpoint-based RV64GC core. It sits
between the core's dispatch, issue and checkpoint logic and the cluster L2. This
document gives every port of ``bsk_lsu``, the cycle rules of each port group, the
rules that the core must follow, the cluster protocol, the CSRs and the reset
behaviour. You can build a reference model of the unit from it.

Conventions
-----------

The unit has one clock (``clk``, 333 MHz) and one synchronous, active-low reset
(``rst_n``). A port name begins with the channel it belongs to. Channels prefixed
``s_`` are those on which the unit receives the transfer, and ``m_`` those on which it
sends it, so a ``ready`` carries the prefix of its channel (``s_ld_ready`` is an
output). A channel with a ``ready`` transfers in every cycle in which ``valid`` and
``ready`` are both high. The unit never makes a ``ready`` depend on the ``valid`` of
the same channel. A sender must hold a channel's payload stable while ``valid`` is
high and ``ready`` is low, and must not drop ``valid`` before the transfer, except
for a squashed issue (see Load result). Ports without a ``ready`` must be accepted
in the cycle they are valid.

Widths and encodings are defined in ``rtl/bsk_defines.vh``. In the tables, ``SSN``
stands for ``BSK_SSN_W`` (20 bits by default), ``LQP`` for the 9-bit LQ pointer
(index plus wrap bit) and ``LQI`` for the 8-bit LQ index. ``BSK_SQ_IDX_W`` sets
the SQ to 2^``BSK_SQ_IDX_W`` entries (128 by default), and ``BSK_SSBF_ROW_W`` the
SSBF to 2^``BSK_SSBF_ROW_W`` rows of 8 entries (1,024 entries by default).
Per-slot and per-pipe signals are packed vectors with slot or pipe 0 in the
least significant bits.

Sequence numbers and positions
------------------------------

Every store-queue operation (store, SC, AMO) receives a store sequence number
(SSN) at dispatch. SSNs count up by one per SQ operation and wrap modulo
2^SSN. They are compared modulo 2^SSN: ``a`` is older than ``b`` when
``(b - a) mod 2^SSN`` lies in ``[1, 2^(SSN-1))``. The unit guarantees that any two
SSNs it compares lie within 2^(SSN-2) of each other. The SSBF also takes a
conservative reset, counted in ``cnt_srst``, each time ``ssn_verify`` reaches a
multiple of 2^(SSN-2).

Every load-queue operation (load, LR, SC, AMO, FENCE, SFENCE.VMA) receives an LQ
pointer. The low 8 bits are the LQ index and the top bit flips each time the index
wraps.

The program position of an operation is the pair (LQ pointer, ``ssn_older``),
where ``ssn_older`` is the SSN of the youngest SQ operation older than it. A store
lies before position (``p``, ``s``) when its SSN is not younger than ``s``. A load lies
before it when its LQ pointer is older than ``p``. An operation that takes both an
LQ entry and an SSN (SC and AMO) has ``ssn_older`` equal to its own SSN minus one.

The unit keeps these counters and shows them on the commit group:

==================== =======================================================
Counter              Meaning
==================== =======================================================
``ssn_dispatch``     SSN of the last SQ operation dispatched
``ssn_verify``       SSN of the last SQ operation verified (committed)
``ssn_complete``     SSN of the last store written into the L1 or performed
                     on the cluster. Never younger than ``ssn_verify``.
``lq_tail``          LQ pointer that the next dispatched LQ operation receives
``lq_commit``        LQ pointer of the oldest LQ operation not yet committed
``lq_head``          LQ pointer of the first entry of the oldest checkpoint
==================== =======================================================

After reset all six are zero. The first SQ operation dispatched after reset gets
SSN 1 and the first LQ operation gets LQ pointer 0.

Operation classes
-----------------

================ ==== ===== ===== =========================================
Class            Code LQ    SQ    Issued on
================ ==== ===== ===== =========================================
``LOAD``         0    yes   no    load-issue port of its LQ parity
``STORE``        1    no    yes   store-address and store-data ports
``LR``           2    yes   no    load-issue port
``SC``           3    yes   yes   load-issue port and store-data port
``AMO``          4    yes   yes   load-issue port and store-data port
``FENCE``        5    yes   no    never issued
``SFENCE``       6    yes   no    load-issue port (rs1 value as ``base``)
================ ==== ===== ===== =========================================

``size`` is log2 of the access size in bytes. ``aux`` carries the fields below.
Bits that are not listed must be zero.

================ ============ ==========================================================
Class            Bits         Contents
================ ============ ==========================================================
``LR``, ``SC``   5, 4         aq, rl
``AMO``          5, 4, 3:0    aq, rl, function (``BSK_AMO_*``): swap 0, add 1, xor 2, and 3,
                              or 4, min 5, max 6, minu 7, maxu 8. Other codes are not used.
``FENCE``        7:4, 3:0     predecessor and successor sets, I O R W from the high bit
``SFENCE``       1, 0         rs2 is not ``x0``, rs1 is not ``x0``
================ ============ ==========================================================

Dispatch
--------

The core dispatches up to three slots per cycle in program order. At most two
slots take an LQ entry and at most one takes an SQ entry. Valid slots are
contiguous from slot 0.

=========================== ====== ============ ==========================================
Signal                      Dir    Width        Meaning
=========================== ====== ============ ==========================================
``s_disp_valid``            in     3            slot valid, contiguous from slot 0
``s_disp_op``               in     3 x 3        operation class
``s_disp_size``             in     3 x 2        log2 of access bytes
``s_disp_signed``           in     3            sign-extend load data
``s_disp_aux``              in     3 x 8        aq, rl, AMO function, fence sets, SFENCE.VMA flags
``s_disp_pc``               in     3 x 64       PC of the instruction
``s_disp_ckpt_valid``       in     1            checkpoint-create marker present
``s_disp_ckpt_slot``        in     2            marker sits ahead of this slot (0 to 3)
``s_disp_ready``            out    1            a group is accepted this cycle
``s_disp_ckpt_full``        out    1            the open checkpoint is at its limit
``s_disp_lq_ptr``           out    3 x LQP      LQ pointer of each LQ slot
``s_disp_ssn``              out    3 x SSN      SSN of each SQ slot
``s_disp_ssn_older``        out    3 x SSN      ``ssn_older`` of each slot
``s_disp_silent``           out    3            slot is silent (see replay)
``s_disp_ckpt_id``          out    4            id of the checkpoint the marker creates
=========================== ====== ============ ==========================================

A group is accepted in a cycle in which any of ``s_disp_valid`` or
``s_disp_ckpt_valid`` is high and ``s_disp_ready`` is high. ``s_disp_ready`` is high
when the LQ has at least two free entries, the SQ has at least one, and no rollback
is being restored. The ``s_disp_*`` results refer to the group accepted in the same
cycle.

A marker with ``s_disp_ckpt_slot`` = ``n`` creates a checkpoint whose mark is the
position just before slot ``n``. Slots ``n`` and later belong to the new checkpoint.
A marker with no valid slot, or with ``n`` equal to the number of valid slots, comes
alone or closes the group. At most one marker is sent per cycle. Checkpoint ids are
given in ring order starting at 1 after reset, and checkpoint 0 is open from reset
with mark (0, 0). After a rollback to checkpoint ``k`` the next id is ``k + 1``. The
core must never have more than 16 live checkpoints. ``s_disp_silent`` follows the
commit point as it stands in the dispatch cycle.

A checkpoint holds at most 128 LQ operations and 64 SQ operations.
``s_disp_ckpt_full`` is high when the open checkpoint holds more than 126 LQ
operations or more than 63 SQ operations. While it is high, the core must send
every group with a marker at slot 0, so that every slot of the group falls in the
new checkpoint. ``s_disp_ready`` does not depend on the marker.

Prediction
----------

======================= ====== ========== =============================================
Signal                  Dir    Width      Meaning
======================= ====== ========== =============================================
``m_pred_valid``        out    3          slot carried a non-silent LOAD or LR
``m_pred_hit``          out    3          a forwarding store is predicted
``m_pred_ssn``          out    3 x SSN    SSN of the predicted store
======================= ====== ========== =============================================

The prediction for a group accepted in cycle ``t`` appears in cycle ``t + 2``, in the
same slot positions. A hit is only reported for an SSN ``p`` with
``ssn_complete < p <= ssn_older`` at prediction time. The core sends the prediction
back with the load on the load-issue port. A prediction for an operation squashed
by a rollback in cycle ``t + 1`` or ``t + 2`` must be dropped by the core.

The predicted store is the youngest store of the load's store set that lies in
that window (see Forwarding predictor under Unit boundaries). Some hits carry a
wait mark, which the unit keeps for the load's LQ entry, so the core sees no
difference at this port. A load whose prediction carries the mark and whose
predicted store ``p`` neither forwards to it nor replays it for another reason
gives a REPLAY result with wake COMPLETE and argument ``p`` instead of reading
the L1 (a delayed load). Once ``ssn_complete`` has reached ``p`` the load is
issued again and reads the L1. It never waits for a store younger than ``p``.
A load is not delayed while ``DSC_OFF`` or ``SSBD`` is set, and ``PRED_OFF``
reports no hit, so it turns off forwarding and delay together.

Load issue
----------

There are two load-issue ports. Port 0 takes operations with an even LQ index and
port 1 those with an odd index.

========================= ====== ========== ==========================================
Signal                    Dir    Width      Meaning
========================= ====== ========== ==========================================
``s_ld_valid``            in     2          issue valid
``s_ld_ready``            out    2          issue accepted
``s_ld_lq_idx``           in     2 x LQI    LQ index
``s_ld_op``               in     2 x 3      LOAD, LR, SC, AMO or SFENCE
``s_ld_size``             in     2 x 2      log2 of access bytes
``s_ld_signed``           in     2          sign-extend load data
``s_ld_ssn_older``        in     2 x SSN    ``ssn_older`` from dispatch
``s_ld_pred_hit``         in     2          prediction hit from the prediction port
``s_ld_pred_ssn``         in     2 x SSN    predicted SSN
``s_ld_base``             in     2 x 64     base register value (rs1)
``s_ld_imm``              in     2 x 12     signed immediate (zero for atomics)
``s_ld_asid``             in     2 x 16     rs2 value for SFENCE.VMA, else zero
========================= ====== ========== ==========================================

The core issues a load again only after a REPLAY result for its previous issue.
Each issue produces exactly one result on the load-result port of the same pipe,
unless the load is squashed by a rollback first. After a DATA, FAULT or DEFER
result the load is not issued again until it is dispatched again. ``s_ld_ready`` drops while the pipe takes a
re-execution, the second part of a split access, the final result of a performed
operation, or an operand read of the atomics unit.

Load result
-----------

========================== ====== ========== =========================================
Signal                     Dir    Width      Meaning
========================== ====== ========== =========================================
``m_ldr_valid``            out    2          result valid
``m_ldr_lq_idx``           out    2 x LQI    LQ index
``m_ldr_status``           out    2 x 2      DATA 0, REPLAY 1, FAULT 2, DEFER 3
``m_ldr_data``             out    2 x 64     load data, or tval for FAULT
``m_ldr_cause``            out    2 x 4      exception cause for FAULT
``m_ldr_wake``             out    2 x 3      wake condition for REPLAY
``m_ldr_wake_arg``         out    2 x SSN    SSN or MSHR id of the wake condition
========================== ====== ========== =========================================

The result of an issue accepted in cycle ``t`` appears in cycle ``t + 4`` (``t + 5``
for a split access, whose parts go through the pipe in consecutive cycles). A
DATA result carries the load value, sign- or zero-extended to 64 bits. A REPLAY
result asks the core to issue the load again once its wake condition holds:

================ ===== ================================================================
Wake             Code  The load may be issued again when
================ ===== ================================================================
``NOW``          0     at once
``STORE``        1     SSN ``arg`` is broadcast on the wake port or ``ssn_complete``
                       reaches it
``COMPLETE``     2     ``ssn_complete`` is not older than ``arg``
``FILL``         3     MSHR ``arg`` is broadcast on the fill wake
``TLB``          4     ``m_wake_tlb`` is high
``MSHR``         5     ``m_wake_mshr_free`` is high
================ ===== ================================================================

The unit never reports a wake condition that was already satisfied by a broadcast
made before the result cycle. For FILL this counts broadcasts from the third cycle
after the issue on, because an MSHR that fills earlier can be allocated again by
the same load. A rollback wakes every waiting load.

MSHRs are given to refused loads oldest first. The unit keeps one free MSHR for
the holder, the oldest load that was refused one, counted from the commit
point. A load refused while it is older than the holder, or while no MSHR is
kept, becomes the holder, and the holder replays with wake NOW instead of
MSHR. The holder is known by its LQ entry and line together. While an MSHR is
kept, a load miss on another line and the store ownership hint allocate only
when two MSHRs are free, at most one of them per cycle, and
``m_wake_mshr_free`` is high only while two can be allocated. The kept MSHR
ends when a miss on the holder's line merges or allocates, when an MSHR is
allocated for that line, or after 16 cycles in which an MSHR was free and the
holder did not allocate. A new refusal of the holder starts the 16 cycles
again. Drain and uncached accesses are not held back, and a drain ownership
request refused for want of an MSHR becomes the holder ahead of any load. A miss
blocked by a change of its L1 set in its S3 cycle is not a refusal. It replays
with wake MSHR, also when its load is the holder, and neither takes the kept
MSHR over nor starts the 16 cycles again.

An issue of a squashed load or store that is still waiting for ``ready`` may be
withdrawn in the cycle after the rollback. An issue of a squashed operation that
the unit takes after the rollback has no effect and no result. The core does not
dispatch an LQ index or SSN again while it still holds such an issue.

A FAULT result carries the cause and tval (the faulting virtual address). For a
split access, tval is the virtual address of the first byte of the part that
faults. The fault is recorded in the LQ and raised when verification reaches the
load. The core must not trap at the result.

A DEFER result says that the operation is performed at the commit point: AMO,
SC, an uncached load, and SFENCE.VMA. The final DATA or FAULT result for it comes
later on the same port, when it has been performed (see performed operations).

===================== ===================================================================
Operation             Final DATA result
===================== ===================================================================
AMO                   old memory value, sign-extended from 32 bits for the W forms
SC                    0 on success, 1 on failure
Uncached load         loaded value, sign- or zero-extended like any load
SFENCE.VMA            0
===================== ===================================================================

A bus error gives a FAULT result with tval the virtual address and cause 7
(store/AMO access fault) for AMO and SC, or 5 (load access fault) for an uncached
load. No final result is given for an operation that a rollback has passed after
it was performed. The core dispatches it again as silent and receives its value
on the replay port.

Store issue
-----------

========================= ====== ========== ==========================================
Signal                    Dir    Width      Meaning
========================= ====== ========== ==========================================
``s_sta_valid``           in     1          store-address valid
``s_sta_ready``           out    1          store-address accepted
``s_sta_ssn``             in     SSN        SSN of the store
``s_sta_size``            in     2          log2 of access bytes
``s_sta_base``            in     64         base register value
``s_sta_imm``             in     12         signed immediate
``s_std_valid``           in     1          store-data valid
``s_std_ready``           out    1          store-data accepted
``s_std_ssn``             in     SSN        SSN of the store, SC or AMO
``s_std_data``            in     64         data, in the low bytes
========================= ====== ========== ==========================================

Each store is issued once on each port, in any order, also among stores. SC and
AMO send only their data on the store-data port and their address on the
load-issue port. A store whose address faults is recorded in the SQ and raises a
fault rollback when verification reaches it. Its ``m_rbq_tval`` is the virtual
address of the first byte of the part that faults, as for a load.

``s_std_ready`` is asserted in every cycle outside reset, so store data is
never held off. ``s_sta_ready`` is low during reset, in the cycle after the
first part of a split store is looked up (the second part is looked up then),
and while a store that missed the DTLB waits in one of the two hold entries of
the store pipe. A hold entry is set at the end of the miss cycle and freed when
its store is looked up again after an ``m_wake_tlb`` pulse, or when a rollback
squashes the store. A new store can be taken in the cycle in which an older one
misses, so both entries can be in use.

Wake
----

========================== ====== ========== =========================================
Signal                     Dir    Width      Meaning
========================== ====== ========== =========================================
``m_wake_st_valid``        out    2          store SSN broadcast valid
``m_wake_st_ssn``          out    2 x SSN    store whose address and data are present
``m_wake_fill_valid``      out    1          MSHR fill broadcast valid
``m_wake_fill_mshr``       out    5          MSHR that was filled or answered
``m_wake_tlb``             out    1          a walk ended, or a missed part may retry
``m_wake_mshr_free``       out    1          level, an MSHR beyond the kept one can be allocated
========================== ====== ========== =========================================

A store is broadcast once, in the cycle after both of its halves are present, or
after its address faults.

Replay result
-------------

========================== ====== ========== =========================================
Signal                     Dir    Width      Meaning
========================== ====== ========== =========================================
``m_rpl_valid``            out    2          silent load value valid
``m_rpl_lq_idx``           out    2 x LQI    LQ index
``m_rpl_data``             out    2 x 64     committed value
========================== ====== ========== =========================================

A silent LOAD, LR, SC or AMO is not issued. The unit returns its committed value
on this port, in dispatch order, two per cycle at most, starting at the earliest
the cycle after dispatch. The value of an operation whose result has not arrived
yet (see performed operations) is sent when it arrives. A rollback drops the
values still owed to the operations it squashes, and the values owed to
operations before its mark are still sent. The core accepts every replay
result.

Checkpoints
-----------

========================== ====== ========== =========================================
Signal                     Dir    Width      Meaning
========================== ====== ========== =========================================
``s_ckpt_rb_valid``        in     1          roll back
``s_ckpt_rb_id``           in     4          checkpoint to roll back to
``s_ckpt_retire``          in     1          retire the oldest checkpoint
========================== ====== ========== =========================================

A rollback to checkpoint ``k`` restores ``lq_tail`` and ``ssn_dispatch`` from mark ``k``
and discards every younger checkpoint. Checkpoint ``k`` stays open. Every operation
at or after the mark that has not committed is squashed, with its in-flight pipe
and verify work, and produces no further result. Results of operations before the
mark are still delivered. The held horizon is reset to the commit point.
Committed and performed state is kept: ``lq_commit``, ``ssn_verify``,
``ssn_complete``, the store buffer, the SQ slots of committed stores and every
performed operation. The core must not dispatch, retire or move the horizon in
the cycle of a rollback. ``s_disp_ready`` is low in the cycle after it.

The oldest checkpoint may be retired once every operation before the next
checkpoint's mark has committed, that is when ``lq_commit`` and ``ssn_verify`` have
reached that mark. At least one checkpoint stays live. While ``m_rbq_valid`` is
high, the core does not retire ``m_rbq_ckpt``. Retiring frees the LQ
entries of the oldest checkpoint and, with DSC off, makes its stores eligible to
complete (see DSC off and SPLIT).

Horizon
-------

========================== ====== ========== =========================================
Signal                     Dir    Width      Meaning
========================== ====== ========== =========================================
``s_hzn_valid``            in     1          new horizon
``s_hzn_lq_ptr``           in     LQP        LQ pointer part of the position
``s_hzn_ssn``              in     SSN        SSN part of the position
========================== ====== ========== =========================================

The horizon is the program position before which every non-memory instruction
has completed without fault and every branch has resolved correctly. The unit
holds the last value sent and never verifies an operation that does not lie
before it. The core never moves the horizon backward except by a rollback.

Commit and rollback requests
----------------------------

========================== ====== ========== =========================================
Signal                     Dir    Width      Meaning
========================== ====== ========== =========================================
``m_cmt_lq_ptr``           out    LQP        ``lq_commit``
``m_cmt_ssn_verify``       out    SSN        ``ssn_verify``
``m_cmt_ssn_complete``     out    SSN        ``ssn_complete``
``m_cmt_performed``        out    1          the operation at ``lq_commit`` is performed
``m_rbq_valid``            out    1          rollback request
``m_rbq_kind``             out    2          MISMATCH, SPLIT, FAULT or REFETCH
``m_rbq_ckpt``             out    4          checkpoint to roll back to
``m_rbq_lq_ptr``           out    LQP        position of the operation, LQ part
``m_rbq_ssn``              out    SSN        position of the operation, SSN part
``m_rbq_cause``            out    4          exception cause for FAULT
``m_rbq_tval``             out    64         tval for FAULT
========================== ====== ========== =========================================

The commit outputs are registered and move forward only. A load commits when
``lq_commit`` passes it. An SQ operation commits when ``ssn_verify`` reaches it.

A rollback request is held until the core rolls back to ``m_rbq_ckpt``, an older
checkpoint, or a checkpoint with the same mark, and verification stops while it
is held. The kinds are:

============== ==== ========================================================================
Kind           Code Raised when
============== ==== ========================================================================
``MISMATCH``   0    A re-executed load read a value other than the one in the LQ. The load
                    has committed with the new value. ``m_rbq_ckpt`` is its checkpoint.
``SPLIT``      1    With DSC off, verification waits at an operation for a store of its own
                    checkpoint (see DSC off and SPLIT). The core rolls back to ``m_rbq_ckpt``
                    and opens a new checkpoint just before the operation at
                    ``m_rbq_lq_ptr``/``m_rbq_ssn``.
``FAULT``      2    Verification reached a faulting operation, or a performed operation
                    returned an error. Nothing at or after it has committed. The core rolls
                    back and traps at the operation.
``REFETCH``    3    An SFENCE.VMA has flushed the DTLB and committed. ``m_rbq_ckpt`` is
                    the checkpoint opened right after it, the id after the SFENCE.VMA's
                    own, and the position is the one right after it.
============== ==== ========================================================================

Performed operations
--------------------

AMO, SC, uncached loads and SFENCE.VMA are performed at the commit point. When
verification reaches one of them, it stops and hands the operation to the
atomics unit, which proceeds as follows:

1. It waits until ``ssn_complete`` equals the operation's ``ssn_older``, so every
   older store has completed. For AMO and SC it also reads the operand from the
   operation's SQ slot, and reads it again every 9 cycles until the store-data
   port has delivered it.
2. It marks the operation performed. ``m_cmt_performed`` is high from the next
   cycle for as long as the operation stays at ``lq_commit``.
3. It sends AMO, SC and the uncached load to the L1 (an uncached load as
   ReadNoSnoop), or flushes the DTLB for SFENCE.VMA.
4. It writes the result into the LQ with its value valid and gives the final
   result on the load-result port of the operation's LQ parity.
5. It commits the operation. ``lq_commit`` passes it and, for AMO and SC,
   ``ssn_verify`` and ``ssn_complete`` both move to its SSN in the same cycle. A
   failed SC completes its SSN without a write. The granule of an AMO or SC is
   stamped in the SSBF with its SSN, as for a store.
6. After an SFENCE.VMA it raises a REFETCH request.

A performed operation is never sent again. An error result clears the mark and
raises a FAULT request at the operation instead of step 5, and no byte of memory
has changed. A rollback before step 2 that squashes the operation drops it.

SFENCE.VMA is marked performed in step 2 like the others, so ``m_cmt_performed``
is high for it between its flush and its commit.

A rollback after step 2 that reaches back past the operation does not stop it.
The operation is silent from then on. Its result is written into the LQ, and the
replay port sends the value once it is there. The load-result port gives the
final result only if no such rollback came before the result's cycle. When a
rollback comes after that cycle but before the commit, the core receives the
same value twice, first on the load-result port and then on the replay port.
``lq_commit`` passes a silent operation only in a cycle after the replay port
has sent its value, so the core holds the value before the commit. A silent
SFENCE.VMA has no replay value and commits once its flush is done.

A silent SFENCE.VMA raises no REFETCH request, because every younger operation
has been dispatched again after the flush. A FAULT request for a silent
operation waits until the core has dispatched it again, and it names the
checkpoint of that dispatch.

The unit adds these cycles to the L1's own latency. Cycle 0 is the cycle in which
verification hands the operation over, with every older store complete and the
operand in the SQ.

=============================================== ===========================
Event                                           Cycle
=============================================== ===========================
AMO or SC request to the L1 (``s_at_valid``)    4
SFENCE.VMA flush of the DTLB                    2
Final result on the load-result port            L1 answer or flush + 5 (+1)
``lq_commit`` past the operation                final result + 2, or replay
                                                value + 2 when silent
REFETCH request (``m_rbq_valid``)               SFENCE.VMA final result + 2
=============================================== ===========================

The term in parentheses applies when the second part of a split load holds the
first pipe stage in that cycle. An uncached load is requested in cycle 2.

``cnt_load`` counts every LQ operation that ``lq_commit`` passes, LR, SC, AMO,
FENCE and SFENCE.VMA included, and ``cnt_stor`` counts AMO and SC with the stores.

Silent replay
-------------

After a rollback the core dispatches again from the checkpoint. An operation is
silent when its LQ pointer lies behind ``lq_commit``, when it is the performed
operation at ``lq_commit``, or when it is a STORE whose SSN is not younger than
``ssn_verify``. A silent operation is flagged with ``s_disp_silent`` and is never
issued. Silent loads, LRs, SCs and AMOs receive their values on the replay port.
Silent stores keep their SSN and are otherwise dropped. Replay sends no request
to the cluster.

Because the committed prefix lies on the correct path and the core follows the
rules below, dispatch after a rollback assigns the same LQ pointers and SSNs to
the same operations.

Core rules
----------

The core must follow these rules. The unit relies on them and the testbench
checks them.

1. An LSU CSR write is sent only when every older memory operation has committed,
   and the horizon does not pass the write until it has been sent.
2. The core opens a new checkpoint right after every LSU CSR write and every
   SFENCE.VMA.
3. After a rollback, the core never sends a CSR write again, and never issues
   again an operation that lies behind the commit point. It dispatches such
   operations again, and the unit marks them silent.
4. A change of privilege, ``satp``, ``mstatus`` (MPRV, MPP, SUM, MXR) or a PMP CSR is
   applied only when every older memory operation has committed. The core then
   rolls back every younger memory operation and dispatches it again, as after
   SFENCE.VMA, because the translation state inputs are live and issued
   operations carry no context. The horizon does not pass such a change until
   it has been applied.
5. An interrupt is never taken between a performed operation and its commit. The
   core takes it after ``lq_commit`` has passed the operation.
6. Results of non-repeatable reads (``cycle``, ``time``, ``instret`` and other counter
   CSRs) are saved at first execution and reused when replay covers them behind
   the commit point, so that replay follows the committed path.

Translation state
-----------------

========================== ====== ========== =========================================
Signal                     Dir    Width      Meaning
========================== ====== ========== =========================================
``s_priv``                 in     2          current privilege (0 U, 1 S, 3 M)
``s_satp``                 in     64         ``satp`` (MODE 0 Bare, 8 Sv39, 9 Sv48)
``s_mprv``                 in     1          ``mstatus.MPRV``
``s_mpp``                  in     2          ``mstatus.MPP``
``s_sum``                  in     1          ``mstatus.SUM``
``s_mxr``                  in     1          ``mstatus.MXR``
``s_pmpcfg``               in     16 x 8     ``pmpNcfg``
``s_pmpaddr``              in     16 x 54    ``pmpaddrN``
========================== ====== ========== =========================================

These are live levels. Rule 4 keeps them constant while operations that depend
on them are in flight. The PMP grain is 4 bytes (G = 0), so NA4 is available.

Walker
------

========================== ====== ========== =========================================
Signal                     Dir    Width      Meaning
========================== ====== ========== =========================================
``m_walk_valid``           out    1          walk request
``m_walk_ready``           in     1          walk accepted
``m_walk_vpn``             out    52         VA[63:12] of the access
``m_walk_asid``            out    16         ``satp.ASID`` at the request
``s_walkr_valid``          in     1          walk reply
``s_walkr_pte``            in     64         leaf PTE
``s_walkr_level``          in     2          leaf level: 0 4 KiB, 1 2 MiB, 2 1 GiB, 3 512 GiB
``s_walkr_fault``          in     2          0 none, 1 page fault, 2 access fault,
                                             3 reserved
========================== ====== ========== =========================================

The unit sends one walk at a time and accepts every reply. The walker follows
``satp`` as it stands at the request. The unit checks the leaf's permissions, A
and D bits and alignment itself, and ignores ``s_walkr_pte`` and
``s_walkr_level`` of a faulting reply. A reply is discarded without filling the
DTLB or raising a fault when an SFENCE.VMA flush, or a change of ``s_satp`` or of the
translation regime (privilege, MPRV and MPP deciding between Bare and paged),
came in any cycle from the request to the reply, the request cycle included. The
waiting accesses then walk again. A discard frees every place of the wait table
and wakes the parts that wait, which walk again in the order in which they miss
again.

The walker must not send code 3. The unit treats a reply with code 3 as an
access fault (code 2). It installs nothing, and the waiting accesses fault with
cause 5 for a load or 7 for a store or AMO, so a faulty walker can never
produce a translation.

Up to eight access parts can wait for a walk. The unit requests the page of the
oldest waiting part first, in program order: a store by its SSN, a load right
after the store that its ``ssn_older`` names, and loads with the same
``ssn_older`` by LQ position. One walk serves every waiting part of its page. A
part that misses in cycle ``t`` of its S2 can be requested in ``t + 2`` at the
earliest.

The answer of a walk is kept for each part that waited for it until that part is
issued again, however late that is:

- After a faulting reply, every issue of the load or store gives FAULT with the
  reply's cause until the access has its final answer (a DATA, FAULT or DEFER
  result for a load, the address written into the SQ for a store), a rollback
  squashes it, an SFENCE.VMA flushes the DTLB, or ``s_satp`` or the translation
  regime changes. Any other access to the same page in that time faults as well.
  A leaf installed later by the walk of another page that covers the page (a
  superpage leaf written without SFENCE.VMA) ends the fault, and the access then
  translates.
- After a leaf, the translation stays in the DTLB until the part has hit on it.
  The first part of a split access keeps its translation until the second part
  has one in the same issue.

When more than eight parts wait, a part that misses takes the place of the
youngest waiting part if it is older. At most one part does so in a cycle, the
lowest port first, and the part that lost its place walks again. A part that
missed without a place is woken by the next ``m_wake_tlb`` pulse, which the unit
sends for it once no walk is left. The oldest part is never displaced, so every
access ends with its own fault or translation. A part gives up its place when
its access has its final answer, so no place waits for verification. A store
whose part has no place can keep ``s_sta_ready`` low, but only until older parts
are answered, which never needs a younger store's address.

The walker sees the unit's reset. A walk requested before reset gets no reply
after reset.

CSR port
--------

========================== ====== ========== =========================================
Signal                     Dir    Width      Meaning
========================== ====== ========== =========================================
``s_csr_valid``            in     1          access valid
``s_csr_ready``            out    1          access accepted
``s_csr_write``            in     1          write, else read
``s_csr_addr``             in     12         CSR address
``s_csr_wdata``            in     64         write data
``s_csr_rvalid``           out    1          response, the cycle after acceptance
``s_csr_rdata``            out    64         read data
``s_csr_error``            out    1          address is not an LSU CSR
========================== ====== ========== =========================================

Every accepted access receives one response. Writes respond with read data zero.

Error interrupt
---------------

``m_err_irq`` is a level. It is high while ``bsk_status.BUS_ERROR`` is set.

CSR map
-------

All registers are 64 bits, machine mode, in the custom read/write space.

============== ========= ======================= =====================================
Address        Name      Reset                   Contents
============== ========= ======================= =====================================
``0x7C0``      mode      ``0x0020_FF00``         requested mode, fields below
``0x7C1``      status    ``0x0020_FF00``         active mode and status bits
``0x7D0``      cnt_load  0                       committed loads
``0x7D1``      cnt_rply  0                       load results with REPLAY status
``0x7D2``      cnt_rexe  0                       re-executions
``0x7D3``      cnt_mism  0                       verify mismatches
``0x7D4``      cnt_slnt  0                       silent loads answered on the replay port
``0x7D5``      cnt_pmis  0                       prediction misses
``0x7D6``      cnt_splt  0                       SPLIT rollback requests
``0x7D7``      cnt_srst  0                       SSBF conservative resets
``0x7D8``      cnt_miss  0                       line requests (ReadShared, ReadUnique,
                                                 CleanUnique) taken on the cluster
                                                 request channel, store ownership
                                                 requests included
``0x7D9``      cnt_mode  0                       completed mode changes
``0x7DA``      cnt_stor  0                       committed SQ operations
``0x7DB``      cnt_rmis  0                       MISMATCH rollback requests
``0x7DC``      cnt_rflt  0                       FAULT rollback requests
``0x7DD``      cnt_rref  0                       REFETCH rollback requests
``0x7DE``      cnt_roll  0                       rollbacks taken (``s_ckpt_rb_valid``)
``0x7DF``      cnt_flsh  0                       eviction requests of the way-disable
                                                 flush that have finished
``0x7E1``      cnt_dlay  0                       delayed loads (REPLAY results of a
                                                 marked prediction)
============== ========= ======================= =====================================

Counters count up by the number of events per cycle and wrap. Every event is
counted, also when two arrive in one cycle (two loads committed, two REPLAY
results, two prediction misses, two silent loads answered, two L1 misses, two
delayed loads). Address ``0x7E0`` is not assigned. A
write sets the counter, and the events of the write's cycle are not added. A
rollback request is counted in the cycle ``m_rbq_valid`` rises. A read accepted
in cycle ``t`` returns the count of the events up to cycle ``t-1``, each event
taken in the cycle it shows on the ports (for commits, the cycle before
``m_cmt_lq_ptr`` or ``m_cmt_ssn_verify`` moves). An L1 miss is counted in the cycle its
line request is taken on the request channel. A mode change accepted in cycle
``t`` is counted in ``t+2``, so a read accepted in ``t+3`` includes it.

Four counters count events that the ports show only in part:

- ``cnt_rexe`` counts re-executions injected into a load pipe. A re-execution
  that is retried after a miss is counted again when it is injected again. The
  ports do not show re-executions, so a test can only bound this counter from
  below by ``cnt_mism``.
- ``cnt_mism`` counts re-executions that read a value other than the LQ value.
  Verification stops while a re-execution runs, so each of them raises a
  MISMATCH request of its own, and ``cnt_mism`` equals ``cnt_rmis``.
- ``cnt_pmis`` counts issues of a LOAD or LR that carry a prediction and read
  the L1 although the predicted store was still in the SQ. For an issue accepted in
  cycle ``t`` with ``s_ld_pred_hit`` set and predicted SSN ``p``, it counts one
  when all of the following hold: ``p`` lies in (``ssn_complete``,
  ``ssn_older``] in ``t`` and ``ssn_complete`` is still older than ``p`` in
  ``t + 2``, store ``p`` is a STORE whose SSN was broadcast on the wake port in
  ``t`` or earlier, whose address has no fault and lies in one 8-byte word, the
  load is not split, no byte of the load lies under store ``p``, the result
  is neither FAULT nor DEFER, the load was not held by a DTLB miss, ``SSBD`` or
  store ``p`` (a REPLAY with wake TLB, STORE or COMPLETE, also when reported as
  NOW), and the issue is not counted in ``cnt_dlay``.
- ``cnt_dlay`` counts delayed loads in the cycle of their REPLAY result on the
  load-result port. For an issue accepted in cycle ``t`` with
  ``s_ld_pred_hit`` set and predicted SSN ``p``, it counts one when every
  condition of ``cnt_pmis`` holds except the result condition and the last,
  ``SSBD`` and ``DSC_OFF`` are clear in ``t + 2``, and the result is a REPLAY
  with wake COMPLETE and argument ``p``, or with wake NOW when ``ssn_complete``
  reached ``p`` in ``t + 3``. Such a
  load would otherwise have counted in ``cnt_pmis``, and whether it is delayed
  depends on its wait mark, which the ports do not show.

Mode register fields (the active copy in ``status`` has the same layout):

========= ================ =================================================================
Bits      Field            Meaning
========= ================ =================================================================
0         ``SSBD``         speculative store bypass disable
1         ``PRED_OFF``     no forwarding predictions
2         ``PRED_FLUSH``   write 1 to clear every predictor entry, reads 0
3         ``DSC_OFF``      stores complete only when their checkpoint retires
5:4       ``SSBF_SIZE``    active entries: 0 1,024, 1 512, 2 256, 3 128
6         ``SSBF_HASH``    0 low line-address bits, 1 XOR-folded line address
15:8      ``WAY_EN``       L1 ways that may allocate (0 is stored as ``0xFF``)
21:16     ``MSHR_CAP``     MSHRs that may be allocated, 1 to 32 (0 or more than 32 is stored
                           as 32)
========= ================ =================================================================

Status register bits above the mode copy:

========= ================ =================================================================
Bits      Field            Meaning
========= ================ =================================================================
32        ``CHANGE_BUSY``  a mode change is in progress (see Mode changes)
33        ``FLUSH_BUSY``   the way-disable flush is running (see L1 way disable)
34        ``BUS_ERROR``    sticky, a committed store got an error; write 1 to clear
========= ================ =================================================================

Bits 7 and 63:22 of ``mode`` and bits 31:22 and 63:35 of ``status`` read 0. A
write to ``status`` changes only ``BUS_ERROR``.

Mode changes
------------

Every write to ``mode`` is a mode change, also one that writes the value already
held. You send it under core rules 1 and 2, so it arrives with every older
memory operation committed and a checkpoint opened right after it. The change
takes effect at that checkpoint boundary. Dispatch, issue, the store buffer and
the cluster port go on during a change, and verification does not pass the
boundary until the change has completed.

A change accepted in cycle ``t`` runs as follows:

======== ==========================================================================
Cycle    Action
======== ==========================================================================
``t``    The write is accepted and verification stops at the boundary.
``t+1``  Every mode output switches to the new value and ``CHANGE_BUSY`` is set.
         The SSBF conservative reset, the predictor flush and the start of the
         way-disable flush take place in this cycle. ``mode`` reads the new value.
         ``status`` still shows the old mode until ``t+3``.
``t+3``  The change is complete. ``status`` shows the new mode, ``CHANGE_BUSY``
         is clear, ``cnt_mode`` includes the change and verification resumes.
======== ==========================================================================

A change is complete in the cycle from which every load result and every
prediction follows the new mode. It completes exactly three cycles after it is
accepted, well inside the required bound of the store-buffer drain time at its
arrival plus 64 cycles. You can time it by reading ``status`` until
``CHANGE_BUSY`` is clear.

While ``CHANGE_BUSY`` is set, a write to ``mode`` is not accepted:
``s_csr_ready`` is low while ``s_csr_write`` is high and ``s_csr_addr`` is
``0x7C0``, for at most two cycles. It never depends on ``s_csr_valid``. Reads,
and writes to every other CSR, are accepted during a change. Changes therefore
never overlap.

What each field does at the switch in ``t+1``:

================ ==========================================================================
Field            Effect
================ ==========================================================================
``SSBD``         Loads in S3 from ``t+1`` on follow the new setting.
``PRED_OFF``     No hit is reported for a group accepted in ``t`` or later, so no load of
                 such a group forwards or is delayed. A load that carries an earlier
                 prediction is still handled as predicted, with its wait mark.
``PRED_FLUSH``   Every store set, the last-store table, every wait confidence, every wait
                 mark and the committed-load count of the decay are cleared in ``t+1``, in
                 one cycle, so no busy bit is needed. Groups accepted from ``t+1`` on find
                 empty tables, loads in S2 from ``t+2`` on find no mark, and training in
                 ``t+1`` is dropped. Dispatch and prediction go on.
``DSC_OFF``      The completion limit changes (see DSC off and SPLIT). Loads in S3 from
                 ``t+1`` on are not delayed while it is set.
``SSBF_SIZE``,   When either differs from the active value, the SSBF takes a conservative
``SSBF_HASH``    reset in ``t+1`` and indexes with the new size and hash from then on. The
                 reset is counted in ``cnt_srst``. Verification holds, so no lookup spans the
                 switch. Stores already stamped lie under the reset floor.
``WAY_EN``       Fills from ``t+1`` on choose their victim among the new ways only. Newly
                 disabled ways are flushed in the background (see L1 way disable).
``MSHR_CAP``     From ``t+1`` on a miss allocates an MSHR only while fewer than ``MSHR_CAP``
                 are busy, and otherwise replays with wake MSHR (the holder of the kept MSHR
                 with wake NOW). ``m_wake_mshr_free`` is high only while one beyond the kept
                 one can be allocated under the cap. MSHRs already busy above a lowered cap
                 finish normally.
================ ==========================================================================

Speculative store bypass disable
--------------------------------

With ``SSBD`` set, a LOAD or LR executes only once ``ssn_complete`` is not older
than its ``ssn_older``, that is, once every older store has been written into the
L1 or performed on the cluster. Until then each issue ends in a REPLAY result
with wake COMPLETE and argument ``ssn_older``, or with wake TLB when the access
misses the DTLB. An uncached load gets DEFER and is performed at the commit
point. The translation and access checks still run and can give a FAULT result,
but the load neither forwards, nor reads the L1, nor allocates an MSHR. A load
therefore never executes ahead of an older store, whether that store's address
is known or not, and verification never overturns a load value because of an own
older store. A value can still be overturned by another agent's write, which
gives a MISMATCH rollback as usual.
Re-executions are not affected, because they start only once ``ssn_complete`` has
reached the load's ``ssn_older``.

DSC off and SPLIT
-----------------

With ``DSC_OFF`` clear, a store may complete as soon as it has committed. With
``DSC_OFF`` set, a store may complete once it has committed and its checkpoint has
retired, with one exception: the stores that had committed when ``DSC_OFF`` was
set complete as before, so switching DSC off never holds back a committed store.
Stores complete in SSN order in both modes. Clearing ``DSC_OFF`` makes every
committed store eligible from ``t+1``. You can switch in either direction with
stores in the store buffer and loads waiting in verification.

With DSC off, verification can wait for a store that cannot complete. An
operation X needs ``ssn_complete`` to reach X's ``ssn_older`` before it verifies,
and the store at that SSN belongs to X's own checkpoint, which cannot retire
before X commits (the reference slides, Decoupled Store Completion,
"Store-Load Serialization: CPR"). Verification waits for ``ssn_complete`` at:

- a load or LR that is re-executed,
- a load whose last issue ended in a REPLAY result with wake COMPLETE (a
  predicted store that overlaps it in part, an atomic or a split store, or a
  delay issued before ``DSC_OFF`` was set),
- a FENCE that orders older stores before younger loads,
- an LR with rl that has received its DATA result (see Fences and atomics),
- an operation performed at the commit point,
- with ``SSBD`` set, an operation that has not received its DATA or FAULT
  result.

The unit raises a SPLIT rollback request when, in one cycle, ``DSC_OFF`` is set,
X is the oldest operation that has not committed and verification waits at X for
one of these reasons, ``ssn_complete`` is older than X's ``ssn_older``, and X's
``ssn_older`` is younger than both the mark of X's checkpoint and the last store
committed when ``DSC_OFF`` was set. Once that last store has completed, every
later ``ssn_older`` counts as younger than it, however far the SSNs have wrapped
since. ``m_rbq_valid`` rises in the cycle after these conditions first hold.
The request carries X's checkpoint in ``m_rbq_ckpt`` and X's position in
``m_rbq_lq_ptr`` and ``m_rbq_ssn``.

A rollback puts the held horizon back at the commit point, also when it goes to
a checkpoint younger than X. Verification then waits at X for the horizon,
which is not one of the reasons above, until the core sends a horizon past X.
The conditions can hold at the earliest in the third cycle after the cycle in
which ``s_hzn_valid`` carries that horizon, because X is looked up in the next
cycle and decided two cycles after its lookup.

The core rolls back to ``m_rbq_ckpt`` and dispatches again with a marker just
before X. The operations of the checkpoint ahead of X have committed, so they come
back silent, the checkpoint can retire, and its stores complete. X then lies in a
checkpoint that holds no store older than X, so the same X never raises SPLIT
again. Every SPLIT request is counted in ``cnt_splt``.

L1 way disable
--------------

``WAY_EN`` names the L1 ways in which a fill may place a line. A set never runs
out of ways, because an all-zero write is stored as ``0xFF``. Hits are not
affected by ``WAY_EN``: a line in a disabled way can be read and written until it
is flushed. A re-enabled way allocates from ``t+1``.

When a change clears bits of ``WAY_EN``, the flush walker evicts every line of
those ways. It walks the disabled ways one at a time, lowest first, and sends one
eviction request for every set, set 0 first, at the lowest priority of the L1
control pipe (see Way flush and L1 for what a fill or a drain waits). An
eviction is made exactly as a victim's. The line event is raised before the line
leaves, with the SSBF row write when the line's slot is marked (see SSBF). A
dirty line goes to the writeback buffer and out as a Writeback, and the line is
invalidated. A request to an invalid line finishes at once.
``FLUSH_BUSY`` is set from ``t+1`` until every request of every disabled way has
finished. A mode change does not wait for the flush, and a write to ``mode`` is
accepted while ``FLUSH_BUSY`` is set.

================================================ ============================================
Case                                             Outcome
================================================ ============================================
Eviction request to a line locked by the store   Waits until the drain releases the line,
drain or by an atomic                            then evicts it.
Eviction request to a line with a CleanUnique    Waits for the answer, then evicts the line.
outstanding
Snoop to a line that is being evicted            The control pipe takes one at a time. A
                                                 snoop that comes second finds the line in
                                                 the writeback buffer or absent and is
                                                 answered as such.
Fill into a set that is being walked             The fill places its line in an enabled way
                                                 only.
Load in flight to a set that an eviction         The load replays, as for any change to its
changes                                          set.
Later store or load to an evicted line           Misses and fetches the line into an enabled
                                                 way.
Write that re-enables a way under the walk       The walk of that way stops after the
                                                 requests already sent. Its remaining lines
                                                 stay valid.
Write that disables more ways during a walk      The new ways are walked after the current
                                                 one.
================================================ ============================================

A new MSHR is allocated only while fewer than ``MSHR_CAP`` are in use, counting
uncached accesses and entries whose fill wake has not yet been sent. A cap below
the number in use lets those misses finish and blocks every new allocation
until the count falls below it. A load refused by the cap replays with wake
MSHR (the holder of the kept MSHR with wake NOW), a refused drain or atomic
lookup retries, and a refused ownership hint is dropped.

Cluster port
------------

The L1 talks to the L2 over four channels. Addresses are 48-bit physical. Line
requests carry line-aligned addresses.

Request channel (L1 to L2):

========================== ====== ========== =========================================
Signal                     Dir    Width      Meaning
========================== ====== ========== =========================================
``m_creq_valid``           out    1          request valid
``m_creq_ready``           in     1          request accepted
``m_creq_op``              out    3          opcode
``m_creq_id``              out    5          MSHR index
``m_creq_addr``            out    48         physical address
``m_creq_size``            out    2          log2 of bytes, uncached requests
``m_creq_data``            out    64         write data, byte lanes by address
``m_creq_mask``            out    8          byte enables for WriteNoSnoop
========================== ====== ========== =========================================

Response channel (L2 to L1), always accepted outside reset:

========================== ====== ========== =========================================
Signal                     Dir    Width      Meaning
========================== ====== ========== =========================================
``s_cresp_valid``          in     1          response valid
``s_cresp_op``             in     3          opcode
``s_cresp_id``             in     5          MSHR index, or writeback-buffer index
``s_cresp_beat``           in     1          beat number of a data response
``s_cresp_state``          in     2          granted state: 1 S, 2 E, 3 M
``s_cresp_data``           in     256        data beat; beat 0 holds bytes 0 to 31
========================== ====== ========== =========================================

Snoop channel (L2 to L1):

========================== ====== ========== =========================================
Signal                     Dir    Width      Meaning
========================== ====== ========== =========================================
``s_csnp_valid``           in     1          snoop valid
``s_csnp_ready``           out    1          snoop accepted
``s_csnp_op``              in     1          0 Invalidate, 1 Downgrade to Shared
``s_csnp_id``              in     4          snoop id, returned in the answer
``s_csnp_addr``            in     48         line address
========================== ====== ========== =========================================

Writeback channel (L1 to L2):

========================== ====== ========== =========================================
Signal                     Dir    Width      Meaning
========================== ====== ========== =========================================
``m_cwb_valid``            out    1          beat valid
``m_cwb_ready``            in     1          beat accepted
``m_cwb_op``               out    2          0 Writeback, 1 SnoopData, 2 SnoopAck
``m_cwb_id``               out    5          writeback-buffer index or snoop id
``m_cwb_addr``             out    48         line address
``m_cwb_beat``             out    1          beat number
``m_cwb_data``             out    256        data beat
========================== ====== ========== =========================================

Messages:

==================== ========== ==== ==============================================================
Message              Channel    Code Meaning and answer
==================== ========== ==== ==============================================================
``ReadShared``       request    0    read a line for loading; answered by two Data beats
                                     granting S or E
``ReadUnique``       request    1    read a line with ownership; two Data beats granting E or M
``CleanUnique``      request    2    upgrade a Shared line; answered by UpgradeAck, or by two
                                     Data beats granting E when the line was lost meanwhile
``ReadNoSnoop``      request    3    uncached read of up to 8 bytes; answered by UncachedData
``WriteNoSnoop``     request    4    uncached write of up to 8 bytes; answered by WriteAck
``Data``             response   0    one 256-bit beat of a line with the granted state
``UpgradeAck``       response   1    the CleanUnique succeeded and the line is now E
``UncachedData``     response   2    read data in the low 64 bits, byte lanes by address
``WriteAck``         response   3    the uncached write is performed
``WritebackAck``     response   4    the writeback with this buffer index is absorbed
``Error``            response   5    ends the request with this id with a bus error
``Invalidate``       snoop      0    give up the line; answered by SnoopData when the line is
                                     dirty, else SnoopAck
``Downgrade``        snoop      1    keep at most a Shared copy; answered as Invalidate
``Writeback``        writeback  0    two beats of a dirty victim; the L2 answers WritebackAck
``SnoopData``        writeback  1    two beats of dirty data answering a snoop
``SnoopAck``         writeback  2    one beat without data answering a snoop
==================== ========== ==== ==============================================================

Ordering and flow control:

- Each channel delivers its messages in order. The two beats of a line are sent
  back to back, beat 0 first.
- The L1 accepts every response outside reset. The L2 sinks the writeback
  channel without waiting on the request channel.
- The L1 may hold off a snoop for a bounded time while the line is locked by the
  store drain or an atomic, or while the line is reserved (see Fences and
  atomics). A held snoop is accepted, and ``s_csnp_ready`` stays low for later
  snoops until it is answered. The L1 answers snoops in the order they were
  accepted.
- The L2 never sends a snoop for a line to the L1 while a response of that line
  to the L1 is still to be sent. A snoop sent after the last beat of such a
  response reaches the L1 after that beat.
- Clean lines are dropped without a message. A snoop to a line that the L1 does
  not hold is answered with SnoopAck.
- The L1 requests a line at most once at a time. It sends no request for a line
  while that line has a Writeback not yet acknowledged.
- The L2 sends no response of a line to the L1 while its snoop of that line to
  the L1 is unanswered. It may hold every other response as well, WritebackAck
  included, while any snoop to the L1 is unanswered, but it never holds the
  second beat of a Data response once the first is sent. It may serve requests in
  order and keep an imprecise directory (clean lines dropped silently, or the L1
  still listed as a sharer after a Downgrade).
- The L1 answers every snoop without waiting for a response. The first beat of
  the answer is valid on the writeback channel no later than 160 cycles after
  the snoop is accepted, not counting cycles in which ``m_cwb_valid`` is high
  and ``m_cwb_ready`` is low. Up to 64 of these cycles are the reservation hold.
- An Error ends a request with no state change at either side.
- A drain lane takes its grant only when every older store-buffer entry holds its
  grant or has been written. Lanes may then write in either order. A lane holds
  a line lock from its grant until the entry's last bank write and the release
  of every older entry, never while it or an older entry waits for the cluster,
  so a held snoop never waits on a request.
- A line with a CleanUnique outstanding is neither chosen as a victim nor
  dropped. Data for a CleanUnique whose line is absent is installed in E.
- A snoop of a line locked by the drain is answered, and its SSBF row written, no
  earlier than the cycle after the release of the last slot that holds it. The event stamp is formed
  from ``ssn_complete``, the event count and the store buffer's written SSN as
  registered at the start of the cycle.

Races and their outcomes:

=============================================== ==============================================
Case                                            Outcome
=============================================== ==============================================
Snoop to a line with a ReadShared or            The line is absent, so SnoopAck. The fill
ReadUnique outstanding                          comes later with the L2's current data.
Invalidate to a Shared line with a              The line is invalidated and SnoopAck sent. The
CleanUnique outstanding                         L2 answers the CleanUnique with Data granting E.
Snoop to a line locked by the store drain       Held until the drain releases every slot that
                                                holds the line, then answered. No lane is
                                                granted the line while the snoop waits. The
                                                SSBF row write is made before the answer.
Snoop to a line in the writeback buffer         SnoopAck, after the line's Writeback beats,
                                                which are ahead of it on the channel.
Snoop to a dirty line (M)                       SnoopData with the line, then I (Invalidate)
                                                or S (Downgrade).
Eviction of a line                              Line event before the line leaves the L1, with
                                                an SSBF row write when an uncommitted load
                                                may depend on the line (see SSBF).
Error on a ReadShared or ReadUnique             The MSHR ends. Loads that wait on it get an
                                                access fault when they issue again and find
                                                the error. Any load of the line that looks
                                                it up before the line is requested again
                                                gets the access fault. After a new request
                                                of the line, loads wait for that request.
Error on the ownership request of a             The store is dropped, ``BUS_ERROR`` is set and
committed store                                 ``m_err_irq`` rises. ``ssn_complete`` moves past it.
                                                This includes an ownership request sent for
                                                the store's line before the store committed,
                                                when the store's drain waits on it.
                                                After an Error answer in cycle ``c``,
                                                ``BUS_ERROR`` is set in cycle ``c+3``, or in
                                                ``c+2`` when the answer is to the WriteNoSnoop
                                                of an uncached store, and reads as set from
                                                the next cycle. A set wins over a clear
                                                written in the same cycle.
Snoop after the last Data beat of a fill, but   Answered at once, without waiting for the
before the line is installed                    install. SnoopData with the received line when
                                                it was granted M, else SnoopAck. After an
                                                Invalidate the line is not installed, and
                                                after a Downgrade it is installed in S. The
                                                SSBF row write is made before the answer.
Snoop to a line whose UpgradeAck has arrived    Answered at once from the Shared line, which
but is not yet applied                          an Invalidate sets to I. The UpgradeAck is
                                                then not applied, so the line stays I or S,
                                                and a drain lane or SC that waits on it looks
                                                the line up again.
Line with a CleanUnique outstanding             Never chosen as a victim until the answer.
CleanUnique answered with Data while the line   The line is invalidated with an SSBF event and
is still present                                refilled in the same way.
Drain lane waiting on a ReadShared that ends    The lane sends its own ReadUnique. Only an Error
in Error                                        on an ownership request is a bus error.
Snoop to a line locked by an AMO or SC          Held until the atomic's write and release, then
                                                answered with the new data. The lookup goes
                                                through no later than 14 cycles after the
                                                grant.
Snoop to the reserved line within 64 cycles     Held until the SC to the line completes, the
of the reservation being set                    reservation is cleared, 64 cycles have passed
                                                since the set, or 64 cycles have passed since
                                                the snoop was accepted, whichever comes first.
                                                The lookup then clears the reservation.
Snoop to the reserved line after the hold       Looked up at once. Invalidate and Downgrade
                                                both clear the reservation, hit or miss.
SC and a snoop of its line in one cycle         Cannot meet. The SC decides at its grant, when
                                                the line is already locked, so a snoop looked up
                                                before the grant fails the SC and a later one
                                                waits for the SC's write.
Eviction or way-disable flush of the reserved   The reservation is cleared by the line's SSBF
line                                            event. A line event in the cycle of
                                                ``s_resv_set`` drops the set.
Line event of the reserved line between the     The LR sets no reservation and the one held
LR's start cycle and its commit, including an   is cleared, so the SC fails. This holds however
eviction and refetch of the line                long the LR waits for its commit.
SC whose reservation is valid but whose line    The SC fails, even if the line comes back before
is found absent by its lookup                   the grant, because another agent may have
                                                written the line unseen.
SC to a Shared line with a valid reservation    CleanUnique. The SC succeeds if the reservation
                                                is still valid at the grant. An Invalidate
                                                before the UpgradeAck clears it, so the
                                                Data that follows ends in a failed SC.
Error on the ReadUnique or CleanUnique of an    ``m_at_done_error`` with nothing written. An SC
AMO or SC                                       also clears the reservation.
Error on a ReadNoSnoop                          ``m_at_done_error`` with data zero.
=============================================== ==============================================

The outcomes in this table are checked by the cluster protocol model (``make
model``), which also records what it leaves out. It checks single ownership,
the directory, the data of every copy, the order in which the other agent sees
the stores, unexpected messages, the reservation, and progress (every request
and snoop is answered) with an L2 that holds every response while a snoop is
unanswered and an install that waits for the writeback buffer.

Memory ordering
---------------

The unit gives a stronger model than RVWMO: loads appear to execute in program
order and stores become visible in program order. An own store enters the
coherence order when its bytes are written into the L1 (or, uncached, when the
WriteAck arrives). For a store that happens after ``ssn_verify`` passes it and no
later than ``ssn_complete`` passing it. An AMO or a successful SC is written into
the L1 while it is performed, before ``ssn_verify`` passes it, and a snoop can
carry its bytes to another agent before it commits. An operation that has
written always commits, so the write is never undone. The value of every
committed load is the value that an in-order re-execution would read at one
instant between the instant of the previous committed load and the cycle in
which ``lq_commit`` passes it. That
value is, byte by byte, the youngest older own store whose bytes are not yet in
the L1, or else memory. Memory is the coherence order of the L2 with the own
stores that have entered it.

Physical memory attributes
--------------------------

The attribute of a physical address comes from a fixed table.

================================= ==================== ================================
Range                             Attribute            Access
================================= ==================== ================================
``0x0000_0000_0000`` to           uncached I/O         loads and stores performed
``0x0000_0FFF_FFFF``                                   on the cluster, never cached
``0x0000_1000_0000`` to           none                 access fault
``0x0000_7FFF_FFFF``
``0x0000_8000_0000`` to           cacheable memory     cached, coherent
``0x007F_FFFF_FFFF``
``0x0080_0000_0000`` and above    none                 access fault
================================= ==================== ================================

A misaligned access to I/O raises an address-misaligned fault. An LR, SC or AMO
outside cacheable memory raises an access fault. Every other misaligned access
is performed, split in two at the 8-byte boundary, each part translated and
checked on its own.

Fences and atomics
------------------

A FENCE whose predecessor set contains W or O and whose successor set contains R
holds every younger load in verification until ``ssn_complete`` reaches the
fence's ``ssn_older``. An uncached store completes only when its WriteAck
arrives, so this also orders device writes before later loads. Every other
ordering that a fence asks for already holds, because loads verify and stores
drain in program order.

AMO and SC are performed at the commit point after every older store has
completed, with the line held in M and locked against snoops. An AMO returns the
old value. A failed SC completes its SSN without writing. LR is verified like a
load, obtains its line with ownership and sets the reservation on its 64-byte
line when it commits. A load predicted to forward from an AMO or SC never
forwards and replays with wake COMPLETE.

An LR, SC or AMO that cannot be performed raises an exception at its commit
point, as the first of these that applies. Nothing is written and the
reservation is cleared, because the FAULT request clears it.

=============================================== ================================================
Case                                            Exception (``m_rbq_cause``, ``m_rbq_tval``)
=============================================== ================================================
Address not aligned to the access size          Load address misaligned (4) for LR, store/AMO
                                                address misaligned (6) for SC and AMO. This
                                                comes before every translation, PMP and PMA
                                                check, and an SC raises it with or without a
                                                reservation.
Page fault of the translation. An SC or AMO     Load page fault (13) for LR, store/AMO page
needs write permission with D set, an LR read   fault (15) for SC and AMO. An SC raises it with
permission only                                 or without a reservation.
PMP denies the access (write for SC and AMO)    Load access fault (5) for LR, store/AMO access
                                                fault (7) for SC and AMO.
Physical address outside cacheable memory       Load access fault (5) for LR, store/AMO access
(the PMA table forbids atomics there)           fault (7) for SC and AMO.
Bus error on the ReadUnique or CleanUnique of   Store/AMO access fault (7), raised by the
an AMO or SC                                    atomics unit after the L1 answers.
=============================================== ================================================

``m_rbq_tval`` is the virtual address of the operation in every case. The order
is that of the reference ISA simulator, which raises the misaligned exception of
an atomic before it translates the address.

The reservation is held in the L1 as a valid bit and a line address. It begins
at the LR's start cycle, the cycle in which the LR's committed value is
vouched for. That is the cycle of the LR's SSBF lookup when the LR passes its
stamp check, or the cycle in which its last re-execution is sent into the load
pipe when it is re-executed. It is set in the L1 when the LR commits, and it is
ended by any of these from the start cycle on:

- an SC, whatever its outcome;
- an Invalidate or Downgrade snoop of the line, whether the line is present or
  not;
- an eviction of the line for a fill, or by the way-disable flush walk;
- a clear from the core (``s_resv_clear``).

Each of the snoops and evictions is a line event (``m_ev_valid`` with the line).
An LR whose reservation was ended before its commit sets none, and the
reservation that the L1 holds is cleared in its place. An SC may succeed after
another agent wrote the line before the LR's start cycle, because the LR
returns that agent's data. There is no other bound on the distance between
the start cycle and the commit.

An SC succeeds when the reservation is valid for its line when the SC starts,
the SC's ownership lookup never finds the line absent, and the reservation is
still valid when the line is granted in M. A line held in M or E is granted at
once. A line held in S is upgraded with CleanUnique first. Every other SC fails
at once, without a request.

For 64 cycles after the reservation is set, the L1 holds off a snoop of the
reserved line, so that a constrained LR/SC loop succeeds against a contending
agent. The hold ends early when the reservation is cleared. The snoop is then
looked up within three cycles.

The L1 holds the line lock of an AMO or a successful SC for at most 12 cycles,
from the grant to the release. The word is read in the cycle after the grant or
up to two cycles later behind a fill, the ALU result is registered one cycle
later, and the write takes priority over loads in the bank.

The core side watches the line from the LR's start cycle to its commit cycle.
It sets the reservation (``s_resv_set``) in the cycle after an LR commits when
no line event of the LR's line came in that span, and clears it
(``s_resv_clear``) otherwise. The L1 watches the line from the set cycle on, and
an event in the set cycle drops the set. The core side also clears the
reservation in the cycle after each of these events, and a clear wins over an
LR that commits in the same cycle:

- a FAULT rollback request, because the core traps;
- a bus error on an AMO, SC or uncached load.

Other rollbacks and rollback requests keep the reservation. A committed LR stays
committed and replays silently, and the L1 sees every write of another agent to
the line. The L1 clears the reservation as well, on every SC among other events.

The aq and rl bits act as follows:

========= ================ ===================================================================
Bit       Operation        Effect
========= ================ ===================================================================
rl        LR               The LR is verified only once ``ssn_complete`` has reached its
                           ``ssn_older``, like a FENCE W,R.
aq        LR               No younger load is verified before the LR has committed.
rl, aq    AMO, SC          No effect beyond the above, because both are performed at the
                           commit point after every older store has completed, and
                           verification holds every younger operation until they commit.
========= ================ ===================================================================

For an LR the two bits add an order to the L1 and the store buffer. Without them
an LR may be verified, and its line read, while older stores still wait in the
store buffer, and the load after it may be verified in the same cycle.

SFENCE.VMA waits at its commit point until every older store has completed,
flushes the DTLB (all entries, one ASID keeping global entries, one address, or
both, after its ``aux`` flags), discards any walk in flight, commits and raises a
REFETCH rollback request. The address is the ``base`` value sent at issue and
the ASID is the ``s_ld_asid`` value.

Requests that meet
------------------

================================================ ============================================
Case                                             Outcome
================================================ ============================================
Two loads of one cycle to the same line or bank  Both served, each pipe reads its own copy.
Load and store drain, fill or snoop to the       The load goes before the drain unless the
same bank                                        store buffer is full or a snoop waits for a
                                                 line that the drain holds. A fill or snoop
                                                 can hold the bank in one data copy, and the
                                                 load then reads the other copy. When the two
                                                 loads of a cycle then need the same bank of
                                                 one copy, one is refused. A load also loses
                                                 the bank when fills and snoops hold it in
                                                 both copies (a dirty victim, or a snoop read
                                                 beside a fill write). A load that loses the
                                                 bank replays with wake NOW. Take a load that
                                                 loses its bank while every other load of its
                                                 pipe that lost one has been granted since,
                                                 or last lost it 17 or more cycles before.
                                                 If it is issued again within 15 cycles of
                                                 each refusal, it gets its bank by its third
                                                 issue (its fourth when a fill evicts a dirty
                                                 line), provided that no snoop or atomic
                                                 operation reads a line and the drain is
                                                 behind the loads meanwhile.
Load while its line is being filled              The load misses and merges into the MSHR,
                                                 or replays with wake NOW if the fill changed
                                                 its set after the tag read.
Load issued with a prediction whose store is     The load replays with wake STORE.
not yet complete in address or data
Load issued with a marked prediction whose       The load replays with wake COMPLETE on the
store is ready and touches none of its bytes     store, unless ``DSC_OFF`` or ``SSBD`` is set.
Two misses of one cycle to the same line         One MSHR, both loads replay with wake FILL.
Store-address and store-data of one SSN in       Both are taken. The SSN is broadcast once, in
the same cycle                                   the cycle after both halves are in the SQ.
Snoop against a load's L1 read                   The load's ``nvul`` decides at verify.
Rollback against a re-execution in flight        The re-execution is squashed if its load is
                                                 squashed. Otherwise it continues.
Rollback against a load result of the same       A squashed load produces no result. The
cycle                                            result of a load before the mark is given.
Mode write against traffic                       Dispatch and issue go on. Verification holds
                                                 until the change is complete (see Mode
                                                 changes).
Dispatch of a silent load and its value not      The replay port waits for the value.
yet present
Rollback against an AMO, SC, uncached load or    Before it is marked performed, the operation
SFENCE.VMA at the commit point                   is dropped if the rollback squashes it.
                                                 After, it completes and is silent.
Rollback in the cycle an atomic operation would  The commit or fault request waits for the
commit or fault                                  next cycle.
LR commit and a FAULT request in the same        The reservation is cleared.
cycle
Two LRs committed in one cycle                   The younger LR sets or clears the
                                                 reservation, as if the older one had
                                                 committed first.
``s_satp`` change against a walk in flight       The reply is discarded and the accesses
                                                 walk again under the new ``satp``.
Operand of an AMO or SC not yet on the           The atomics unit reads the SQ slot again
store-data port at the commit point              every 9 cycles.
================================================ ============================================

Reset
-----

``rst_n`` is synchronous and active low. Reset clears every control register,
invalidates every L1 line, MSHR, writeback-buffer entry, DTLB entry and SSBF
entry, empties the store buffer, and sets the SSN counters, the event count and
the LQ pointers to zero. RAM contents are not reset. From the first clock edge
with ``rst_n`` low until reset ends, every ``ready`` and every ``valid`` output is
low and no input transfer is taken. The
first cycle with ``rst_n`` high accepts traffic. Reset affects the whole unit at
once. The L2 sees the same reset on the cluster port, drops every transaction of
the unit and clears the unit's directory presence.

Port timing
-----------

Every signal of the core and cluster interfaces has a register on at least one
side of the boundary. Every input leaves a register in the core or the L2, and
every output enters a register there, except the ``ready`` outputs that the far
side uses in logic in the cycle they are driven. The table gives the rule for
each port group.

====================================== ====================================== =========================================
Port group                             Inputs                                 Outputs
====================================== ====================================== =========================================
Dispatch (``s_disp_*``)                leave a core register                  ``s_disp_ready`` goes to core logic, the
                                                                              results enter a core register
Prediction (``m_pred_*``)              none                                   enter a core register
Load issue (``s_ld_*``)                leave a core register                  ``s_ld_ready`` goes to core logic
Load result (``m_ldr_*``)              none                                   enter a core register
Store issue (``s_sta_*``, ``s_std_*``) leave a core register                  ``s_sta_ready`` and ``s_std_ready`` go to
                                                                              core logic
Wake (``m_wake_*``)                    none                                   enter a core register
Replay result (``m_rpl_*``)            none                                   enter a core register
Checkpoints (``s_ckpt_*``)             leave a core register                  none
Horizon (``s_hzn_*``)                  leave a core register                  none
Commit and rollback requests           none                                   enter a core register
(``m_cmt_*``, ``m_rbq_*``)
Translation state (``s_priv``,         leave a core register                  none
``s_satp``, ``s_mprv``, ``s_mpp``,
``s_sum``, ``s_mxr``, ``s_pmp*``)
Walker (``m_walk_*``, ``s_walkr_*``)   leave a core register                  enter a core register
CSR port (``s_csr_*``)                 leave a core register                  ``s_csr_ready`` goes to core logic, the
                                                                              read results enter a core register
Error interrupt (``m_err_irq``)        none                                   enters a core register
Cluster request (``m_creq_*``)         ``m_creq_ready`` leaves an L2 register enter an L2 register
Cluster response (``s_cresp_*``)       leave an L2 register                   none
Cluster snoop (``s_csnp_*``)           leave an L2 register                   ``s_csnp_ready`` goes to L2 logic
Cluster writeback (``m_cwb_*``)        ``m_cwb_ready`` leaves an L2 register  enter an L2 register
Reset (``rst_n``)                      leaves the core's reset register       none
====================================== ====================================== =========================================

The ``ready`` outputs that go to far-side logic settle within the first 1.2 ns
of the cycle. They are computed from LSU registers and, besides ``rst_n``, from
``s_ckpt_rb_valid`` (``s_disp_ready``) and from ``s_csr_write`` and
``s_csr_addr`` (``s_csr_ready``) of the same cycle. Other outputs may depend on
inputs of the same cycle, such as the dispatch results on ``s_disp_*`` and the
load results on a rollback, so the core must register them.

The rules give the port delays of the block, measured from the clock edge at
the boundary:

==================================== ============== =======
Case                                 Maximum        Minimum
==================================== ============== =======
Input from a far-side register       600 ps (20%)   40 ps
Output into a far-side register      600 ps (20%)   -20 ps
``ready`` output into far-side logic 1,800 ps (60%) -20 ps
==================================== ============== =======

The 600 ps cover the clock-to-output time or the setup time of the far-side
register and the wire to it. A path from an input to an output therefore has
1.8 ns inside the unit, and 0.6 ns when the output is a ``ready`` into far-side
logic. The minimum output delay is the 20 ps hold time of the far-side
register.

Unit boundaries
---------------

This section is for designers of the units inside ``bsk_lsu``. The top
``rtl/bsk_lsu.v`` names every internal port. Packed vectors hold element ``i`` at
``[i*W +: W]``. A response "in cycle t+1" to a request in cycle ``t`` is driven from
registers or a RAM read that was started at the end of cycle ``t``.

Tracker state and rollback broadcast
````````````````````````````````````

The tracker drives ``ssn_dispatch``, ``ssn_verify``, ``ssn_complete``, ``lq_tail``,
``lq_commit``, ``lq_head`` and ``head_ssn`` (the SSN part of the oldest live
checkpoint's mark) from registers. ``disp_fire`` marks an accepted group,
``disp_lq_alloc`` and ``disp_sq_alloc`` the slots that take an entry and are not
silent, and ``disp_slot_ckpt`` the checkpoint of each slot.

``rb_valid`` is high in the cycle of the core's rollback, together with
``rb_lq_ptr`` and ``rb_ssn`` (the restored ``lq_tail`` and ``ssn_dispatch``) and
``rb_old_lq_ptr`` and ``rb_old_ssn`` (their values before). Every LQ operation with
a pointer in ``[rb_lq_ptr, rb_old_lq_ptr)`` and every SQ operation with an SSN in
``(rb_ssn, rb_old_ssn]`` that has not committed is squashed, including work in the
``rb_valid`` cycle. For an 8-bit index ``i`` the test is
``((i - rb_lq_ptr[7:0]) mod 256) < ((rb_old_lq_ptr - rb_lq_ptr) mod 512)``.

Verify advances the commit point with ``ld_commit_n`` (0 to 2 LQ operations) and
``st_commit`` (the next SQ operation). The store buffer moves ``ssn_complete`` with
``cmp_valid`` and ``cmp_ssn``, and reports with ``l1_ssn_valid`` and ``l1_ssn`` the
youngest SSN whose bytes are already in the L1 while ``ssn_complete`` is older. The
DSC controller gives the store buffer ``elig_ssn``, the youngest SSN that may
complete.

The atomics unit is a second completion source (``at_cmp_valid`` and
``at_cmp_ssn``). It completes the SSN of an AMO or SC in the cycle that commits
it. The two sources never complete in the same cycle, because the store buffer
holds nothing older than the operation and nothing younger has verified.

Queues
``````

============================= =================================================================
Port                          Rule
============================= =================================================================
LQ execute write              Load pipe ``p`` writes entries of parity ``p`` with DATA, FAULT or
                              DEFER status, physical addresses of both parts, ``nvul``, value
                              (tval for FAULT) and cause, and sets the entry's done flag.
LQ verify read                Request in cycle ``t``, fields and done flag as of cycle ``t`` in
                              ``t + 1``. A same-cycle write is not seen by either.
LQ replay read                Request in ``t``, value and value-valid flag in ``t + 1``, from the
                              second copy.
SQ address and data write     Taken at the end of the cycle. The wake broadcast follows in the
                              next cycle once both halves, or a faulting address, are present.
SQ forwarding read (two)      Request with the SSN in ``t``. In ``t + 1``: whether the slot holds
                              that SSN, the address, data and fault flags as of ``t``, and the
                              fields, consistent with the flags.
SQ verify and fill reads      Request in ``t``, fields in ``t + 1``.
============================= =================================================================

Load pipes, DTLB and L1
```````````````````````

============ ============================================================================
Stage        Boundary traffic
============ ============================================================================
S1           DTLB request (VA, length of the part, store, atomic, and the requester:
             LQ index, ``ssn_older`` and part). Tag read of the pipe's own copy by
             VA[11:6]. SQ forwarding read at the predicted SSN.
S2           DTLB translation answer from the registered request: hit, miss, PA,
             page fault. Tag compare with PA[47:12] in the L1, giving hit, way, an
             MSHR match and an error record match in the same cycle.
S3           DTLB check answer: PMP, PMA and uncached. Bank read request with set,
             way and bank, granted in the same cycle. MSHR allocation or merge,
             answered in the same cycle.
S4           Data word of the pipe's data copy, and a cancel when a fill, eviction,
             snoop or flush changed the set after the tag read.
============ ============================================================================

The fill broadcast says that the line is readable from the next cycle. A pipe
turns a STORE, FILL or TLB wake condition into NOW when the matching broadcast
came while the load was in the pipe, so the core never waits for a broadcast it
has already missed.

The verify pipe injects a re-execution into the pipe of the load's parity with
the stored physical addresses and LQ value. The pipe takes it ahead of issue,
reads the L1 only and answers MATCH, MISMATCH (after writing the new value into
the LQ) or RETRY in the cycle a load result would appear. A RETRY carries its
wake condition on the pipe's ``m_ldr_wake`` and ``m_ldr_wake_arg`` (without
``m_ldr_valid``), and the verify pipe waits for that fill or for
``m_wake_mshr_free`` before it injects the load again. A rollback squashes a
re-execution only when its load is squashed, and releases a held rollback
request only when the rollback position is not after the request's position.

Atomics unit
````````````

Verify hands an operation over with ``at_start`` in the cycle it decides the
operation's group, together with its LQ pointer, class, size, sign, ``aux[3:0]``,
checkpoint, ``ssn_older``, the address field and the value field of its LQ entry.
For SFENCE.VMA these hold the ASID and the VA. Verification holds while
``at_busy`` is high, and restarts from the commit point after ``at_commit``.
``lr_commit`` and ``lr_line`` name the line of the youngest LR that commits in a
cycle. The atomics unit also takes the SSBF lookups of verify (``ssbf_rd_valid``,
``ssbf_rd_gran``) and the re-execution issue (``rx_started``, with the line of
``rx_paddr``), which give the start cycles of LRs. It relies on verify deciding a
load exactly two cycles after its lookup, and on no lookup being made while a
re-execution runs.

The atomics unit reads the operand of an AMO or SC through the SQ forwarding
port of the load pipe of the operation's parity (``s_sqf_valid``, ``s_sqf_ssn``).
The pipe drops ``s_ld_ready`` in that cycle and the SQ answers in the next. The
final result enters the same pipe on its result channel:

========================== ====== ========== =============================================
Signal                     Dir    Width      Meaning
========================== ====== ========== =============================================
``s_pr_valid``             in     1          final result of a performed operation
``s_pr_ready``             out    1          taken, unless a re-execution or the second
                                             part of a split holds the first stage
``s_pr_lq_idx``            in     LQI        LQ index
``s_pr_fault``             in     1          FAULT, else DATA
``s_pr_cause``             in     4          cause for FAULT
``s_pr_data``              in     64         final value, or tval for FAULT
``s_pr_report``            in     1          give the result on the load-result port
========================== ====== ========== =============================================

A result taken in cycle ``t`` writes the LQ in ``t + 4`` whatever rollbacks come
in between, and appears on the load-result port in ``t + 4`` only while
``s_pr_report`` is high and no rollback in between has squashed its LQ index.

The atomics unit sends AMO, SC and uncached loads to the L1 on the L1 atomic
port, one at a time, and drives ``s_resv_set``, ``s_resv_line`` and
``s_resv_clear`` of that port.

Forwarding predictor
````````````````````

The predictor works on the fold ``h`` of PC[16:1]. The load-PC index is the XOR of
``h`` cut into 9-bit pieces from bit 0 (zero-padded), the store-PC index the XOR of
7-bit pieces, and the id of a new set the XOR of 6-bit pieces. A slot is a load
when it allocates an LQ entry as a LOAD or LR, and a store when it allocates an SQ
entry as a STORE. SC and AMO never enter a set.

=========================== ==================================================================
Table                       Contents per entry
=========================== ==================================================================
Load-PC table (512)         valid, set id (6 bits), wait confidence (0 to 3)
Store-PC table (128)        valid, set id
Last-store table (64)       youngest and older instance, each a valid bit and an SSN
Slot table (256, SSN[7:0])  valid, SSN[11:8], store-PC index, atomic flag, written at dispatch
Wait marks (256, LQ entry)  one bit
=========================== ==================================================================

For a group accepted in cycle ``t`` the predictor works as follows:

1. Every load and store reads its PC entry as written up to cycle ``t - 1``, and
   finds it invalid when ``mode_pred_flush`` is high in ``t``.
2. In ``t + 1`` each store whose store-PC entry is valid writes the last-store
   entry of its set, in slot order. Each write moves the youngest instance into
   the older position and sets the youngest to (valid, store SSN).
3. A load whose load-PC entry is valid takes as candidates the older stores of
   its own group with its set id, then the youngest and the older instance of its
   set as they stood at the end of ``t``. It predicts the first of them, in that
   order from the youngest, whose SSN lies in (``ssn_complete``, ``ssn_older``]
   with ``ssn_complete`` of ``t + 1``. When the load's confidence is at least 1
   and it has no candidate at all (no older store of its group in its set and
   neither instance valid), it predicts its own ``ssn_older`` if that lies in the
   window. With ``PRED_OFF`` set there is no hit.
4. The wait mark of every LQ slot of the group is written in ``t + 1``. It is set
   for a load whose prediction hits and whose confidence was at least 1, and
   cleared for every other slot.

A load in S2 reads its wait mark by LQ index, as written up to the cycle before.
A mark written in the read cycle belongs to a later load that took the same LQ
entry, or is the clear of a flush, and the load in S2 does not see it, because
its mark must follow its own prediction. In S3 the load is delayed when the
mark is set, ``DSC_OFF`` and ``SSBD`` are clear, the predicted store is still in
the SQ, ready and not atomic, neither the load nor the store is split, and no
byte of the load lies under the store. The load pipe reports each delayed result
to the counters in its result cycle.

Verify trains with the load's ``h``, the load's ``ssn_older`` and the SSN of the
stamping store (``train`` in cycle ``u``). In ``u + 1`` the slot table gives the
store's store-PC index, and the request is dropped when the stamp is younger
than ``ssn_older``, or the entry is invalid, holds other SSN[11:8] bits or holds
an SC or AMO. In ``u + 2`` the load and store entries are written:

=============================== ===========================================================
Entries read                    Set id written to both
=============================== ===========================================================
neither valid                   new id from the load's ``h``
load entry valid only           the load's set id
store entry valid only          the store's set id
both valid                      the smaller of the two
=============================== ===========================================================

Both entries become valid and the load's confidence becomes 3. Requests are
applied in order, so a request in ``u + 1`` sees the write of a request in ``u``.

The predictor counts committed loads (``ld_commit_n``) modulo 8,192. In the cycle
after the count wraps, every confidence above 0 falls by 1, except in an entry
that training writes in that cycle, which takes the training value.

In the cycle of ``rb_valid`` the predictor takes ``b``, the younger of ``rb_ssn`` and
``ssn_verify``. In the next cycle, every last-store instance whose SSN's low 7
bits ``s`` give ``(s - b - 1) mod 128 < rb_old_ssn - b`` is invalidated. When
``rb_old_ssn`` equals ``b`` nothing is invalidated. Every SSBF conservative reset
clears the valid bits of the last-store table in its pulse cycle. The invalidation
and the reset both act after the last-store writes of their cycle, so they also
apply to an instance written in that cycle. No group is accepted in the cycle of
a rollback, so no last-store write falls in the cycle of its invalidation, and in
practice only the reset meets such a write.

``mode_pred_flush`` clears every valid bit of the three set tables and the slot
table, every confidence, every wait mark and the committed-load count in its
cycle. The last-store writes and wait-mark writes of that cycle are dropped, and
so is every training request in its ``u + 1`` or ``u + 2`` cycle. A group
accepted in the flush cycle finds both PC tables empty and lies after the flush.
Its slot-table entries are written after the clear and kept, so that its stores
can train the predictor like any later store.

Store pipe and L1
`````````````````

The store pipe reads the probe tag copy in S1 and S2 and sends an ownership hint
in S3 for a cacheable line that is absent or Shared. The L1 starts a ReadUnique
or CleanUnique for it when an MSHR beyond the kept one can be allocated, and
otherwise drops the hint.

Store buffer and L1
```````````````````

The store buffer drains through two lanes. A lane requests the line of an
entry, and the L1 answers no earlier than two cycles later with a grant (way,
line locked and in M) or a grant error. The request is held until the answer
and drops in the answer cycle. A request raised in the answer cycle is the
lane's next entry. Each lane has four slots, and an entry keeps the slot named
with its request from the grant to its release.

========================== ====== ========== =============================================
Signal                     Dir    Width      Meaning
========================== ====== ========== =============================================
``s_dr_req_valid``         in     2          lookup request per lane
``s_dr_req_line``          in     2 x 42     line of the request
``s_dr_req_slot``          in     2 x 2      slot that the entry takes at its grant
``s_dr_grant_valid``       out    2          answer to the request
``s_dr_grant_way``         out    2 x 3      way of the locked line
``s_dr_grant_error``       out    2          the ownership request ended in Error
``s_dr_wr_valid``          in     2          word to write
``s_dr_wr_slot``           in     2 x 2      slot of the word's entry
``s_dr_wr_bank``           in     2 x 3      bank of the word
``s_dr_wr_data``           in     2 x 64     word data
``s_dr_wr_mask``           in     2 x 8      byte mask
``s_dr_wr_ready``          out    2          word written into both data copies
``s_dr_release``           in     2 x 4      unlock the line of a slot, per lane
========================== ====== ========== =============================================

The store buffer starts entries in order, at most one per cycle, and never lets
both lanes hold one line. Two started entries of one line that have not released
are in one lane. A lane has one request outstanding at a time and may request
its next entry while it holds granted entries, as long as those (an entry
granted in that cycle included) have at most two words left to write and a slot
is free. The L1 gives a lane its grant only once every older request holds its
own, and lets the older lane into the control pipe first. From the grant cycle
on, a lane writes the words of its entries in entry order with byte masks, each
taken with ``s_dr_wr_ready`` once it is written into both data copies. A slot is
released in the cycle of its entry's last word or later, and slots of both lanes
are released in entry order, up to two in a cycle. Loads whose bank read comes
later see the new bytes. A full word takes one bank cycle on both data copies. A
partial word is read from one copy, merged as it leaves the bank and written
into both copies in the next cycle. Uncached stores go one at a time through the
uncached port and finish with a done pulse that carries the error flag.

Way flush and L1
````````````````

The flush walker evicts one line at a time through the L1 control pipe.

========================== ====== ========== =========================================
Signal                     Dir    Width      Meaning
========================== ====== ========== =========================================
``s_fl_valid``             in     1          flush request valid
``s_fl_ready``             out    1          request accepted
``s_fl_set``               in     6          set of the way
``s_fl_way``               in     3          way to empty
``m_fl_done_valid``        out    1          one pulse for each accepted request
========================== ====== ========== =========================================

``s_fl_ready`` is high only while no request is in progress, so one request is
handled at a time. The L1 evicts the line in the given set and way exactly as it
evicts a victim for a fill: it raises the line event in the eviction cycle, with
the SSBF row write when the line's slot is marked,
invalidates the way, and moves a dirty line into the writeback buffer, from which
it leaves as a Writeback. ``m_fl_done_valid`` rises once the way is invalid and a
dirty line's data is in the writeback buffer. The Writeback may still be on its
channel at that time. An empty way is done after one tag lookup. Note that the
way can take a new line from a later fill unless it has been disabled in
``WAY_EN`` first.

A flush has the lowest priority in the control pipe. It shares the fill engine
with fills and takes it after each fill at most, so a fill waits for at most one
flush. The priority order gives way to waiting time in one case: a requester
that has lost three arbitrations in a row goes ahead of every requester that has
not, and the usual order holds among those that have. A request that is held
is therefore given a control-pipe slot no later than its twelfth cycle. This
bound applies to the fill engine, snoops, both drain lanes and flushes alike,
and it keeps a snoop and a drain lane that retry in turn from shutting out a
flush that holds the fill they both wait for. The flush waits, and tries again, while the line is locked by a drain lane
or an atomic, while a CleanUnique for it is outstanding, and while a dirty line
finds the writeback buffer full. A locked line makes the drain take its bank
slots ahead of loads until the flush has evicted it. A reset drops a request in
progress without a done pulse.

================================================ ============================================
Case                                             Outcome
================================================ ============================================
Flush of a line locked by a drain lane           Evicted after the lane releases every slot
                                                 that holds it, with the entries' bytes.
Flush and snoop of one line                      Served in control-pipe order. A snoop first
                                                 leaves the line invalid (done at once) or
                                                 Shared (evicted clean). A flush first leaves
                                                 the snoop a line that is absent or in the
                                                 writeback buffer.
Flush of a line with a CleanUnique outstanding   Waits for the answer, then evicts the line.
Flush and fill to one set                        One after the other on the fill engine.
Flush of a line while a load reads it            The load is cancelled and replays with wake
                                                 NOW, as on any set change.
================================================ ============================================

L1 atomic port
``````````````

The atomics unit hands one AMO, SC or uncached load at a time to the L1, at the
commit point, when every older store has completed. The store buffer is then
empty, and the L1 performs the AMO or SC on drain lane 0 (ownership request,
grant and lock), then reads the word, computes, writes both data copies and
releases the line. An uncached load goes through an uncached MSHR as exactly one
ReadNoSnoop.

========================== ====== ============== =====================================
Signal                     Dir    Width          Meaning
========================== ====== ============== =====================================
``s_at_valid``             in     1              request valid
``s_at_ready``             out    1              request accepted
``s_at_kind``              in     2              0 AMO, 1 SC, 2 uncached load
                                                 (``BSK_AT_*``)
``s_at_func``              in     4              AMO function (``BSK_AMO_*``)
``s_at_addr``              in     48             physical address, aligned to the size
``s_at_size``              in     2              log2 of bytes (2 or 3 for AMO and SC)
``s_at_data``              in     64             AMO operand or SC data, low bytes
``m_at_done_valid``        out    1              one pulse per accepted request
``m_at_done_data``         out    64             result, low bytes, zero-extended
``m_at_done_error``        out    1              the request ended in a bus error
``s_resv_set``             in     1              an LR has committed
``s_resv_line``            in     42             the LR's line address (PA[47:6])
``s_resv_clear``           in     1              clear the reservation
========================== ====== ============== =====================================

``s_at_ready`` is high only while no request is in flight, and at the earliest
in the cycle of the previous request's done pulse. The done pulse comes at least
one cycle after acceptance. ``m_at_done_data`` holds the old value for an AMO
(the addressed word for a W AMO), 0 for a successful SC and 1 for a failed one,
and the loaded bytes for an uncached load. An error result carries data zero and
writes nothing. The core sign-extends W results and uncached loads as it needs.

``l1_miss_count`` gives the number of MSHRs allocated for a line request in the
cycle (0 to 2). Load misses, store ownership hints, drain lanes and atomics all
count, so ``cnt_miss`` equals the number of ReadShared, ReadUnique and
CleanUnique requests that the L1 sends once they are out.

SSBF
````

A read in cycle ``t`` returns its stamp in ``t + 2`` and sees every granule and row
write made up to and including cycle ``t``. Every read and granule write carries
the byte mask of the access within the granule (all 8 bytes for an AMO or SC),
and a read is never older than the youngest store to one of its bytes. Each
answer also says whether its stamp came from a store entry rather than the
floor, an alias stamp or an event stamp. Only a re-execution decided by such a
stamp trains the predictor. Every granule of a store is stamped
before any of its bytes reach the L1, which holds because a store moves into the
store buffer only after it has verified. The L1 raises a row write for every
snoop to a line it holds, before the answer. For a line that leaves the cache it
raises the line event (``m_ev_valid``) in every case and a row write
(``m_ev_row``) when the line's slot is marked, before the line leaves. A slot is
marked from a load's bank read of it, and from a store-data write into it while
a load that forwarded may be uncommitted, until every load dispatched before
the generation after that access began has committed. While a load that
forwarded from a store already in the L1 may be uncommitted, every line that
leaves raises the row write. A load that read a line, or forwarded from a store
whose bytes are in it, and has not committed when the line leaves therefore
always meets the row write. ``evt_count`` is the current event count. The tracker's
wrap reset and the CSR block's size or hash change trigger a conservative reset.

CSR block
`````````

``bsk_csr`` decodes the CSR port and holds ``mode``, the sticky bus error and
the read data. ``bsk_reconfig`` runs each change and drives the active mode.
The mode outputs follow the new value from the cycle after the write.
``mode_pred_flush`` and ``mode_ssbf_reset`` are one-cycle pulses in that cycle,
and ``mode_change`` is high from the write until the change completes.
``bsk_counters`` holds the event counters, and its event inputs count committed
loads and stores, replays, re-executions, mismatches, silent loads, prediction
misses, SSBF resets, line requests, rollback requests by kind,
rollbacks taken, finished flush requests and delayed loads. ``cnt_miss`` counts the line
requests taken on ``m_creq``, not the L1's MSHR allocations, which run ahead of
them.

The verify pipe stops at the boundary while ``mode_change`` is high. It reports
with ``wait_valid`` that verification waits at the oldest operation that has not
committed, with that operation's position and checkpoint and whether it waits for
``ssn_complete``. ``bsk_dsc`` answers with ``split_req``, and the verify pipe then
raises the SPLIT request at that position.

``bsk_l1_flush`` walks the disabled ways. It sends ``m_fl_valid`` with
``m_fl_set`` and ``m_fl_way`` to the L1 control pipe, which takes a request with
``s_fl_ready`` and answers each taken request with one ``m_fl_done_valid`` pulse,
in any later cycle.
