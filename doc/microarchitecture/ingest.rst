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
``sbg_ingest``           Root start, SATB entry fetch, range check, read
                         request selection, idle
``sbg_ingest_stream``    Line reads, two slots, line buffer, reference output
``sbg_flop_ram``         Line buffer storage with a combinational read (common)
=======================  ======================================================

The root array is taken as the first range one cycle after ``job_load_i``.
An empty root array marks the roots done at once. SATB entries are fetched
after the root range has been handed to the line stream, so root references
always leave first.

No ready of another unit passes through more than one register stage here.
The memory unit's ready (``rd_req_ready_i``) reaches only the entry state and
the issue registers of the line stream, which drive the request directly.
The filter's ready (``ref_ready_i``) reaches only the reference index, the
consume pointer and the slot flags of the line buffer, whose open beat drives
the reference directly. Neither ready reaches an output of the unit.

2 Range check
=============

A range is described by its device address and its reference count. One
range is checked at a time. Its base and byte count are held in one register
set from the take to the handoff to the line stream, and the check stages
follow that copy without enables. The byte count is a multiple of four
bytes, so the register keeps bits 34:2 of it. The stages are listed below.

=====  =========================================================================
Stage  Work
=====  =========================================================================
0      Range taken from the root context or from an entry response, byte
       count from the reference size
1      Alignment, window base compare halves, low half of the padded buffer
       end added and compared with the window's line end, low bits of the
       span from the first line
2      Window base result, high half of the padded end added with the carry
       and compared, result
=====  =========================================================================

A range that passes waits in the held registers until the line stream takes
it. The line count and the end byte of the last line are formed from the
held registers as the stream takes them. A SATB buffer that is not aligned to
the reference size, starts below the window base or ends past the window
limit pulses ``satb_fault_valid_o`` with the address of its ring entry and
stops the SATB fetch until the next load. A buffer with a count of zero must
still lie in the window.

The window is taken from ``ranges_i[RngSatbBuf]``, which the job unit widens
to whole lines and marks with bits 5:4 of the exact base and end in its limit
bits 3:0. The exact base is the widened base with its bits 5:4 restored. The
exact end is not rebuilt. Instead the gap between it and the line end (0, 16,
32 or 48 bytes) is added to the buffer end, which is then compared with the
line end. The low half of the end adds three terms, so its carry can be two.
The root array is not checked again, because the descriptor check has covered
it.

3 SATB entries
==============

One entry is fetched at a time, when the job is active, the fetch index
differs from SATB_PROD, and no range is being checked or waiting for the
stream. The entry address is ``SATB_BASE + 16 * (index mod 2^SATB_SIZE)``,
computed in halves over two cycles into the entry address register, and the
entry is read as the aligned 32-byte beat that holds it (id 2). The register
map gives SATB_BASE in 16-byte units, so the register holds bits 47:4 of the
entry address and the adder starts at bit 4. The fetch
index then advances. An entry read that ends in an error or poison stops the
SATB fetch, because the job aborts on the memory fault. Entries are fetched
while the stream still reads earlier buffers, so the next buffer is usually
ready when the stream frees up.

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
grows with it. The low 18 bits of the line address are incremented on each
issue. When they wrap, the next line waits one cycle while the high bits are
incremented.

Responses may return in any order across ids. Each beat is written into a
line buffer of four 256-bit words (``sbg_flop_ram``) at its slot and beat,
and marked present. The slots are emptied in issue order. The beat at the
head is opened when it is present and no beat is open, with the indexes of
its first and last reference taken from the slot's first and end bytes. A
beat outside the range, or one that arrived with an error or poison, is
stepped over without opening. The open beat is read in place through the
buffer's read multiplexer, so it has no copy. The reference index counts
transfers from the first index, and the beat is stepped once its last
reference is taken. A slot is freed after its second beat has been stepped,
so a late beat can never land in a reused slot.

A 64-bit reference is one quarter of a beat, and a compressed one is one
eighth of it, zero-extended. A beat of four or eight references leaves at one
per cycle, with one idle cycle between beats while the next one is opened,
and the first and last beats of a range may be partial. The gap does not
limit the unit, which is bound by the two reads in flight.

5 Requests, abort and idle
==========================

The request is selected from the entry state or the line stream, with no
register of its own. An entry request takes precedence, except over a line
that has been offered and not yet taken, which keeps the port until it is
taken, so an offer never changes under a stall. A line request names
``RngRoot`` or ``RngSatbBuf`` by the range being issued.

``job_load_i`` and ``job_abort_i`` clear every slot, the open beat, the range
check, the line hold and the entry fetch. During an abort no request is made
and the reference output is low. ``rd_room_o`` is always high, because every beat is taken when it arrives.

``idle_o`` is high when the roots are done, the SATB ring is closed, SATB_CONS
equals SATB_PROD, and no entry, range, slot or open beat is held. It is low in
the cycle of ``job_load_i``. A SATB_PROD advance after the close lowers it
again until the new entries have been read.

6 Area and timing
=================

The unit figures below are from ``make synth-units`` (ASAP7 slow corner,
synthesis wire estimate, the unit synthesized alone with 30% of the clock at
its ports). The earlier build is the one before the changes listed below.

===============  ======  =========  =================
Build            Cells   Registers  Slack at 1,739 ps
===============  ======  =========  =================
Earlier build    7,854   2,268      1 ps
Range pipeline   5,999   1,391      1 ps
Current build    6,010   1,387      20 ps
===============  ======  =========  =================

The current build drops bits 3:0 of the entry address register and bits 1:0
of the held byte count, which are always zero. Its area is 859.6 against
860.6 before, but the synthesis maps the shorter entry adder to 11 more
cells, so the unit is 10 cells over its budget of 6,000.

The changes are listed below.

* The range pipeline of four stages, each with its own copy of the range, and
  the one-entry output register became one held register set with two
  compare stages.
* The exact window is no longer rebuilt in registers. The pad is added to the
  buffer end instead.
* The read register of the line buffer (256 flops) is gone, because the open
  beat is read in place.
* The request register is gone, because the request is driven from the
  entry and issue registers.
* The copy of the high line address incremented ahead of time is replaced by
  a one-cycle wait at a wrap of the low half.
* The line buffer words are stored inverted, because the library's flops
  drive only an inverted output, which saves inverters on the read.

The line buffer and its read multiplexer are about 3,700 cells of the unit.
The synthesis trades spare time for area, so the slack stays small at any
size.

The latest paths of the unit before and after are listed below.

=================================  =====================================  ======  =====
Start                              End                                    Before  After
=================================  =====================================  ======  =====
``ctx_i`` (reference mode)         ``s1_end_low_q[23]``                   1 ps    gone
``satb_cfg_i`` (ring size)         ``entry_addr_q[23]``                   n/a     1 ps
``u_stream.cons_ptr_q``            ``ref_o[8]``                           n/a     20 ps
=================================  =====================================  ======  =====

The reference mode now comes from a local copy, so no add starts from a port.
The entry adder then started at the unit's port with 30% of the clock given
to the outside and reached a 24-bit add. It now adds from bit 4, and the
latest path of the current build runs from the stream's consume pointer
through the line buffer read to the reference output.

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
                                      entry contents. Depth 16, five steps past step 11,
                                      where the first SATB buffer line can be requested.
``formal/ingest/ingest_order.sby``    With the roots alone and each line word tagged with
                                      its address, the root references leave in order, each
                                      exactly once, and ``idle_o`` is never high before the
                                      last one has left. Depth 19 with up to six roots in
                                      either mode, and such a job can reach idle at step 17.
====================================  ======================================================

The order of SATB buffer references and the SATB_CONS rules are left to the
testbench. The range and order properties are also concurrent assertions in
``sbg_ingest``. The order proof runs on the bit-level engine (``abc bmc3``),
which finished it in 306 s (224 s of processor time) on a loaded machine,
where the SMT engine had not passed step 18 after 14 minutes. A first
reference index planted one too high fails it at step 10. The read proof
took 154 s (73 s of processor time).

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
``make test ONLY=unit_ingest``                                       2 of 2 pass
``sby -f formal/ingest/ingest_reads.sby``                            PASS
``sby -f formal/ingest/ingest_order.sby``                            PASS
Verilator 5.052 ``--binary --timing --assert`` on ``tb.f``           TEST PASSED
===================================================================  ============
