.. ============================================================================
.. ingest.rst : root and SATB ingest microarchitecture
.. ============================================================================

=====================
Root and SATB ingest
=====================

1 Design
========

The ingest unit (``sbg_ingest``) reads each job slot's root array and then
every SATB buffer handed over through that slot's SATB ring, and passes their
references to the filter one per cycle with their slot (``ref_slot_o``). Both
sources are turned into the same form, a range of whole 64-byte lines with a
first and a last byte. One engine fetches, checks and hands over one range at
a time, serving the slots in turn, and one line stream
(``sbg_ingest_stream``) reads every range. Each slot keeps its own root
state, SATB fetch index, SATB_CONS (``satb_cons_o[s]``), stop flag and idle
flag (``idle_o[s]``). The unit is split into the modules listed below.

=======================  ======================================================
Module                   Contents
=======================  ======================================================
``sbg_ingest``           Slot state, engine turn, SATB entry fetch, range
                         check, read request selection, fault address, idle
``sbg_ingest_stream``    Line reads, two line buffers, reference output
``sbg_flop_ram``         Line buffer storage with a combinational read (common)
=======================  ======================================================

A slot's work starts at its ``go_i[s]``, not at its load, so no reference or
read of a slot is made before the slot may send REF messages. A slot's root
array is its first range, and its SATB entries are fetched only after its root
range has been handed to the line stream, so its root references always leave
first. An empty root array marks the roots done at load.

The engine takes a range when it is free: no entry fetch, root start, range
check or handoff is in progress. It picks a slot that has work, a root
range waiting or an entry between its fetch index and its SATB_PROD, and
the slots take turns at each pick (``turn_q``). The engine's slot
(``engine_slot_q``) selects the slot's root context, ring and window. A range
that the stream has taken holds the stream until its last line has been
issued, so a long range of one slot delays the other slot's next range but
not the references already in the line buffers.

No ready of another unit passes through more than one register stage here.
The memory unit's ready (``rd_req_ready_i``) reaches only the entry state and
the issue registers of the line stream, which drive the request directly.
The filter's ready (``ref_ready_i``) reaches only the reference index, the
consume pointer and the flags of the line buffers, whose open beat drives
the reference directly. Neither ready reaches an output of the unit.

2 Range check
=============

A range is described by its device address and its reference count. One
range is checked at a time. Its base, byte count, slot and reference mode are
held in one register set from the take to the handoff to the line stream, and
the check stages follow that copy without enables. A clear of the range's
slot drops it at any stage. The byte count is a multiple of four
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
limit pulses ``satb_fault_valid_o`` with the slot (``satb_fault_slot_o``) and
the address of its ring entry and stops that slot's SATB fetch until its next
load. A buffer with a count of zero must
still lie in the window.

The window is taken from ``ranges_i[s][RngSatbBuf]`` of the engine's slot
into a register (``window_q``) every cycle, so the slot select sits ahead of a
register and not ahead of the compares. The engine's slot is set at least one
cycle before a range enters stage 0 and holds until the handoff. The job unit
widens the window to whole lines and marks it with bits 5:4 of the exact base
and end in its limit bits 3:0. The exact base is the widened base with its bits 5:4 restored. The
exact end is not rebuilt. Instead the gap between it and the line end (0, 16,
32 or 48 bytes) is added to the buffer end, which is then compared with the
line end. The low half of the end adds three terms, so its carry can be two.
The root array is not checked again, because the descriptor check has covered
it.

3 SATB entries
==============

One entry is fetched at a time, for the engine's slot, when that slot has
gone, is active, not stopped and not drained, its fetch index differs from
its SATB_PROD, and no range is being checked or waiting for the stream. The entry address is
``SATB_BASE + 16 * (index mod 2^SATB_SIZE)`` of the slot, computed in halves
over two cycles into the entry address register, so the slot select sits
ahead of a 20-bit add only, and the entry is read as the aligned 32-byte beat
that holds it (id 2). The register
map gives SATB_BASE in 16-byte units, so the register holds bits 47:4 of the
entry address and the adder starts at bit 4. The fetch
index then advances. An entry read that ends in an error or poison stops the
slot's SATB fetch, because its job aborts on the memory fault. An entry beat is
taken only in the wait state and only with the engine's slot, so a late beat
of an aborted slot's entry is dropped. Entries are fetched
while the stream still reads earlier buffers, so the next buffer is usually
ready when the stream frees up.

A slot's SATB_CONS (``satb_cons_o[s]``) advances when the last line of one of
its buffers has been taken out of the line buffer, one cycle after the stream
reports it. It is kept as the fetch index less a three-bit count of the
entries fetched and not yet done. A buffer with a count of
zero advances it only when no line of an earlier range is outstanding, so
SATB_CONS still counts buffers in ring order. A slot's fetch index and
SATB_CONS clear at its load.

A slot's ring is drained from the first cycle in which its SATB_CTRL.closed
is set, its fetch index equals its SATB_PROD, no fetched entry is behind it
and the engine is not reading an entry of the slot. The drained flag is then
set in the next cycle and holds until the slot's next load, and no further
entry of the slot is fetched while it is set, whatever SATB_PROD does. The
slot's go stays high from its second START pass through DONE and the flush,
so without the flag an entry handed over after the slot had passed the
token would be fetched, and its references would reach the filter and the
ring after termination.

4 Line stream
=============

The stream issues the lines of a range in order, one per cycle, into two
line buffers that are used round-robin. The buffer number is the read id, so
each buffer has one read in flight at most and two lines can be in flight
together, of one range or the tail of one range and the head of the next.
Each buffer keeps the slot, reference mode, byte limits and address of its
line, and a read carries its line's slot.
At a 130-cycle round trip this carries about one byte per cycle, an eighth of
a 64-bit reference per cycle, which is enough for the roots and SATB buffers
of a job. Two reads keep the ingest well inside the 22 tags that it shares
with the scanner. The buffer count is a local parameter. The low 18 bits of the line address are incremented on each
issue. When they wrap, the next line waits one cycle while the high bits are
incremented.

Responses may return in any order across ids. Each beat is written into a
flop array of four 256-bit words (``sbg_flop_ram``) at its buffer and beat,
and marked present, if its buffer is busy with a line of the beat's slot and
that slot is not clearing. Other beats are dropped. The buffers are emptied
in issue order. The beat at the
head is opened when it is present and no beat is open, with the indexes of
its first and last reference taken from the buffer's first and end bytes. A
beat outside the range, or one that arrived with an error or poison, is
stepped over without opening. The open beat is read in place through the
buffer's read multiplexer, so it has no copy. The reference index counts
transfers from the first index, and the beat is stepped once its last
reference is taken. A buffer is freed after its second beat has been stepped.
A clear of a slot marks its buffers as fully present and bad, so they are
stepped over, and closes its open beat. A late beat of a cleared line is
dropped by its slot, even once its buffer holds a line of the other slot.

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

``job_load_i[s]`` and ``job_abort_i[s]`` clear slot s only: its root wait,
its range in the engine or the stream, its line buffers and open beat, and
the entry fetch when the engine serves it. A load also clears the slot's fetch
index, SATB_CONS and stop flag. During an abort of slot s no request of that
slot is made and no reference of it is offered, while the other slot goes on.
``rd_room_o`` is always high, because every beat is taken when it arrives,
including the beats of an aborting slot and faulted beats.

In the cycle after a beat with ``err`` or ``poison``, ``rd_fault_addr_o``
gives the address that its read was issued with. Only the choice (the entry
read or a line buffer) is registered. The entry address register loads no new
address until two cycles after its response, and a line buffer keeps its
address until it is issued again, at least two cycles after its last beat, so
the output is a two-way select of stable registers. For a slot that is
already aborting, the buffer may have been reissued, and the address is then
not that of the read.

``idle_o[s]`` is high when the slot's roots are done and not waiting for its
go, its SATB ring is drained (section 3) with no fetched entry behind the
fetch index, the engine is not busy with it, and no range, line buffer or
open beat of it is held. It is low in the cycle of the slot's
``job_load_i``. Because the drained flag holds to the next load, a slot
that has been idle takes no further SATB work in that job.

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

6.1 Two slots
-------------

The figures below come from
``make -f tools/synth.mk build/synth/units/ingest/summary.txt``. The second
column has the first two changes below, and the last column all three.

=========  ===========  =================  =====
Figure     First build  Fault select       Now
=========  ===========  =================  =====
Cells      7,211        7,063              6,900
Registers  1,679        1,642              1,584
Slack      +33 ps       +26 ps             +1 ps
=========  ===========  =================  =====

The unit is 110 cells below its two-slot budget of 7,010. The changes are
listed below.

* The fault address is a two-way select of the entry address register and
  the address kept with each line buffer, with only the choice registered,
  in place of a 48-bit register (41 registers fewer).
* A clear of a slot withdraws its request from the next cycle, as the
  single-slot unit did, so no port reaches the request valid, and the
  stream's done pulses are registered before they reach SATB_CONS.
* SATB_CONS is kept as a three-bit count of the fetched entries not yet
  done (at most six) behind the fetch index, in place of a 32-bit counter
  per slot, which saved 163 cells.

The latest path now runs from that count through the subtraction and the
compare with SATB_PROD to ``idle_o``.

A later build takes the idle flag from the fetch index and the count of
entries behind it, and the two slots share one fetch increment, because only
the engine's slot fetches. It gives 6,784 cells and 1,584 registers with
15 ps to spare, and its latest path runs from the fetch index to
``satb_cons_o``.

7 Verification
==============

7.1 Proofs
----------

The harness ``fv_ingest`` runs both slots. Each slot loads, goes and aborts
on its own at any time, an abort stays up once raised, and a load comes only
once the slot's previous job is idle or aborted and has no read out, as the
job unit's drain ensures. A request may still be offered in the first cycle
of its slot's abort, as in the single-slot unit. The harness
answers reads in any order, one beat per cycle, holds them per slot and id,
and lets filter backpressure, SATB_PROD and the close of each slot change at
any time. Each proof file has a bounded task (``prove``) and a cover task
(``cover``), listed below.

====================================  ======================================================
Proof                                 Property
====================================  ======================================================
``formal/ingest/ingest_reads.sby``    Every read lies in its own slot's root array, SATB
                                      ring or SATB window, each widened to the read size,
                                      with the matching range class, and is made only
                                      after the slot's go and never during its abort or
                                      load. References leave only after their slot's go.
                                      A faulted beat of a slot that is not aborting gives
                                      its read's address in the next cycle, and a SATB
                                      fault names a slot that has gone. No entry is read
                                      once the slot's ring has drained, until its next
                                      load, the drain is taken only with the ring closed,
                                      SATB_CONS equal to SATB_PROD and no entry read open,
                                      and a slot is never idle with an entry read open or
                                      an entry's buffer unread. Any line and entry
                                      contents and faulted beats. Depth 16; the cover task
                                      requests a SATB buffer line of slot 1 at step 11.
``formal/ingest/ingest_order.sby``    With the roots alone and each line word tagged with
                                      its address, each slot's root references leave in
                                      order, each exactly once and with their slot, and a
                                      slot's ``idle_o`` is never high before its last one
                                      has left. Up to four roots a slot in either mode.
                                      Depth 21; the cover task finds both slots idle after
                                      all their roots, four in slot 0, at step 20.
====================================  ======================================================

The order of SATB buffer references and the SATB_CONS rules are left to the
testbench. The range, go and order properties are also concurrent assertions
in ``sbg_ingest``. Both bounded tasks run on the bit-level engine
(``abc bmc3``), because the SMT engine had not passed step 12 of the read
proof after five minutes, and the cover tasks on the SMT engine.

7.2 Testbench
-------------

``dv/unit/ingest/tb_ingest.sv`` keeps a host model, expected reference queue
and range checks per slot. The release 1.0 cases run in slot 0 with its go
right after its load: root arrays of 0 to 1,000 references at many alignments
in both modes, arrays that cross a 16 MiB boundary of the line address, and
one of 65,535 references; SATB jobs with one to twenty buffers of 0 to 300
references, ring sizes of two to eight entries so the ring wraps, and the
close at a random point, under three settings of filter backpressure and
memory latency, with responses returned out of order; bad entries
(misaligned, below the window, past its end, far outside) that must fault
with the entry address and stop all reads once the abort follows, while
buffers on the window edges pass; an abort in mid-stream followed by a clean
job, a poisoned line, and a reset in mid-stream with a job loaded in the
first cycle after it.

The two-slot cases are listed below.

* Six jobs with both slots streaming roots and SATB buffers at once, in
  opposite reference modes, with rings of two or four entries that must wrap
  and a close at a random point in each.
* Slot 1 loaded with roots and a buffer but given its go only after slot 0
  has drained. It must not read, send or be idle before its go.
* An abort of slot 1 in mid-stream while slot 0 streams, then a clean slot 1
  job beside slot 0, and the same with the slots swapped.
* The bad-entry cases in slot 1.
* A poisoned line of slot 1 while slot 0 streams.
* In each slot, two entries handed over and read, the ring closed, and a
  third entry handed over 0 to 60 cycles after the close and drain, while the
  other slot streams. The third entry must never be read, SATB_CONS must stay
  at two, and the next job of the slot must read its own buffer. The slot
  must not be idle while an entry of the slot is being read or is behind the
  fetch index.

Every reference is compared with its slot's expected sequence, each
``idle_o[s]`` is checked every cycle, every read is checked against its
slot's ranges and go, no buffer line may be answered after its slot's
SATB_CONS has passed every entry that holds it, and every faulted beat's
read address is compared with ``rd_fault_addr_o`` in the next cycle. The
memory model returns the reads of an aborting slot without waiting for their
latency.
