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
every other unit reads, counts the job's events and writes the completion
record. It issues at most one memory request at a time, because it reads one
descriptor and writes one record per job. The unit is split into the modules
listed below.

===================  ==========================================================
Module               Contents
===================  ==========================================================
``sbg_job``          Job sequence, abort causes, ring snapshot, context, ranges,
                     memory requests
``sbg_job_regs``     AXI4-Lite channels, register storage, read multiplexer,
                     interrupt
``sbg_job_check``    Descriptor rules and range ends on one shared adder
``sbg_job_count``    Event counters and the fault address
``sbg_job_add``      Two-stage adder, one for each ring sum and one shared by
                     the check
===================  ==========================================================

Every 48-bit or 64-bit add is split at its middle bit into two register
stages (``sbg_job_add``), and every wide compare is split into halves whose
results are combined one cycle later.

2 Register port
===============

Each of the AW, W and AR channels has a one-entry register. A write is
performed in the cycle in which both the address and the data registers are
full and the B channel is free, so AW and W may arrive in either order or
together. A read is performed when the AR register is full and the R channel
is free or being emptied, independently of any write. The port therefore
takes one write every two cycles and one read every two cycles. The ready
outputs are driven from a flop that is cleared by reset and set one cycle
after it, so no channel accepts a transfer in reset.

An address that is not in the register map, including any address that is not
a multiple of four, is answered with SLVERR and changes nothing. A write to a
read-only register is answered with OKAY and ignored. Byte strobes are applied
to each register's own value, so a partial write keeps the other bytes and the
read multiplexer serves only the R channel.
STATUS bits 2 and 3 (link up) read zero, because the link levels are not
ports of this unit.

JOB_CONS takes a host write only while the job sequence is idle, that is
with no job active, no descriptor fetch or check under way and no completion
pending. A completion and a host clear of IRQ_STATUS in the same cycle leave
the bit set.

3 Job sequence
==============

The job sequence is one state machine. Its states are listed below.

================  ==============================================================
State             Action
================  ==============================================================
``StIdle``        Starts a fetch when JOB_CONS differs from JOB_PROD and the
                  ring addresses have settled. Loads the tag and sequence
                  number from JOB_CONS and clears the counters.
``StFetch``       Offers the 64-byte read of the descriptor slot.
``StFetchData``   Stores both beats. A faulty or poisoned beat ends the job
                  with DESC_FAULT.
``StCheck``       Runs the descriptor check. A pass loads the job, and a
                  failure ends it with BAD_DESC.
``StRun``         Waits for DONE or an abort cause.
``StFlush``       After the flush pulse, waits for both flush-done levels and
                  an idle write path, two cycles in a row.
``StAbort``       Waits for idle reads and writes and the abort drain, two
                  cycles in a row.
``StRecord``      Offers the record write once the completion ring has room.
``StRecordWait``  Waits for the write path to go idle, which means the
                  record's response has arrived, then advances JOB_CONS and
                  CPL_PROD and sets IRQ_STATUS bit 0.
================  ==============================================================

The tag and sequence number are placed in the context when the fetch starts,
so ``ctx_o.tag`` already names the new job when ``abort_req_o`` pulses for a
rejected or faulty descriptor. The other context fields are read straight from
the descriptor register, which the fetch writes and nothing else. They change
while the next descriptor is fetched, when no job is active, and hold from
``job_load_o`` to the end of the job. ``job_active_o`` rises with that pulse.
A rejected or faulty descriptor pulses ``abort_req_o`` and goes straight to
the record, with no load and no other memory access. Because ``job_abort_o``
of an aborted job stays high until the next ``job_load_o``, the tag in
``ctx_o`` already names the next job during its fetch and check while the
abort is still high. A unit that must tell the two jobs apart in that window
keeps the tag it loaded (the termination detector does).
``StRecordWait`` ignores the cycle right after the write is accepted, because
the write path reports idle from the registered state of the memory unit.

The two-cycle conditions in ``StFlush`` and ``StAbort`` cover a unit whose
done or idle level lags its last request by one cycle. The cycle of the flush
pulse itself is not counted.

4 Descriptor check
==================

The check runs once per job. It starts one cycle after the last descriptor
beat has been stored and takes ten cycles. The descriptor register is held still through the
check. The rules are evaluated in two stages. The six range ends (heap device
and host-virtual ends, spill area, root array, bitmap, live-byte table) share
one 64-bit two-stage adder and are issued one per cycle, so the table sizes of
stage 2 are ready when the bitmap and live-byte sums are issued. The steps are
listed below.

=====  ========================================================================
Cycle  Work
=====  ========================================================================
1      Reserved bits, alignments, limit nonzero and at most 2^40, spill size
       nonzero, TAMS against the limit in halves, table line counts
2      Rule results combined, bitmap and live-byte table sizes
1-6    One range end issued to the adder per cycle
3-8    Range end registered, host-virtual end reduced to its bound
9      Every end at or below 2^48, and the host-virtual end at or below 2^64
=====  ========================================================================

The end registers hold until the next check and serve as the limits of the
job's ranges.

An end at or below 2^48 is tested as bit 48 clear, or bit 48 set with bits
47:0 clear, so a 1 TiB heap ending exactly at 2^48 is accepted. The bitmap
size is ``ceil(limit / 8192) * 64`` bytes and the live-byte table size is
``ceil(limit / 2^24) * 64`` bytes, which equals the table size of the
interface specification rounded up to 64. The root array end is taken from
its first line and rounded up to a whole line, which accepts and rejects the
same descriptors as the exact end, because 2^48 is a multiple of 64.

5 Ranges
========

The range of each class (``ranges_o``) is set as listed below. A limit is the
first byte past the range.

================  =================================  ==========================================
Class             Base                               Limit
================  =================================  ==========================================
``RngHeap``       Heap device base                   Base plus the heap limit
``RngBitmap``     Bitmap base                        Base plus the bitmap size
``RngLive``       Live-byte table base               Base plus the table size
``RngSpill``      Spill base                         Base plus 64 times the block count
``RngRoot``       Root base rounded down to 64       Root end rounded up to 64
``RngJobRing``    JOB_BASE                           Base plus 64 times the slot count
``RngCplRing``    CPL_BASE                           Base plus 32 times the slot count
``RngSatbRing``   SATB_BASE rounded down to 32       Ring end rounded up to 32
``RngSatbBuf``    Window base rounded down to 64     Window end rounded up to 64, with the
                                                     exact edge bits in bits 3:0
================  =================================  ==========================================

The bases of the job's five ranges come from the context, and the limits from
the end registers of the check, so both hold from the load to the end of the
job. The root array, the SATB ring and the SATB window are widened to the
read size, because the ingest unit reads whole lines and 32-byte beats, and
the memory unit's guard checks every request for containment. The ingest
unit checks each SATB buffer against the exact window, so the window limit
also carries bits 5:4 of the exact base (in bits 3:2) and of the exact end (in
bits 1:0). A line-sized request cannot tell these bits from zero, because its
end is a multiple of 64. The ring and window ranges follow the registers two
to four cycles late through the adders.

The job and completion ring bases and sizes are copied into snapshot
registers while the sequence is idle and frozen from the start of a fetch to
the end of the completion. The slot addresses and both ring ranges are
computed from the snapshot, so a request and the range that the memory unit
checks it against always agree. After any write to a ring register, and after
every completion, a fetch waits three cycles for the adders to settle. The
host must keep both rings below 2^48.

6 Abort causes
==============

An abort cause is taken in ``StRun``, and a memory fault also in ``StFlush``,
because a failed flush write leaves the bitmap invalid. Causes that arrive in
the same cycle are ranked as listed below, and the first cause of a job
decides its status.

====  =================================  ==============  ============================
Rank  Cause                              Status          Fault address
====  =================================  ==============  ============================
1     ``mem_fault_valid_i``              AXI_ERROR,      ``mem_fault_i.addr``
                                         POISON or
                                         RANGE_FAULT
2     ``stack_overflow_i``               SPILL_FULL      Spill base
3     ``satb_fault_valid_i``             BAD_SATB        ``satb_fault_addr_i``
4     CTRL abort                         HOST_ABORT      0
5     ``term_abort_i``                   REMOTE_ABORT    0
====  =================================  ==============  ============================

Every cause except a remote abort pulses ``abort_req_o``. An abort cause in
the same cycle as DONE wins. A CTRL abort written during the fetch or the
check is kept and applied in the first cycle of the job. ``job_abort_o``
rises with the cause and stays high until the next load. DONE and abort
causes are ignored while no job is running.

``mem_abort_o`` is the abort as the memory unit sees it. It is high only in
``StAbort``, so the memory unit drops requests and frees its read tags while
the abort drains, and then passes the completion record and the next
descriptor fetch although ``job_abort_o`` is still high.

7 Counters and record
=====================

The counters clear when a fetch starts, which covers both a load and a
rejected descriptor. They count only while the job runs, flushes or aborts,
so the record does not change while it is offered. The bad-reference count
adds both inputs in one cycle. The first bad reference is kept in FAULT unless
an abort cause has written its own address, and an abort cause always
overwrites it. The 64-bit byte count adds the low 32 bits in one cycle and the
carry with the high bits in the next, so CNT_BYTES settles two cycles after
the last statistic.

The record is the ``cpl_record_t`` of the package, written as one 32-byte
beat with all 32 strobes set. The ring is full while CPL_PROD minus CPL_CONS
is at least the slot count. The difference is taken in 16-bit halves a cycle
apart, so the record follows a CPL_CONS write after two cycles. Once offered, the write stays
valid until it is accepted.

8 Area and timing
=================

The unit synthesis estimate (ASAP7 slow corner, clock constraint only, the
unit synthesized alone) is given below.

===============  ======  =========  =================
Build            Cells   Registers  Slack at 1,739 ps
===============  ======  =========  =================
Earlier build    12,513  3,418      -10 ps
Current build    9,929   2,553      18 ps
===============  ======  =========  =================

The figures come from ``/tmp/sbg_unit_synth.sh job build/<name>/job`` run from
the repository root. The synthesis trades spare time for area, so the slack
stays small at any size. The largest remaining parts are the register file
and its read multiplexer, the descriptor register, the seven ring adders and
the counters.

9 Verification
==============

9.1 Proofs
----------

The proofs are listed below. Both are bounded model checks, and the
properties are also concurrent assertions in ``sbg_job``, so the testbench
checks them too.

================================  =========================================================
Proof                             Property
================================  =========================================================
``formal/job/desc_check.sby``     The check accepts a descriptor exactly when a reference
                                  written in the harness with full-width arithmetic does,
                                  and every range end equals the reference sum. Depth 16,
                                  enough for the ten-cycle check started in any of the
                                  first cycles after reset.
``formal/job/job_requests.sby``   Every read lies in the job ring range and every write in
                                  the completion ring range, and the record is offered only
                                  after flush done and idle writes held two cycles, after a
                                  drained abort, or for a job that never loaded. Depth 36,
                                  enough for a register write, a fetch, the ten-cycle
                                  check, a job and its record.
================================  =========================================================

The request proof leaves every input free except the order of read beats,
and assumes that both rings end at or below 2^48. The check proof takes about
a minute and the request proof about seven. The counters and the event
inputs are not part of it.

9.2 Testbench
-------------

``dv/unit/job/tb_job.sv`` drives the register port with random channel order
and backpressure, answers descriptor reads and record writes with random
latency, and injects read errors and poison on either descriptor beat. It
checks reset values, SLVERR on unmapped and misaligned offsets, register
widths and byte strobes, every descriptor rule at both sides of each boundary
(limit zero, 16, 2^40 and past it, TAMS at and past the limit, heap,
host-virtual, bitmap, live-byte table, spill and root ends at and past the
top of the address space, alignments in both reference modes, reserved bits)
and 30 descriptors with one random bit flipped, against a reference in the
testbench. It also checks the record of every job, each abort cause with a
later cause and DONE ignored, the held record on a full completion ring, the
interrupt only after the record's write response, the JOB_CONS rules, and a
reset in mid-job with a register read in the first cycle after it.

The commands are listed below.

=================================================================  ============
Command                                                            Result
=================================================================  ============
``sby -f formal/job/desc_check.sby``                               PASS
``sby -f formal/job/job_requests.sby``                             PASS
Simulator, ``dv/unit/job/tb.f``, top ``tb_job``, seed 1            TEST PASSED
Verilator 5.052 ``--binary --timing --assert``, same file list     TEST PASSED
=================================================================  ============
