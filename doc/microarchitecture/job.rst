.. ============================================================================
.. job.rst : job and register unit microarchitecture
.. ============================================================================

=======================
Job and register unit
=======================

1 Design
========

The job and register unit (``sbg_job``) holds the register file behind the
AXI4-Lite port, fetches and checks job descriptors, loads the job context that
every other unit reads, counts each job's events and writes its completion
record. It serves two job slots. Each slot has its own register page, job
sequence, context, ranges, counters, interrupt and completion record. One
sequencer fetches and checks descriptors for both slots in turn, with one
descriptor check and one window check, because a slot needs them only once
per job. The unit is split into the modules listed below.

===================  ==========================================================
Module               Contents
===================  ==========================================================
``sbg_job``          Sequencer, descriptor read, descriptor address sum, beat
                     tests, record write port, split
``sbg_job_regs``     AXI4-Lite channels, page decode, management page with
                     the two windows, read multiplexer
``sbg_job_slot``     One slot: job sequence, abort causes, drain, ring sums,
                     descriptor register, range ends, context, ranges, record
``sbg_job_page``     One slot's register page, doorbell flag, interrupt
``sbg_job_check``    Descriptor rules and range ends
``sbg_job_window``   Range checks against a slot's window
``sbg_job_count``    Event counters and the fault address of one slot
``sbg_job_add``      Two-cycle adder for operands that hold still
===================  ==========================================================

Every sum of the unit has operands that change only between jobs: the ring
registers, JOB_CONS, CPL_PROD and the descriptor register. ``sbg_job_add``
therefore stages no operands. It registers the low half and its carry, and
adds the high half a cycle later from the same inputs, so its sum is right two
cycles after the last change of an operand. Where the high half of the second
operand is zero, the high half is an increment of the first operand and is
left combinational (``HighFlops`` cleared). Every wide compare is split into
halves whose results are combined one cycle later.

2 Register port
===============

2.1 Channels
------------

Each of the AW, W and AR channels has a one-entry register. A write is
performed in the cycle in which both the address and the data registers are
full and the B channel is free, so AW and W may arrive in either order or
together. A read is performed when the AR register is full and the R channel
is free or being emptied, independently of any write. The port takes one
write every two cycles and one read every two cycles. The ready outputs are
driven from a flop that is cleared by reset and set one cycle after it, so no
channel accepts a transfer in reset.

2.2 Pages
---------

The port decodes 14 address bits. Bits 13:12 select the page as listed below,
and bits 11:0 the offset within it.

====  ===========  ===============================================================
Page  Contents     Offsets
====  ===========  ===============================================================
0     Slot 0       The register map of the interface specification
1     Slot 1       The same map
2     Management   0x000 ID, 0x004 INSTANCE, 0x010 + 16 s the window of slot s
3     None         Every access answers SLVERR
====  ===========  ===============================================================

ID and INSTANCE are answered by the port itself, in every page. A write to a
slot page goes to that slot's ``sbg_job_page`` alone, so a write to one page
never changes the other. An offset that is not in the page's map, including
any offset that is not a multiple of four, is answered with SLVERR and
changes nothing. A write to a read-only register is answered with OKAY and
ignored. Byte strobes are applied to each register's own value. The read
value of each page is selected by the held AR offset, the page then selects
between them, and the result is registered in the R channel.

The window of slot s is held in four registers listed below. Both bounds are
4 KiB aligned and cleared at reset, so every slot starts with an empty
window.

=============  ======================================================
Offset         Register
=============  ======================================================
0x010 + 16 s   WIN_BASE_LO, base bits 31:12 (bits 11:0 read zero)
0x014 + 16 s   WIN_BASE_HI, base bits 47:32 in bits 15:0
0x018 + 16 s   WIN_LIMIT_LO, limit bits 31:12
0x01C + 16 s   WIN_LIMIT_HI, limit bits 47:32 in bits 15:0
=============  ======================================================

The window is ``[base, limit)`` and is empty when the limit is at or below
the base. The highest limit that can be written is 0xFFFF_FFFF_F000, so no
window holds the last 4 KiB page below 2^48, and a range that ends at 2^48
always fails the window check.

2.3 Slot registers
------------------

JOB_CONS takes a host write only while its slot's sequence is idle. The job
and completion ring bases and sizes, the SATB ring base and size, the SATB
buffer window and the discovery registers likewise take writes only while the
slot is idle, and ignore them from the grant of its fetch to its completion.
These registers are therefore their own snapshot: the requests, the ranges
that the memory unit checks them against, the window check at load and the
context all see the same values. A completion and a host clear of IRQ_STATUS
in the same cycle leave the bit set.

The discovery registers of a page are listed below. They reset to zero, and
a job reads them only when its descriptor sets word 1 bit 49.

=======  ===============  ======================================================
Offset   Register         Stored bits
=======  ===============  ======================================================
0x0A0    DISC_BASE_LO     Base bits 31:6, bits 5:0 read zero
0x0A4    DISC_BASE_HI     Base bits 47:32 in bits 15:0
0x0A8    DISC_SIZE        List length in 64-byte blocks, bits 15:0
0x0B0    SOFT_CLOCK_LO    Soft clock bits 31:0
0x0B4    SOFT_CLOCK_HI    Soft clock bits 63:32
=======  ===============  ======================================================

Offset 0x0AC is not mapped and answers SLVERR. The discovery registers are not
ring registers for the settle count of section 6, because no slot sums them.
The area end is summed in the shared check, long after the grant has frozen
them.

A doorbell flag gates the fetch. A JOB_PROD write sets it, and a JOB_CONS
write taken while idle and reset clear it, so the host can set JOB_CONS and
JOB_PROD to the same index after a reset without a fetch between the writes.
The fetch also waits for ``mark_mshr_idle_i[s]``, because an aborted job's
MSHRs in the mark-bit unit may still retire after its record.

3 Job sequence
==============

3.1 Slot states
---------------

Each slot has one state machine. Its states are listed below.

================  ==============================================================
State             Action
================  ==============================================================
``StIdle``        Asks for the sequencer when the doorbell flag is set,
                  JOB_CONS differs from JOB_PROD and the ring sums have
                  settled. On the grant it loads the tag from JOB_CONS and
                  clears the counters.
``StFetch``       The sequencer checks the rings against the window and
                  offers the descriptor read.
``StFetchData``   Stores both beats. A faulty or poisoned beat ends the job
                  with DESC_FAULT.
``StCheck``       The descriptor check, then the window check of every range.
                  A pass loads the job, a failure ends it with BAD_DESC or
                  WINDOW.
``StRun``         Waits for DONE or an abort cause.
``StFlush``       After the flush pulse, waits for the three flush-done levels
                  and the slot's idle reads and writes, two cycles in a row.
``StAbort``       Waits for the slot's idle reads and writes, both write-back
                  idle levels and the abort drain, two cycles in a row.
``StRecord``      Offers the record write once the completion ring has room.
``StRecordWait``  Waits for the slot's write path to be idle on two cycles in
                  a row, then advances JOB_CONS and CPL_PROD and sets
                  IRQ_STATUS bit 0. A job rejected without a record passes
                  through here without a write, and CPL_PROD stays.
================  ==============================================================

Every drain condition counts the slot's own items only (``mem_rd_idle_i[s]``,
``mem_wr_idle_i[s]``, ``mark_wb_idle_i[s]``, ``live_wb_idle_i[s]``,
``mark_flush_done_i[s]``, ``live_flush_done_i[s]``, ``list_flush_done_i[s]``,
``abort_drained_i[s]``), so a slot never waits for the other slot's traffic.
The write-back idle levels are part of the abort drain. At DONE the
flush-done levels already include them. The list writer raises
``list_flush_done_i[s]`` once the last beats and the header block of a
discovering job have been handed to the memory unit, and holds it high for a
job that does not discover. Its writes then count in ``mem_wr_idle_i[s]``
until their responses, so the record of a discovering job follows the header
block's response.

The tag is registered at the grant, so ``ctx_o[s].tag`` names the new job
when ``abort_req_o[s]`` pulses for a rejected descriptor. ``ctx_o[s].seq`` is
JOB_CONS, which holds still from the grant to the completion. The other
context fields are read straight from the slot's descriptor register, which
only that slot's fetch writes, and from its discovery registers. The context
fields are listed below.

================  ==========================================================
Field             Source
================  ==========================================================
``discover``      Descriptor word 1 bit 49
``disc_base``     DISC_BASE, bits 5:0 zero
``disc_blocks``   DISC_SIZE
``soft_clock``    SOFT_CLOCK
================  ==========================================================

``disc_base``, ``disc_blocks`` and ``soft_clock`` follow the registers
whatever ``discover`` says, and no unit reads them while ``discover`` is
clear. ``job_active_o[s]`` rises with
``job_load_o[s]``. ``job_abort_o[s]`` stays high from an abort cause to the
next load. STATUS bit 1 is that level while the job is active, so it clears
when the completion advances JOB_CONS.

3.2 Sequencer
-------------

The sequencer serves one slot at a time, from its grant to the load or
rejection. When both slots ask, the one not served last is granted. Its
states are listed below.

=============  ================================================================
State          Action
=============  ================================================================
``SqIdle``     Grants a slot and starts the window check of its rings.
``SqRing``     Both rings inside: fetch. Otherwise WINDOW, with a record only
               if the completion ring is inside.
``SqFetch``    Offers the 64-byte read of the descriptor slot.
``SqData``     Passes both beats to the slot, tests reserved bits and
               alignments and collects faults.
``SqCheck``    Runs the descriptor check on the slot's descriptor. A pass
               starts the window check of the job.
``SqWindow``   Every range inside: load. Otherwise WINDOW with a record.
=============  ================================================================

The descriptor address is summed once, from the chosen slot's ring base and
slot index. Both hold still from the grant, and the read waits for the window
check of the rings, so the two-cycle sum has settled before it is used. The
address is also the fault address of every rejection. The read carries the
slot, its beats are taken at once (``rd_room_o`` is always high), and the
address as issued is kept for ``rd_fault_addr_o``, which the memory unit reads
in the cycle after the first faulted beat.

Every rejection pulses ``abort_req_o`` of its slot, as a rejected descriptor
did in release 1.0, because the tag is known without the descriptor.

4 Descriptor check
==================

The check runs once per job on the chosen slot's descriptor register, through
a multiplexer selected by the sequencer's slot. It starts one cycle after the
last beat has been stored and takes five cycles. The reserved bits and the
alignments of each beat are tested as the beat arrives, and the check
receives the result as one flag. Beat 0 arrives first, so the compressed flag
that the root alignment needs is already stored when beat 1 arrives. The
descriptor register therefore stores neither the reserved bits nor the low
bits of the aligned fields, and the check reads both as zero. Word 1 bits
63:50 are reserved, and bit 49 (discover) is stored beside the compressed
flag. The check also takes the chosen slot's DISC_BASE and DISC_SIZE through
the same slot multiplexer as the descriptor. The steps are listed below.

=====  ========================================================================
Cycle  Work
=====  ========================================================================
1      Alignments, limit nonzero and at most 2^40, spill size nonzero, TAMS
       against the limit in halves, root array line count, low halves of the
       range ends, the discovery end included
2      High halves of the heap and bitmap ends, host-virtual carry and zero
       test, low half of the root end
3      High half of the root end
4      Every end at or below 2^48 (the discovery end only when bit 49 is set),
       the host-virtual end at or below 2^64, rules combined with the beat flag
5      ``done_o`` and ``ok_o``
=====  ========================================================================

The bitmap size is ``ceil(limit / 8192) * 64`` bytes and the live-byte table
size ``ceil(limit / 2^24) * 64`` bytes. The discovery area is ``1 + 2 *
DISC_SIZE`` blocks of 64 bytes, summed in 64-byte units with twice the size
as the added term and the one as the carry in. Its low half spans the
17-bit term, so its high half is an increment of the base, as for the spill
and live-byte ends. A DISC_SIZE of zero gives the header block alone. The root array end is taken from its
first line and rounded up to a whole line. The ends follow the descriptor
register, and at the load the chosen slot stores them in 64-byte units.

5 Window check
==============

``sbg_job_window`` checks one range a cycle against the chosen slot's window
in three stages: the index of the range is registered, the range is then
selected by that index and its base and end are compared with the window in
registered halves, and the result is stored in a bit per range class. No
register follows the select, because every range holds still from the start
to the end of the check. The assertion ``a_range_held`` checks that the range
compared is the one the index stage named. A range passes when it is empty,
or when its base is at or above the window base and its end at or below the
window limit. Every range end is a multiple of 16, so bits 11:4 of the end
tell an end inside the limit page from one on it. The ranges are listed
below.

====================  ======================================  ================
Range                 Bounds                                  Checked
====================  ======================================  ================
Job ring              ``RngJobRing`` of the slot              Before the fetch
Completion ring       ``RngCplRing`` of the slot              Before the fetch
Heap                  Device base, plus the heap limit        At load
Bitmap                Base, plus the bitmap size              At load
Live-byte table       Base, plus the table size               At load
Spill area            Base, plus 64 times the blocks          At load
Root array            Base, root end (empty with no roots)    At load
SATB ring             ``RngSatbRing`` of the slot             At load
SATB buffer window    ``RngSatbBuf`` (empty with size 0)      At load
Discovery area        DISC_BASE, discovery end (empty when    At load
                      bit 49 is clear)
====================  ======================================  ================

At load all ten are checked, the rings again among them, which takes 13
cycles. The rings alone take 5. The guard's widened ranges (the root array
and SATB window to lines, the SATB ring to 32 bytes) give the same result as
the exact ones, because the window is 4 KiB aligned. An empty window fails
every job at its rings, so a slot with an empty window fetches nothing and
writes nothing.

6 Ranges
========

The range of each class (``ranges_o[s]``) is set as listed below. A limit is
the first byte past the range.

================  =================================  ==========================================
Class             Base                               Limit
================  =================================  ==========================================
``RngHeap``       Heap device base                   Stored heap end
``RngBitmap``     Bitmap base                        Stored bitmap end
``RngLive``       Live-byte table base               Stored table end
``RngSpill``      Spill base                         Stored spill end
``RngRoot``       Root base rounded down to 64       Stored root end
``RngJobRing``    JOB_BASE                           Base plus 64 times the slot count
``RngCplRing``    CPL_BASE                           Base plus 32 times the slot count
``RngSatbRing``   SATB_BASE rounded down to 32       Ring end rounded up to 32
``RngSatbBuf``    Window base rounded down to 64     Window end rounded up to 64, with the
                                                     exact edge bits in bits 3:0
``RngDisc``       DISC_BASE                          Stored discovery end, zero for a job that
                                                     does not discover
================  =================================  ==========================================

A stored limit of zero is an empty range, so the guard refuses every access
to the discovery area of a job that does not discover. The six job ranges
are kept at the alignment of their class: their bases
drop bits 5:0 and their ends are stored in 64-byte units when the job loads,
so the check can serve the other slot. The ring and SATB ranges are summed in
each slot from its registers, which hold still during the job. The SATB
window limit also carries bits 5:4 of the exact base (in bits 3:2) and of the
exact end (in bits 1:0) for the ingest unit. The window end is summed in
16-byte units and rounded up to a line in a register stage. After any write
to a ring or SATB register, and after every completion, a slot waits three
cycles before it asks for a fetch, so the sums have settled.

7 Abort causes and late faults
==============================

An abort cause is taken only in ``StRun`` and only from the slot's own
inputs: a memory fault whose ``slot`` field names it, its own
``stack_overflow_i`` bit, a SATB fault with its slot, its own CTRL abort and
``term_abort_i`` bit, and a link going down, which both slots see. Causes
that arrive in the same cycle are ranked as listed below.

====  =================================  ==============  ============================
Rank  Cause                              Status          Fault address
====  =================================  ==============  ============================
1     Memory fault of the slot           AXI_ERROR,      ``mem_fault_i.addr``
                                         POISON or
                                         RANGE_FAULT
2     ``stack_overflow_i[s]``            SPILL_FULL      Spill base
3     SATB fault of the slot             BAD_SATB        ``satb_fault_addr_i``
4     CTRL abort                         HOST_ABORT      0
5     Link down                          LINK_DOWN       0
6     ``term_abort_i[s]``                REMOTE_ABORT    0
====  =================================  ==============  ============================

Every cause except a remote abort pulses ``abort_req_o[s]``. A CTRL abort
written during the fetch or the check is kept and applied in the first cycle
of the job. A cause in the cycle of DONE aborts the job, and DONE is dropped.
Once DONE is taken, no cause aborts the job. A memory fault of
the slot during the flush sets its status, whichever write of the flush it
belongs to (a bitmap line, a live-byte word, a list beat or the header
block), and a write fault during ``StRecordWait`` belongs to the record and
gives AXI_ERROR in LAST_STATUS. ``mem_abort_o[s]`` is high only in
``StAbort``, so the record and the next fetch pass through the memory unit
afterwards.

8 Counters, record and split
============================

The counters of a slot clear at its grant and count only while its job runs,
flushes or aborts. Every event input is taken by the slot it names. The byte
count adds the low 32 bits in one cycle and the carry with the high bits in
the next. The first bad reference is kept in FAULT unless a fault has written
its own address.

The record is the ``cpl_record_t`` of the package, written as one 32-byte
beat with the slot in the request. A record offered and not yet accepted
keeps the write port, so the request holds still. Otherwise the slots take
turns. The completion ring is full when CPL_PROD and CPL_CONS differ and
agree in their low CPL_SIZE bits.

``split_o`` is a flop set while both slots are marking. A slot marks from its
``go_i`` until its DONE flush has finished (all three flush-done levels) and
stops at once on an abort. The marking level is formed from each slot's next state,
so ``split_o`` falls in the same cycle as ``job_abort_o`` of an aborting slot,
and in the cycle after the flush-done levels of a finishing slot.

9 Area and timing
=================

The figures below are from a synthesis of ``sbg_job`` alone with the unit
synthesis settings (ASAP7 slow corner, synthesis wire estimate, 30% of the
clock at the ports). The last two rows are from ``make synth-units``, with
clock gating.

========================================  ======  =========  =================
Build                                     Cells   Registers  Slack at 1,739 ps
========================================  ======  =========  =================
Release 1.0, one slot                     7,859   1,626      21 ps
Two slots, first build                    18,155  3,767      35 ps
Two slots, current build                  17,199  3,449      14 ps
Window range selected after the index     16,886  3,308      14 ps
stage, low halves of the sums sized to
their added terms
Two slots, with clock gating              15,050  3,308      19 ps
Reference discovery                       16,357  3,659      26 ps
========================================  ======  =========  =================

A slot (``sbg_job_slot`` alone) is 7,342 cells in the first build, of which
the page is 1,842 and the counters 1,107. The current build removed the ring
snapshot (the ring registers hold during a job instead), the alignment bits
of the descriptor register and the high flops of the SATB window sum. The
build after it drops the window check's range register, and each sum whose
low half spans its added term keeps only an increment of the base in its high
half. The unit stays over the budget of 13,870 cells. Most of the difference lies in
per-slot state that the register map and the context require (registers,
descriptor, counters), in the stored range ends that let the check be
shared, and in the multiplexers in front of the shared check, the window
check and the record port. The latest path runs from the sequencer's slot
register through the descriptor address sum to ``rd_req_o``.

Reference discovery adds 1,307 cells against a budget of 1,500, 351 of them
registers. Each page holds 122 bits of discovery registers, each slot stores
its 43-bit discovery end and the discover bit of its descriptor, and the
shared check and window check take one more adder and one more range. The
unit stays over its two-slot budget with the change's 1,500 added (15,370),
by 987 cells against 1,180 before the change. With clock gating the latest path runs from a completion ring base register
to ``ranges_o``.

10 Verification
===============

10.1 Proofs
-----------

The proofs are listed below. All are bounded model checks, and their
properties are also concurrent assertions in ``sbg_job``, ``sbg_job_slot``,
``sbg_job_window`` and ``sbg_job_check``, so the testbench checks them too.

================================  =========================================================
Proof                             Property
================================  =========================================================
``formal/job/desc_check.sby``     The check accepts a descriptor exactly when a full-width
                                  reference does, with any discovery registers and the
                                  discover flag either way, and every range end, the
                                  discovery end included, equals the reference sum.
                                  Depth 10.
``formal/job/desc_window.sby``    The check and the window check together: each ring
                                  passes exactly when it lies in the window, and at load
                                  each range of a descriptor that passed the check passes
                                  exactly when it lies in the window, by full-width sums
                                  from the descriptor and the discovery registers. The
                                  discovery area of a job that does not discover always
                                  passes. Each phase ends in bounded time. Depth 24.
``formal/job/job_requests.sby``   Both slots: every read lies in its slot's job ring and
                                  window, every write in its slot's completion ring and
                                  window, a slot's record only after its own flush (the
                                  list flush included) or drain, no abort after DONE,
                                  STATUS bit 1 clear from a completion to the next load,
                                  and the fault address of the descriptor read. Windows are
                                  assumed to move only while both slots are idle. Depth
                                  20, which reaches a rejection at the rings and the
                                  descriptor read but not a load.
================================  =========================================================

10.2 Testbench
--------------

``dv/unit/job/tb_job.sv`` runs every release 1.0 case in slot 0 through page
0, with the window open over the whole address space. Its reference predicts
WINDOW for a descriptor whose ranges end at 2^48, which no window can hold.
It then checks the cases listed below.

======================================  ================================================
Case                                    Checked
======================================  ================================================
Page isolation                          Twelve registers written in each page with the
                                        other page unchanged, JOB_PROD and CTRL reach
                                        their own slot, page 3 and unmapped offsets
                                        answer SLVERR
Management page                         ID, INSTANCE, reset values, field masks, byte
                                        strobes, SLVERR offsets
Window edges, in each slot              Heap, bitmap, live-byte table, spill area, root
                                        array, SATB ring and SATB buffer window at the
                                        window base and limit and one granule outside,
                                        an empty root array and SATB window outside
Rings at the window edges               Outside: WINDOW, no descriptor read, ABORT
                                        request, FAULT the descriptor address, and no
                                        record with CPL_PROD unchanged when the
                                        completion ring is outside
Empty and inverted windows              Every job WINDOW with no read and no record
Both slots at once                      Split from the later go, a CTRL abort of slot 1
                                        drains while slot 0 holds a read and a
                                        write-back, waits for its own write-back, slot 0
                                        completes OK with its own counts
Split and the DONE flush                Split held until the flush has finished
First cycle after reset                 A read of page 1, of the management page and of
                                        page 0
Discovery registers                     Reset values, read-back masks and byte strobes
                                        of the five registers in each page, with the
                                        other page unchanged after every write, and
                                        0x0AC answering SLVERR
Discovery registers during a job        A write to each of the five ignored in the page
                                        of a running discovering job, in each slot, the
                                        context and ``RngDisc`` unchanged, the other
                                        page taking its writes, and every register
                                        open again after the completion
Discover flag in the descriptor check   Areas of 0, 100 and 65,535 blocks, an area
                                        ending at 2^48 (passes the check, then WINDOW)
                                        and one block past it (BAD_DESC), the same area
                                        with the flag clear (OK), and each of word 1
                                        bits 63:50 set alone (BAD_DESC)
Discovery area at the window edges      Inside, at the base, one block below it, ending
                                        at the limit, one block past it, a header
                                        block alone at the limit and just inside it,
                                        and an area outside with the flag clear
                                        (passes), in each slot
Context at load                         ``discover``, ``disc_base``, ``disc_blocks``,
                                        ``soft_clock`` and ``RngDisc`` of every job
                                        that loads, and an empty ``RngDisc`` for a job
                                        that does not discover
Abort causes                            Each cause of section 7, then DONE in the same
                                        cycle as a remote abort, a read fault, a link
                                        going down or a CTRL abort: one record with the
                                        abort's status, CPL_PROD advanced once, and
                                        STATUS bits 0, 1 and 4 clear after the record
List flush                              The record held while ``list_flush_done_i``
                                        alone is low, and a list beat or header block
                                        write fault after DONE ending the job with
                                        AXI_ERROR, its address in FAULT, no ABORT and
                                        no memory abort
======================================  ================================================

A read or write outside the slot's window, as the testbench last wrote it,
fails the test. The descriptor and window edge cases are queued and run from
one call site each, because the Verilator build inlines every task at each
of its call sites.

10.3 Results
------------

The test and the three proofs below were run on the current design. Seeds 3
to 8 of the test, the synthesis figure and the Verilator runs were made on
the build with reference discovery, before the STATUS and function repairs.

=================================================  ==================================
Run                                                Result
=================================================  ==================================
``make test ONLY=unit_job``                        2 of 2 pass, and seeds 3 to 8
                                                   by hand
``sby -f formal/job/desc_check.sby``               PASS, depth 10, 99 s
``sby -f formal/job/desc_window.sby``              PASS, depth 24, 402 s
``sby -f formal/job/job_requests.sby``             PASS, depth 20, 228 s
``make synth-units`` (``sbg_job``)                 16,357 cells, 3,659 registers,
                                                   +26 ps
Verilator build of ``tb_job``, seeds 1 and 2       2 of 2 pass
=================================================  ==================================

The Verilator runs used the build rule of ``make verilate`` and were started
by hand, outside the run pool.

Faults were planted in copies of the design to see that the checks catch
them. Dropping the write-back idle level from the abort drain fails the
two-slot case of the testbench. Passing an end that lies on the limit page
without being on its boundary fails the window edge cases and
``desc_window.sby`` (at step 6). Letting the sequencer fetch after a failed
ring check fails ``job_requests.sby`` with a read outside the window (at step
13). Dropping ``list_flush_done_i`` from the flush condition fails the list
flush case, and dropping the discovery end from the descriptor rules fails
the cases one block past 2^48.
