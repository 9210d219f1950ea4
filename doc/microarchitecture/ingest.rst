.. ============================================================================
.. ingest.rst : root and SATB ingest microarchitecture
.. ============================================================================

=====================
Root and SATB ingest
=====================

1 Design
========

The ingest unit (``sbg_ingest``) reads the job's root array and then every
SATB buffer handed over through the SATB ring, and passes their references to
the filter one per cycle. Both sources are turned into the same form, a range
of whole 64-byte lines with a first and a last byte, and one line stream
(``sbg_ingest_stream``) reads every range. The unit is split into the modules
listed below.

=======================  ======================================================
Module                   Contents
=======================  ======================================================
``sbg_ingest``           Root start, SATB entry fetch, range pipeline, read
                         request register, idle
``sbg_ingest_stream``    Line reads, two slots, line buffer, reference output
=======================  ======================================================

The root array is taken as the first range one cycle after ``job_load_i``.
An empty root array marks the roots done at once. SATB entries are fetched
after the root range has entered the range pipeline, so root references always
leave first.

2 Range pipeline
================

A range is described by its device address and its reference count. Four
register stages turn it into a first line, a line count, the first byte in the
first line and the end byte in the last line, and check a SATB buffer against
the window. The stages are listed below.

=====  =========================================================================
Stage  Work
=====  =========================================================================
0      Range taken from the root context or from an entry response
1      Byte count from the reference size, alignment, low halves of the end
       address and of the span from the first line, window base compare
       halves
2      High halves, window base result
3      Window limit compare halves, line count, last end byte
=====  =========================================================================

A range that passes is placed in a one-entry register until the line stream
takes it. A SATB buffer that is not aligned to the reference size, starts
below the window base or ends past the window limit pulses
``satb_fault_valid_o`` with the address of its ring entry and stops the SATB
fetch until the next load. A buffer with a count of zero must still lie in
the window.

The window is taken from ``ranges_i[RngSatbBuf]``, which the job unit widens
to whole lines and marks with bits 5:4 of the exact base and end in its limit
bits 3:0. Two register stages rebuild the exact window from it: the base gets
its bits 5:4 back, and the end is the line end when its bits are zero, or one
line less with its bits 5:4 set otherwise. The root array is not checked again, because the descriptor check
has covered it.

3 SATB entries
==============

One entry is fetched at a time, when the job is active, the fetch index
differs from SATB_PROD, and the range pipeline and its output register are
empty. The entry address is ``SATB_BASE + 16 * (index mod 2^SATB_SIZE)``,
computed over two cycles, and the entry is read as the aligned 32-byte beat
that holds it (id 2). The fetch index then advances. An entry read that ends
in an error or poison stops the SATB fetch, because the job aborts on the
memory fault. Entries are fetched while the stream still reads earlier
buffers, so the next buffer is usually ready when the stream frees up.

SATB_CONS (``satb_cons_o``) advances when the last line of a buffer has been
taken out of the line buffer. A buffer with a count of zero advances it only
when no line of an earlier range is outstanding, so SATB_CONS still counts
buffers in ring order. The fetch index and SATB_CONS clear at load.

4 Line stream
=============

The stream issues the lines of a range in order, one per cycle, into two
slots that are used round-robin. The slot number is the read id, so each
slot has one read in flight at most and two lines can be in flight together.
At a 130-cycle round trip this carries about one byte per cycle, an eighth of
a 64-bit reference per cycle, which is enough for the roots and SATB buffers
of a job. Two reads keep the ingest well inside the 22 tags that it shares
with the scanner. The slot count is a local parameter, and the line buffer
grows with it.
The low 18 bits of the line address are incremented directly, and the high
bits take a copy incremented one cycle earlier when the low bits wrap. For
that copy to be valid the first line of a range waits one cycle.

Responses may return in any order across ids. Each beat is written into a
line buffer of four 256-bit words (``sbg_ram_1r1w``, flops at this size) at
its slot and beat, and marked present. The slots are emptied in issue order.
For the slot at the head, each beat in turn is read from the line buffer when
it is present, with the references it holds given by the slot's first and end
bytes. A beat outside the range, or one that arrived with an error or poison,
is skipped without a read. A slot is freed after its second beat has been
handled, so a late beat can never land in a reused slot.

The read register of the line buffer is the output. It keeps the beat until
the next read, and a head register holds the indexes of the beat's first and
last reference. The reference index is the first index plus an offset that
counts transfers. The next beat is read in the cycle that the last reference
of the current one is taken, so its data is there in the following cycle. A
64-bit reference is one quarter of a beat, and a compressed one is one eighth
of it, zero-extended. A full beat of four or eight references leaves at one
per cycle with no gap, and the first and last beats of a range may be
partial.

5 Requests, abort and idle
==========================

Entry and line requests share one request register. An entry request takes
precedence, and the register is reloaded only when it is empty or its request
is taken. A line request names ``RngRoot`` or ``RngSatbBuf`` by the range
being issued.

``job_load_i`` and ``job_abort_i`` clear every slot, the output beat, the range
pipeline, the request register and the entry fetch. During an abort no
request is made and the reference output is low. ``rd_rsp_ready_o`` is always
high.

``idle_o`` is high when the roots are done, the SATB ring is closed, SATB_CONS
equals SATB_PROD, and no entry, range, slot, output beat or request is held.
It is low in the cycle of ``job_load_i``. A SATB_PROD advance after the close
lowers it again until the new entries have been read.

6 Area and timing
=================

The unit synthesis estimate (ASAP7 slow corner, clock constraint only, the
unit synthesized alone) is given below.

=======================  ======  =========  =================
Build                    Cells   Registers  Slack at 1,739 ps
=======================  ======  =========  =================
Four slots, beat queue   13,015  3,863      58 ps
Two slots, no queue      7,901   2,268      62 ps
=======================  ======  =========  =================

The figures come from ``/tmp/sbg_unit_synth.sh ingest build/<name>/ingest``
run from the repository root. The line buffer of 1,024 bits and its read
register are the largest part left.

7 Verification
==============

7.1 Proofs
----------

The harness ``fv_ingest`` answers reads in any order, one beat per cycle,
and lets loads, aborts, filter backpressure, SATB_PROD and the close change
at any time. The proofs are listed below. Both are bounded model checks.

====================================  ======================================================
Proof                                 Property
====================================  ======================================================
``formal/ingest/ingest_reads.sby``    Every read lies in the root array, the SATB ring or
                                      the SATB window, each widened to the read size, and
                                      carries the matching range class, for any line and
                                      entry contents. Depth 20, and the first SATB buffer
                                      line can be requested at step 15.
``formal/ingest/ingest_order.sby``    With the roots alone and each line word tagged with
                                      its address, the root references leave in order, each
                                      exactly once, and ``idle_o`` is never high before the
                                      last one has left. Depth 24 with up to six roots in
                                      either mode, and such a job can reach idle at step 20.
====================================  ======================================================

The read proof takes about two minutes and the order proof about ten, so the
order proof belongs with the slower formal runs. The order of SATB buffer references and
the SATB_CONS rules are left to the testbench. The range and order properties are also concurrent assertions in
``sbg_ingest``.

7.2 Testbench
-------------

``dv/unit/ingest/tb_ingest.sv`` runs root arrays of 0 to 1,000 references at
many alignments in both modes, arrays that cross a 16 MiB boundary of the
line address, and one of 65,535 references. It runs SATB
jobs with one to twenty buffers of 0 to 300 references, ring sizes of two to
eight slots so the ring wraps, and the close at a random point, under three
settings of filter backpressure and memory latency, with responses returned
out of order. Bad entries (misaligned, below the window, past its end, far
outside) must fault with the entry address and stop all reads once the abort
follows, while buffers on the window edges pass. It also covers an abort in
mid-stream followed by a clean job, a poisoned line, and a reset in
mid-stream with a job loaded in the first cycle after it. Every reference is
compared with the expected sequence, ``idle_o`` is checked every cycle, and
no buffer line may be answered after SATB_CONS has passed every entry that
holds it.

The commands are listed below.

===================================================================  ============
Command                                                              Result
===================================================================  ============
``sby -f formal/ingest/ingest_reads.sby``                            PASS
``sby -f formal/ingest/ingest_order.sby``                            PASS
Simulator, ``dv/unit/ingest/tb.f``, top ``tb_ingest``, seed 1        TEST PASSED
Verilator 5.052 ``--binary --timing --assert``, same file list       TEST PASSED
===================================================================  ============
