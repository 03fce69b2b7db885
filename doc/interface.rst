Bushshrike-LSU interface
========================

``bsk_lsu`` is the load-store unit of a checkpoint-based RV64GC core. It sits
between the core's dispatch, issue and checkpoint logic and the cluster L2. This
document gives every port of ``bsk_lsu``, the cycle rules of each port group, the
rules that the core must follow, the cluster protocol, the CSRs and the reset
behaviour. You can build a reference model of the unit from it.

Widths and encodings are defined in ``rtl/bsk_defines.vh``. In the tables, ``SSN``
stands for ``BSK_SSN_W`` (20 bits by default), ``LQP`` for the 9-bit LQ pointer
(index plus wrap bit) and ``LQI`` for the 8-bit LQ index. Per-slot and per-pipe
signals are packed vectors with slot or pipe 0 in the least significant bits.

Conventions
-----------

The unit has one clock (``clk``, 333 MHz) and one synchronous, active-low reset
(``rst_n``). A port name begins with the channel it belongs to. Channels prefixed
``s_`` are those on which the unit receives the transfer, and ``m_`` those on which it
sends it, so a ``ready`` carries the prefix of its channel (``s_ld_ready`` is an
output). A channel with a ``ready`` transfers in every cycle in which ``valid`` and
``ready`` are both high. The unit never makes a ``ready`` depend on the ``valid`` of
the same channel. A sender must hold a channel's payload stable while ``valid`` is
high and ``ready`` is low, and must not drop ``valid`` before the transfer. Ports
without a ``ready`` must be accepted in the cycle they are valid.

Sequence numbers and positions
------------------------------

Every store-queue operation (store, SC, AMO) receives a store sequence number
(SSN) at dispatch. SSNs count up by one per SQ operation and wrap modulo
2^SSN. They are compared modulo 2^SSN: ``a`` is older than ``b`` when
``(b - a) mod 2^SSN`` lies in ``[1, 2^(SSN-1))``. The unit guarantees that any two
SSNs it compares lie within 2^(SSN-2) of each other.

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

``size`` is log2 of the access size in bytes. ``aux`` carries the AMO function
(bits 3:0, ``BSK_AMO_*``) for AMO, the predecessor set (bits 7:4, I O R W from bit
7 down) and successor set (bits 3:0) for FENCE, and for SFENCE.VMA bit 0 set when
rs1 is not ``x0`` and bit 1 set when rs2 is not ``x0``. The aq and rl bits of
atomics are not sent, because loads verify and stores drain in program order.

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
``s_disp_aux``              in     3 x 8        AMO function, fence sets, SFENCE.VMA flags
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
re-execution, the second part of a split access, or a deferred result.

Load result
-----------

========================== ====== ========== =========================================
Signal                     Dir    Width      Meaning
========================== ====== ========== =========================================
``m_ldr_valid``            out    2          result valid
``m_ldr_lq_idx``           out    2 x LQI    LQ index
``m_ldr_status``           out    2 x 2      DATA, REPLAY, FAULT or DEFER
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
the same load. A rollback wakes every waiting load, and an issue of a squashed
load that is still waiting for ``s_ld_ready`` may be withdrawn in the cycle after
the rollback.

A FAULT result carries the cause and tval (the faulting virtual address). The
fault is recorded in the LQ and raised when verification reaches the load. The
core must not trap at the result.

A DEFER result says that the operation is performed at the commit point: AMO,
SC, an uncached load, and SFENCE.VMA. The final DATA or FAULT result for it comes
later on the same port, when it has been performed. SC returns 0 on success and 1
on failure. SFENCE.VMA returns 0.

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

Each store is issued once on each port, in any order. SC and AMO send only their
data on the store-data port and their address on the load-issue port. A store
whose address faults is recorded in the SQ and raises a fault rollback when
verification reaches it.

Wake
----

========================== ====== ========== =========================================
Signal                     Dir    Width      Meaning
========================== ====== ========== =========================================
``m_wake_st_valid``        out    2          store SSN broadcast valid
``m_wake_st_ssn``          out    2 x SSN    store whose address and data are present
``m_wake_fill_valid``      out    1          MSHR fill broadcast valid
``m_wake_fill_mshr``       out    5          MSHR that was filled or answered
``m_wake_tlb``             out    1          DTLB was filled or the walk ended
``m_wake_mshr_free``       out    1          level, an MSHR can be allocated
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
reached that mark. At least one checkpoint stays live. Retiring frees the LQ
entries of the oldest checkpoint and, with DSC off, makes its stores eligible to
complete.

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

A rollback request is held until the core rolls back to ``m_rbq_ckpt`` or an older
checkpoint, and verification stops while it is held. The kinds are:

============== ==== ========================================================================
Kind           Code Raised when
============== ==== ========================================================================
``MISMATCH``   0    A re-executed load read a value other than the one in the LQ. The load
                    has committed with the new value. ``m_rbq_ckpt`` is its checkpoint.
``SPLIT``      1    With DSC off, verification waits at an operation for a store of its own
                    checkpoint. The core rolls back to ``m_rbq_ckpt`` and opens a new
                    checkpoint just before the operation at ``m_rbq_lq_ptr``/``m_rbq_ssn``.
``FAULT``      2    Verification reached a faulting operation, or a performed operation
                    returned an error. Nothing at or after it has committed. The core rolls
                    back and traps at the operation.
``REFETCH``    3    An SFENCE.VMA has flushed the DTLB. ``m_rbq_ckpt`` is the checkpoint
                    opened right after it.
============== ==== ========================================================================

Performed operations
--------------------

AMO, SC and uncached loads are performed when verification reaches them and every
older store has completed. The operation is marked performed, ``m_cmt_performed``
rises, and verification holds until the result arrives. The result goes to the
load-result port and into the LQ, and then ``lq_commit`` passes the operation. A
performed operation is never sent to the cluster again. An error result clears
the mark and raises a FAULT rollback request at the operation.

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
   operations carry no context.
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
on them are in flight.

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
``s_walkr_fault``          in     2          0 none, 1 page fault, 2 access fault
========================== ====== ========== =========================================

The unit sends one walk at a time and accepts every reply. The walker follows
``satp`` as it stands at the request. The unit checks the leaf's permissions, A
and D bits and alignment itself. A reply that arrives after an SFENCE.VMA flush
that followed its request is discarded without filling the DTLB or raising a
fault, and the waiting accesses walk again.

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
``0x7D8``      cnt_miss  0                       L1 misses that allocated an MSHR
``0x7D9``      cnt_mode  0                       completed mode changes
``0x7DA``      cnt_stor  0                       committed SQ operations
============== ========= ======================= =====================================

Counters count up by the number of events per cycle and wrap. A write sets the
counter.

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
15:8      ``WAY_EN``       L1 ways that may allocate
21:16     ``MSHR_CAP``     MSHRs that may be allocated, 1 to 32 (0 reads as 32)
========= ================ =================================================================

Status register bits above the mode copy:

========= ================ =================================================================
Bits      Field            Meaning
========= ================ =================================================================
32        ``CHANGE_BUSY``  a mode change is in progress
33        ``FLUSH_BUSY``   the way-disable flush is running
34        ``BUS_ERROR``    sticky, a committed store got an error; write 1 to clear
========= ================ =================================================================

A write to ``mode`` arrives with the commit point at the boundary of the
checkpoint that the core opens after it (rules 1 and 2). Verification holds until
the change is in force, while dispatch and issue go on. The change is complete in
the cycle from which every new operation sees the new mode and ``status`` shows
it. It completes within the store-buffer drain time at its arrival plus 64
cycles.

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

==================== ========== ==============================================================
Message              Channel    Meaning and answer
==================== ========== ==============================================================
``ReadShared``       request    read a line for loading; answered by two Data beats
                                granting S or E
``ReadUnique``       request    read a line with ownership; two Data beats granting E or M
``CleanUnique``      request    upgrade a Shared line; answered by UpgradeAck, or by two
                                Data beats granting E when the line was lost meanwhile
``ReadNoSnoop``      request    uncached read of up to 8 bytes; answered by UncachedData
``WriteNoSnoop``     request    uncached write of up to 8 bytes; answered by WriteAck
``Data``             response   one 256-bit beat of a line with the granted state
``UpgradeAck``       response   the CleanUnique succeeded and the line is now E
``UncachedData``     response   read data in the low 64 bits, byte lanes by address
``WriteAck``         response   the uncached write is performed
``WritebackAck``     response   the writeback with this buffer index is absorbed
``Error``            response   ends the request with this id with a bus error
``Invalidate``       snoop      give up the line; answered by SnoopData when the line is
                                dirty, else SnoopAck
``Downgrade``        snoop      keep at most a Shared copy; answered as Invalidate
``Writeback``        writeback  two beats of a dirty victim; the L2 answers WritebackAck
``SnoopData``        writeback  two beats of dirty data answering a snoop
``SnoopAck``         writeback  one beat without data answering a snoop
==================== ========== ==============================================================

Ordering and flow control:

- Each channel delivers its messages in order. The two beats of a line are sent
  back to back, beat 0 first.
- The L1 accepts every response outside reset. The L2 sinks the writeback
  channel without waiting on the request channel.
- The L1 may hold off a snoop (``s_csnp_ready`` low) for a bounded time while the
  line is locked by the store drain or an atomic. It answers snoops in the order
  they were accepted.
- The L2 never sends a snoop for a line to the L1 while a response of that line
  to the L1 is still to be sent. A snoop sent after the last beat of such a
  response reaches the L1 after that beat.
- Clean lines are dropped without a message. A snoop to a line that the L1 does
  not hold is answered with SnoopAck.
- The L1 requests a line at most once at a time. It sends no request for a line
  while that line has a Writeback not yet acknowledged.
- The L2 sends no response of a line to the L1 while its snoop of that line to
  the L1 is unanswered, and it answers requests for other lines without waiting
  for a snoop answer. It may serve requests in order and keep an imprecise
  directory (clean lines dropped silently, or the L1 still listed as a sharer
  after a Downgrade).
- An Error ends a request with no state change at either side.
- A drain lane takes its grant only when every older store-buffer entry holds its
  grant or has been written. Lanes may then write in either order. A lane holds
  the line lock only from its grant to its last bank write, never while it waits
  for an older entry or for the cluster, so a held snoop never waits on a request.
- A line with a CleanUnique outstanding is neither chosen as a victim nor
  dropped. Data for a CleanUnique whose line is absent is installed in E.
- A snoop of a line locked by the drain is answered, and its SSBF row written, no
  earlier than the cycle after the last bank write. The event stamp is formed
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
Snoop to a line locked by the store drain       Held until the drain's last bank write of the
                                                entry, then answered. The SSBF row write is
                                                made before the answer.
Snoop to a line in the writeback buffer         SnoopAck, after the line's Writeback beats,
                                                which are ahead of it on the channel.
Snoop to a dirty line (M)                       SnoopData with the line, then I (Invalidate)
                                                or S (Downgrade).
Eviction of a line                              SSBF row write before the line leaves the L1.
Error on a ReadShared or ReadUnique             The MSHR ends. Loads that wait on it get an
                                                access fault when they issue again and find
                                                the error.
Error on the ownership request of a             The store is dropped, ``BUS_ERROR`` is set and
committed store                                 ``m_err_irq`` rises. ``ssn_complete`` moves past it.
Snoop after the last Data beat of a fill, but   Held until the line is installed, then answered
before the line is installed                    from it. The L2 sends WritebackAck without
                                                waiting for snoop answers, because a fill can
                                                wait for a writeback-buffer entry.
Snoop to a line whose UpgradeAck has arrived    Held until the line is E, then answered.
but is not yet applied
Line with a CleanUnique outstanding             Never chosen as a victim until the answer.
CleanUnique answered with Data while the line   The line is invalidated with an SSBF event and
is still present                                refilled in the same way.
Drain lane waiting on a ReadShared that ends    The lane sends its own ReadUnique. Only an Error
in Error                                        on an ownership request is a bus error.
=============================================== ==============================================

The outcomes in this table are checked by the cluster protocol model (``make
model``), which also records what it leaves out.

Memory ordering
---------------

The unit gives a stronger model than RVWMO: loads appear to execute in program
order and stores become visible in program order. An own store enters the
coherence order when its bytes are written into the L1 (or, uncached, when the
WriteAck arrives). That happens after ``ssn_verify`` passes the store and no later
than ``ssn_complete`` passing it. The value of every committed load is the value
that an in-order re-execution would read at one instant between the instant of
the previous committed load and the cycle in which ``lq_commit`` passes it. That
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
old value. An SC succeeds when the reservation is valid and the line is still in
M or E. A failed SC completes its SSN without writing. LR is verified like a
load, obtains its line with ownership and sets the reservation on its 64-byte
line when it commits. A snoop to a reserved line is held off for at most 64
cycles. A misaligned LR, SC or AMO raises an address-misaligned fault. A load
predicted to forward from an AMO or SC never forwards and replays with wake
COMPLETE.

SFENCE.VMA waits at its commit point until every older store has completed,
flushes the DTLB (all entries, one ASID keeping global entries, one address, or
both, after its ``aux`` flags) and raises a REFETCH rollback request.

Requests that meet
------------------

================================================ ============================================
Case                                             Outcome
================================================ ============================================
Two loads of one cycle to the same line or bank  Both served, each pipe reads its own copy.
Load and store drain to the same bank            The load goes first unless the store buffer
                                                 is full. A load that loses the bank replays
                                                 with wake NOW.
Load while its line is being filled              The load misses and merges into the MSHR,
                                                 or replays with wake NOW if the fill changed
                                                 its set after the tag read.
Load issued with a prediction whose store is     The load replays with wake STORE.
not yet complete in address or data
Two misses of one cycle to the same line         One MSHR, both loads replay with wake FILL.
Store-address and store-data of one SSN in       Both are taken. The SSN is broadcast once, in
the same cycle                                   the cycle after both halves are in the SQ.
Snoop against a load's L1 read                   The load's ``nvul`` decides at verify.
Rollback against a re-execution in flight        The re-execution is squashed if its load is
                                                 squashed. Otherwise it continues.
Rollback against a load result of the same       A squashed load produces no result. The
cycle                                            result of a load before the mark is given.
Mode write against traffic                       Dispatch and issue go on. Verification holds
                                                 until the change is in force.
Dispatch of a silent load and its value not      The replay port waits for the value.
yet present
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
S1           DTLB request (VA, length of the part, store, atomic). Tag read of the
             pipe's own copy by VA[11:6]. SQ forwarding read at the predicted SSN.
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
``m_ldr_valid``), and the verify pipe waits for that fill or a free MSHR before
it injects the load again. A rollback squashes a re-execution only when its load
is squashed, and releases a held rollback request only when the rollback
position is not after the request's position.

Store pipe and L1
`````````````````

The store pipe reads the probe tag copy in S1 and S2 and sends an ownership hint
in S3 for a cacheable line that is absent or Shared. The L1 starts a ReadUnique
or CleanUnique for it when an MSHR is free, and otherwise drops the hint.

Store buffer and L1
```````````````````

The store buffer drains through two lanes. A lane requests its line, and the L1
answers no earlier than two cycles later with a grant (way, line locked and in M)
or a grant error. The request is held until the grant and drops in the grant
cycle. From the grant cycle on, the lane writes the entry's words with byte
masks, each taken with ``s_dr_wr_ready``, and it releases the line with its last
word or later. A request that comes with a release is the lane's next entry, so
one lane can finish an entry of one word every two cycles. Loads whose bank read
comes later see the new bytes.

The store buffer starts entries in order, at most one per cycle, and never lets
both lanes hold one line. The L1 gives a lane its grant only once the lane with
the older request holds its own, and lets the older lane into the control pipe
first. Lanes release their lines in entry order. A full word takes one bank
cycle on both data copies. A partial word is read from one copy, merged as it
leaves the bank and written into both copies in the next cycle. Uncached stores go one at a time through the uncached port and finish
with a done pulse that carries the error flag.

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
evicts a victim for a fill: it writes the SSBF row event in the eviction cycle,
invalidates the way, and moves a dirty line into the writeback buffer, from which
it leaves as a Writeback. ``m_fl_done_valid`` rises once the way is invalid and a
dirty line's data is in the writeback buffer. The Writeback may still be on its
channel at that time. An empty way is done after one tag lookup. Note that the
way can take a new line from a later fill unless it has been disabled in
``WAY_EN`` first.

A flush has the lowest priority in the control pipe. It shares the fill engine
with fills and takes it after each fill at most, so a fill waits for at most one
flush. The flush waits, and tries again, while the line is locked by a drain lane
or an atomic, while a CleanUnique for it is outstanding, and while a dirty line
finds the writeback buffer full. A locked line makes the drain take its bank
slots ahead of loads until the flush has evicted it. A reset drops a request in
progress without a done pulse.

================================================ ============================================
Case                                             Outcome
================================================ ============================================
Flush of a line locked by a drain lane           Evicted after the lane's last bank write of
                                                 the entry, with the entry's bytes.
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

SSBF
````

A read in cycle ``t`` returns its stamp in ``t + 2`` and sees every granule and row
write made up to and including cycle ``t``. Every granule of a store is stamped
before any of its bytes reach the L1, which holds because a store moves into the
store buffer only after it has verified. The L1 raises a row write for every
snoop to a line it holds, before the answer, and for every line that leaves the
cache, before it leaves. ``evt_count`` is the current event count. The tracker's
wrap reset and the CSR block's size or hash change trigger a conservative reset.

CSR block
`````````

The mode outputs follow the mode register from the cycle after a write.
``mode_pred_flush`` and ``mode_ssbf_reset`` are one-cycle pulses. The event inputs
count committed loads and stores, replays, re-executions, mismatches, silent
loads, prediction misses, SSBF resets, L1 misses and bus errors.
