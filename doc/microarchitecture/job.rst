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
``sbg_job``          Job sequence, abort causes, ring snapshot, ring sums,
                     context, ranges, memory requests
``sbg_job_regs``     AXI4-Lite channels, register storage, read multiplexer,
                     doorbell flag, interrupt
``sbg_job_check``    Descriptor rules and range ends
``sbg_job_count``    Event counters and the fault address
``sbg_job_add``      Two-cycle adder for operands that hold still
===================  ==========================================================

Every sum of the unit has operands that change only between jobs: the ring
registers, their snapshot, JOB_CONS, CPL_PROD and the descriptor register.
``sbg_job_add`` therefore stages no operands. It registers the low half and
its carry, and adds the high half a cycle later from the same inputs, so its
sum is right two cycles after the last change of an operand. Where the high
half of the second operand is zero, the high half is an increment of the
first operand and is left combinational (``HighFlops`` cleared), which saves
its flops. Every wide compare is split into halves whose results are combined
one cycle later.

2 Register port
===============

Each of the AW, W and AR channels has a one-entry register. A write is
performed in the cycle in which both the address and the data registers are
full and the B channel is free, so AW and W may arrive in either order or
together. A read is performed when the AR register is full and the R channel
is free or being emptied, independently of any write. The port therefore
takes one write every two cycles and one read every two cycles. The ready
outputs are driven from a flop that is cleared by reset and set one cycle
after it, so no channel accepts a transfer in reset, and no ready depends on
the other side of the port in the same cycle.

An address that is not in the register map, including any address that is not
a multiple of four, is answered with SLVERR and changes nothing. A write to a
read-only register is answered with OKAY and ignored. Byte strobes are applied
to each register's own value, so a partial write keeps the other bytes. The
read value is selected from the held AR address by one multiplexer and
registered in the R channel. The B and R channels register one error bit each,
from which OKAY or SLVERR is formed. Every status code fits in four bits, so
the job status and LAST_STATUS store only those, with the bitmap valid flag
beside them.
STATUS bits 2 and 3 show the egress and ingress link levels
(``egress_up_i`` and ``ingress_up_i``).

JOB_CONS takes a host write only while the job sequence is idle, that is
with no job active, no descriptor fetch or check under way and no completion
pending. A completion and a host clear of IRQ_STATUS in the same cycle leave
the bit set.

A doorbell flag gates the descriptor fetch. A JOB_PROD write sets it and a
JOB_CONS write taken while idle clears it, and reset clears it. The host can
therefore set JOB_CONS and JOB_PROD to the same index after a reset without a
fetch between the two writes, and the next JOB_PROD write rings the doorbell.

3 Job sequence
==============

The job sequence is one state machine. Its states are listed below.

================  ==============================================================
State             Action
================  ==============================================================
``StIdle``        Starts a fetch when the doorbell flag is set, JOB_CONS
                  differs from JOB_PROD and the ring sums have settled. Loads
                  the sequence number from JOB_CONS and clears the counters.
``StFetch``       Offers the 64-byte read of the descriptor slot.
``StFetchData``   Stores both beats and tests their reserved bits. A faulty or
                  poisoned beat ends the job with DESC_FAULT.
``StCheck``       Runs the descriptor check. A pass loads the job, and a
                  failure ends it with BAD_DESC.
``StRun``         Waits for DONE or an abort cause.
``StFlush``       After the flush pulse, waits for both flush-done levels and
                  idle reads and writes, two cycles in a row. A memory fault
                  marks the job but does not end the flush.
``StAbort``       Waits for idle reads and writes and the abort drain, two
                  cycles in a row.
``StRecord``      Offers the record write once the completion ring has room.
``StRecordWait``  Waits for the write path to be idle on two cycles in a row,
                  which means the record's response has arrived, then
                  advances JOB_CONS and CPL_PROD and sets IRQ_STATUS bit 0.
================  ==============================================================

The tag, the low eight bits of JOB_CONS, is registered when the fetch starts,
so ``ctx_o.tag`` already names the new job when ``abort_req_o`` pulses for a
rejected or faulty descriptor. The tag register keeps the tag of the last job
after its completion, for the STATUS register. ``ctx_o.seq`` is JOB_CONS
itself, which holds still from the fetch to the completion. The other context
fields are read straight from the descriptor register, which the fetch writes
and nothing else. They change while the next descriptor is fetched, when no
job is active, and hold from ``job_load_o`` to the end of the job.
``job_active_o`` rises with that pulse. A rejected or faulty descriptor pulses
``abort_req_o`` and goes straight to the record, with no load and no other
memory access. Because ``job_abort_o`` of an aborted job stays high until the
next ``job_load_o``, the tag in ``ctx_o`` already names the next job during
its fetch and check while the abort is still high. A unit that must tell the
two jobs apart in that window keeps the tag it loaded (the termination
detector does).

``StRecordWait`` ignores the cycle right after the write is accepted, because
the write path reports idle from the registered state of the memory unit. The
second idle cycle lets a fault on the record's write that arrives a cycle
after the idle level still reach LAST_STATUS. The two-cycle conditions in
``StFlush`` and ``StAbort`` cover a unit whose done or idle level lags its
last request by one cycle. The cycle of the flush pulse itself is not counted.

4 Descriptor check
==================

The check runs once per job. It starts one cycle after the last descriptor
beat has been stored and takes five cycles, during which the descriptor
register holds still. The reserved bits of each beat are tested as the beat
arrives, and the check receives the result as one flag. The descriptor
register therefore stores only the bits below the reserved field of each
word (93 bits fewer), and the check reads the reserved bits as zero. The
other rules are evaluated in one register stage. Each of the range ends has
its own adder that follows the descriptor register, so the ends settle three
cycles after the last beat, and the result is taken in the fourth cycle. The
steps are listed below.

=====  ========================================================================
Cycle  Work
=====  ========================================================================
1      Alignments, limit nonzero and at most 2^40, spill size nonzero, TAMS
       against the limit in halves, root array line count, low halves of the
       range ends
2      High halves of the heap and bitmap ends, host-virtual carry and zero
       test, low half of the root end
3      High half of the root end
4      Every end at or below 2^48, the host-virtual end at or below 2^64, rules
       combined with the reserved flag
5      ``done_o`` and ``ok_o``
=====  ========================================================================

The ends of the bitmap, the live-byte table, the spill area and the root
array are added in 64-byte units. The bitmap size is ``ceil(limit / 8192) *
64`` bytes and the live-byte table size is ``ceil(limit / 2^24) * 64`` bytes,
which equals the table size of the interface specification rounded up to 64.
Both are formed as the line count of the limit with the rounding as the carry
in. Bits 5:0 of these bases pass to the end unchanged, and they are zero in
any descriptor that passes. The root array end is taken from its first line
and rounded up to a whole line, which accepts and rejects the same
descriptors as the exact end, because 2^48 is a multiple of 64. The
host-virtual end can pass 2^64 only when bits 63:41 of the base are all ones,
so only the carry and the zero test of the low 41 bits are kept.

An end at or below 2^48 is tested as bit 48 clear, or bit 48 set with bits
47:0 clear, so a 1 TiB heap ending exactly at 2^48 is accepted. The end sums
serve as the limits of the job's ranges and hold until the next descriptor
is fetched.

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
the check, so both hold from the load to the end of the job. The root array,
the SATB ring and the SATB window are widened to the read size, because the
ingest unit reads whole lines and 32-byte beats, and the memory unit's guard
checks every request for containment. The ingest unit checks each SATB buffer
against the exact window, so the window limit also carries bits 5:4 of the
exact base (in bits 3:2) and of the exact end (in bits 1:0). A line-sized
request cannot tell these bits from zero, because its end is a multiple of
64. The window end is summed in 16-byte units and rounded up to a line as it
leaves the unit. In 32-byte units the SATB ring spans ``2^(SATB_SIZE-1)``
plus bit 4 of its base, or one unit for a one-entry ring. The ring and window
ranges follow the registers two cycles late.

The job and completion ring bases and sizes are copied into snapshot
registers while the sequence is idle and frozen from the start of a fetch to
the end of the completion. The snapshot holds the bases from bit 6 and bit 5
up, because the ring registers store no lower bits. The slot addresses and both ring ranges are
summed from the snapshot in 64-byte and 32-byte units, so a request and the
range that the memory unit checks it against always agree. After any write
to a ring register, and after every completion, a fetch waits three cycles
for the sums to settle. The slot address is the descriptor address of the
fetch and the fault address of a rejected descriptor, because neither the
snapshot nor JOB_CONS moves outside ``StIdle``. The host must keep both rings
below 2^48.

6 Abort causes and late faults
==============================

An abort cause is taken only in ``StRun``. Causes that arrive in the same
cycle are ranked as listed below, and the first cause of a job decides its
status.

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

Every cause except a remote abort pulses ``abort_req_o``, which makes the
termination detector send ABORT. An abort cause in the same cycle as DONE
wins. A CTRL abort written during the fetch or the check is kept and applied
in the first cycle of the job. ``job_abort_o`` rises with the cause and stays
high until the next load. DONE and abort causes are ignored while no job is
running.

Once DONE is taken, ``abort_req_o`` and ``job_abort_o`` stay low for the rest
of the job. A CTRL abort, ``term_abort_i``, a full spill area or a bad SATB
buffer is ignored. The faults that still count are listed below.

===================================  =================================================  ======================
Fault                                Effect                                             Fault address
===================================  =================================================  ======================
Memory fault in ``StFlush``          The first one sets its status (AXI_ERROR for       The first fault's
                                     SLVERR or DECERR). The flush, the idle reads and   ``mem_fault_i.addr``
                                     writes and the record follow as for a good job.
Write fault in ``StRecordWait``      AXI_ERROR in LAST_STATUS, bitmap valid clear,      Record address
                                     both indexes advance and IRQ_STATUS is set as
                                     for a good write.
===================================  =================================================  ======================

The record is the only write outstanding in ``StRecordWait``, so a write
fault there belongs to it. The record in memory still holds the status that
was written, and LAST_STATUS and FAULT hold the outcome.

``mem_abort_o`` is the abort as the memory unit sees it. It is high only in
``StAbort``, so the memory unit drops requests and frees its read tags while
the abort drains, and then passes the completion record and the next
descriptor fetch although ``job_abort_o`` is still high. It is never raised
after DONE. It comes straight from a flop, set from the next state, because
it fans out across the memory unit's tag logic.

7 Counters and record
=====================

The counters clear when a fetch starts, which covers both a load and a
rejected descriptor. They count only while the job runs, flushes or aborts,
so the record does not change while it is offered. The counting states are
decoded from the next state into a flop. A spill is reported in the cycle its
block write is taken, behind the memory port's ready, so it is registered
and counted a cycle later. The bad-reference count adds both inputs in one
cycle. The first bad reference is kept in FAULT unless
a fault has written its own address, and an abort cause always overwrites it.
The 64-bit byte count adds the low 32 bits in one cycle and the carry with the
high bits in the next, so CNT_BYTES settles two cycles after the last
statistic.

The record is the ``cpl_record_t`` of the package, written as one 32-byte
beat with all 32 strobes set. Because CPL_PROD never runs more than a ring
ahead of CPL_CONS, the ring is full when the two differ and agree in their
low CPL_SIZE bits. The test is registered, so the record follows a CPL_CONS
write after one cycle. Once offered, the write stays valid until it is
accepted.

8 Area and timing
=================

The unit figures below are from ``make synth-units`` (ASAP7 slow corner,
synthesis wire estimate, the unit synthesized alone with 30% of the clock at
its ports). The earlier build is the one before the changes of this section.

===============  ======  =========  =================
Build            Cells   Registers  Slack at 1,739 ps
===============  ======  =========  =================
Earlier build    9,903   2,553      17 ps
Current build    7,870   1,622      43 ps
===============  ======  =========  =================

The changes are listed below.

* The adders stage no operands, and where the high half is an increment it
  has no flops. The separate end registers of the check, its shared adder
  and its six-way operand multiplexer are gone, because the sum registers
  of the 11 adders hold the range limits and slot addresses themselves.
* The check follows the descriptor register with its own adders and takes
  five cycles instead of ten, and the reserved bits are tested on arrival.
* The descriptor address register is gone, because the slot sum holds it.
* The completion ring full test compares the indexes instead of subtracting
  them.
* The register bits that synthesis found constant or unread are not
  stored: the reserved descriptor bits, the sequence number above the tag
  (JOB_CONS holds it during the job), the low bits of the ring base snapshot, the high bits of the status codes
  and the low bit of each response code.

The synthesis trades spare time for area, so the slack stays small at any
size. About 700 of the cells are buffers at the unit's ports, most of them
on constant bits of the write request and on range bits that two ports
share, and they do not appear in the instance.

The paths of the unit that were fixed are listed below. The unit paths are
from ``make synth-units``, and the instance paths from a synthesis of
``sbg_top`` with the same libraries and constraints, with the other units as
they stood.

========  =====================================  ===================================  =======  =======
Scope     Start                                  End                                  Before   After
========  =====================================  ===================================  =======  =======
Unit      ``u_check.issue_sum_q``                ``u_check.u_add.low_sum_q[31]``      17 ps    gone
Instance  ``m_axi_wready_i``                     ``u_job.u_count.spills_q[31]``       -113 ps  gone
Instance  ``u_job.state_q``                      ``u_job.u_count.objects_q[31]``      -14 ps   27 ps
========  =====================================  ===================================  =======  =======

The latest path of the unit alone now runs from the SATB window sum through
its round-up to a line to ``ranges_o`` (43 ps). In the instance the
latest path that starts in the unit runs from ``mem_abort_q`` through the
memory unit's read tag release to ``u_mem.u_rd.in_use_q`` (-126 ps). Its
logic lies in the memory unit.

9 Verification
==============

9.1 Proofs
----------

The proofs are listed below. Both are bounded model checks, and the
properties are also concurrent assertions in ``sbg_job`` and
``sbg_job_check``, so the testbench checks them too.

================================  =========================================================
Proof                             Property
================================  =========================================================
``formal/job/desc_check.sby``     The check accepts a descriptor exactly when a reference
                                  written in the harness with full-width arithmetic does,
                                  and every range end equals the reference sum. Depth 10,
                                  enough for the five-cycle check started in any of the
                                  first five cycles after reset.
``formal/job/job_requests.sby``   Every read lies in the job ring range and every write in
                                  the completion ring range, the record is offered only
                                  after flush done and idle writes held two cycles, after a
                                  drained abort, or for a job that never loaded, and no
                                  abort is requested or raised after DONE. Depth 36,
                                  enough for a doorbell write, a fetch, the check, a job
                                  and its record.
================================  =========================================================

The request proof leaves every input free except the order of read beats,
and assumes that both rings end at or below 2^48. On a loaded machine the
check proof took 121 s (66 s of processor time) and the request proof 155 s
(117 s). The counters and the event
inputs are not part of it. The reserved flag is formed in the check harness
from the held descriptor, as the job unit forms it from the beats.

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

The outcomes of write faults and late aborts are checked as listed below.

===========================================  ================================================
Case                                         Checked
===========================================  ================================================
Write fault while running (three jobs)       A bitmap, a spill and a live-byte address each
                                             give AXI_ERROR, an ABORT request, the write
                                             address in the record and FAULT, and bitmap
                                             valid clear
Two write faults during the flush            No ABORT and no memory abort, the flush and the
                                             write responses waited for, AXI_ERROR with the
                                             first address
Record write fault (two jobs)                With the idle level and one cycle after it:
                                             IRQ_STATUS set, LAST_STATUS AXI_ERROR with bitmap
                                             valid clear, FAULT the record address, CPL_PROD
                                             and JOB_CONS advanced, next job normal
ABORT message or CTRL abort after DONE       Ignored, record OK
JOB_CONS then JOB_PROD after a reset         No fetch before the doorbell, the doorbell
                                             fetches the slot of that index
===========================================  ================================================

The commands are listed below.

=================================================================  ============
Command                                                            Result
=================================================================  ============
``make test ONLY=unit_job``                                        2 of 2 pass
``sby -f formal/job/desc_check.sby``                               PASS
``sby -f formal/job/job_requests.sby``                             PASS
Verilator 5.052 ``--binary --timing --assert`` on ``tb.f``         TEST PASSED
=================================================================  ============
