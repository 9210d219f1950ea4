.. ============================================================================
.. scanner.rst : object scanner microarchitecture
.. ============================================================================

==============
Object scanner
==============

1 Design
========

The object scanner (``sbg_scanner``) pops mark stack entries, reads each
object's header line and type descriptor, checks the object, and hands every
reference slot of the object to the reference filter. It keeps a window of
objects in flight, because an object needs two dependent reads (the header
line, then its descriptor or slot lines) of about 140 cycles each. The window
holds ``Cfg.ScanObjects`` objects (24 by default). Every object in the window
has a state and a record of the fields it must keep between its steps, and a
shared step pipeline advances one object by one step per cycle. Values that
follow from those fields, such as the chunk bounds and the slot bitmap of a
line, are rebuilt in the step pipeline rather than stored.

The scanner is built from the modules listed below.

=======================  =====================================================
Module                   Contents
=======================  =====================================================
``sbg_scanner``          Window, step pipeline, continuation, clear,
                         live-byte and bad-reference outputs
``sbg_scanner_step``     Checks, size, slot range and actions of one step
``sbg_scanner_pkg``      Window record and state types
``sbg_scanner_desc``     Descriptor cache tags, data RAM and fill table
``sbg_scanner_lines``    Line buffer, header capture and slot extractor
``sbg_scanner_list``     Offset list walker
``sbg_scanner_req``      Read request queues and heap translation
=======================  =====================================================

1.1 Window size
---------------

The throughput target is 60 objects per 1,000 cycles, or 0.06 objects per
cycle. An object spends about 280 cycles in the window (two reads of about
140 cycles), so Little's law gives 0.06 x 280, about 17 objects in flight.
The window has 24 entries, which leaves about 40 percent for descriptor
misses, objects that need a third read, and the cycles each object spends in
the step pipeline between its reads.

The line buffer has 16 lines of 64 bytes, all in one register-file macro.
An object holds a line from the moment its read is issued until its slots
have been extracted, so with fewer lines than objects the lines, not the
window, set the throughput. Sixteen lines give 64 to 66 objects per 1,000
cycles in the throughput job (section 5.2). Eight more lines in flops would
raise this to about 98 but cost about 16,000 cells in the unit synthesis
estimate, so they are not built. The scanner issues at most 22 distinct read
ids (16 lines, four fills and two list lines), and the memory request unit
caps the scanner and the ingest unit together at 22 tags.

1.2 RAMs and flop arrays
------------------------

The storage of the scanner is listed below.

=========================  ============  ================================  =========
Array                      Organization  Implementation                    Size
=========================  ============  ================================  =========
Descriptor cache data      64 x 128      1R1W, two ``fakeregfile_64x64``   1 KiB
Line buffer                64 x 128      1R1W, two ``fakeregfile_64x64``   1 KiB
List line buffers          2 x 512       Flops                             1,024 bits
Window object fields       24 x 114      Flops                             2,736 bits
Window descriptor words    24 x 64       Flops                             1,536 bits
Window extents             24 x 78       Flops                             1,872 bits
Window cursors             24 x 71       Flops                             1,704 bits
=========================  ============  ================================  =========

The line buffer macros add 1 KiB to the 15 KiB of the other units, which
brings the instance to its 16 KiB limit (microarchitecture, section 5). No flop array holds
more than 4,096 bits.

The window record is split into the four arrays below. Each array is read
through one port in the record cycle of the step pipeline and written back
in the step's last cycle.

==============  ==================================================================
Array           Fields
==============  ==================================================================
``object_q``    Entry kind, granule, chunk, header line, length, descriptor
                code, object kind, list flag, element size, and the empty,
                continuation and invalid flags
``word1_q``     Descriptor offset from the header, replaced by descriptor
                word 1 when the lookup hits
``extent_q``    Object size and object end
``cursor_q``    Next line, last slot byte, first slot word and a flag that is
                set while the next line is the first
==============  ==================================================================

An instance keeps its granule count in the length field, because it has no
length of its own. The record cycle rebuilds the first and end element of a
chunk from the chunk and the length, and the slot bitmap of an instance from
descriptor word 1 shifted by the object's position in its header line.

2 Operation
===========

2.1 Object steps
----------------

An object moves through the states below. Each arrow is one pass through the
step pipeline (select, read the record, compute and write back), or an event
from another part of the scanner. A step that finds a resource busy leaves
the state unchanged and is retried later. A header, fill or list event moves
an entry only while it is in the state that waits for that event.

================  ===========================================================
State             Step
================  ===========================================================
``StHeader``      Allocate a line and read the header line
``StHeaderWait``  Header and length words captured, then ``StLookup``
                  (object) or ``StSize`` (continuation)
``StLookup``      Check the descriptor offset, look it up, or start a fill
``StDescWait``    Parked until the fill of its cache index is written
``StSize``        Descriptor checks, size, continuation and empty flags
``StEnd``         Object end, first line and words of the slot range
``StLimit``       End against TAMS, list against the limit, push the
                  continuation, release the header line if it holds no slot
``StLines``       One line per step: header line slots, or a line read
``StListWait``    Offset list walk in progress
``StHeaderJob``   Header line slots found by the list walker
``StDrain``       Wait for the last slot, then the live add or the
                  continuation's retirement
``StBad``         Clear, bad reference and live add with ``ok = 0``
================  ===========================================================

The pop of an object entry sends ``live_alloc`` (region = granule bits
35:16) through a two-entry queue, so the live-byte entry is read alongside the
header line. Continuation entries never touch the live-byte unit.

The size of an object is computed as the interface specification gives it
(section 5.2), with 36-bit arithmetic so that a reference array of 2^32 - 1
elements fits. The object end is a 42-bit sum split over two pipeline
stages, and every compare against the heap limit or TAMS is split at bit 21.

2.2 Descriptor cache
--------------------

The cache has ``Cfg.DescEntries`` (64) direct-mapped entries indexed by
descriptor offset bits 9:4. Tags and valid bits are flops and the 128-bit
data sits in a 64 x 128 1R1W RAM. The tag and data are read in the record
cycle of the step pipeline and compared in the next. A miss reads the 32-byte
beat holding the descriptor and parks only the object that missed, so other
objects keep hitting. Up to four fills are outstanding, one per cache index,
and every object waiting on an index is woken when its fill is written. A
lookup that overlaps the fill write of its index by one or two cycles is
retried, because its tag read did not see the fill.

2.3 Lines and slots
-------------------

Reads are 64-byte lines at ``heap_pa_base + (offset & ~63)``, made by a
two-stage 48-bit add in ``sbg_scanner_req``. A line is read only when it
holds a reference slot of the chunk or bitmap being scanned, and the slots in
the header line are taken from the header read. Each line carries a 16-bit
mask of 4-byte words. With 64-bit references only even words are slots.

Read data is written into the line buffer as two 128-bit words a beat, so
``rd_rsp_ready_o`` is low for one cycle after every beat of a line. The
extractor takes lines in the order they complete, reads one 128-bit word at a
time, and hands the selected slots to the filter one per cycle. Null slots
are dropped here. A line is freed, and its object's count of lines in use
decremented, when its last slot has been accepted by the filter.

Header reads may use a line only while more than two lines are free. The
lines kept back guarantee that an object holding its header line can always
get a slot line, so the scanner cannot fill its buffer with header lines
that wait on each other.

2.4 Reference arrays
--------------------

A reference array is scanned in chunks of ``Cfg.ChunkSlots`` (256) elements.
The step that checks the object end pushes the continuation for the next
chunk before any line of the chunk is read, so the stack never holds more
than one continuation per array. A continuation entry rereads the header line
for the length and scans its chunk. If the length read back puts the array
end above TAMS, the continuation scans nothing, so no read leaves the heap.

2.5 Offset lists
----------------

An instance with an offset list is handed to ``sbg_scanner_list``, which
walks one list at a time with two list line buffers, reading the next list
line while it walks the current one. It clamps the count at 4,095, ignores
entries at or beyond the object size, stops at the first list line at or
above the heap limit, and merges consecutive entries in one line into one
line read. Slots in the header line are collected into a header line mask
that the walker keeps until its next start. The object releases its header
line with that mask in ``StHeaderJob``, and no list starts until it has done
so. Lists are rare in the
expected heaps, so the walker is not replicated.

3 Ordering rules
================

The rules below hold for every object.

* An object entry sends ``live_add`` only after its ``live_alloc`` has been
  taken, every slot of its first chunk has been accepted by the filter, and
  its continuation (if any) has been taken by the stack. It sends exactly one.
* A continuation raises ``work_dec_o`` under the same conditions and never
  sends a live add.
* ``work_inc_o`` pulses when a continuation is taken by the stack.
* An invalid header sends a clear for its granule, a bad reference in the
  job's format and a live add with ``ok = 0``, and no slot.

4 Abort, load and assumptions
=============================

``job_load_i`` and ``job_abort_i`` free every window entry and line, clear
the descriptor cache and drop every queued output and request. While
``job_abort_i`` is high, ``pop_ready_o`` and ``rd_rsp_ready_o`` stay high.

Line reads are aligned in device address space only when the heap device
base is a multiple of 64. The descriptor rules of the interface specification
(section 5.1) require a multiple of 16, and a base that is not a multiple of
64 makes the header line of an object in the first 64 bytes start below the
heap. The scanner and its proof assume a 64-byte aligned device base.

5 Verification
==============

5.1 Proof
---------

``formal/scanner/scanner.sby`` proves the scanner with k-induction (depth 3,
about four minutes) in a configuration of four window entries, four descriptor
entries and four-element chunks. The outputs of the line buffer RAMs, of the
descriptor data RAM and of the list word multiplexer are cut points, and the
read data, pop entries, response order and every ready are free, so the
proof holds for any memory contents. The job context is free within the
descriptor rules, with a 64-byte aligned heap device base. The harness
``fv_scanner`` checks the following:

* every read is in the heap range class, aligned to its size, has an id
  below 16, and lies in ``[heap_pa_base, heap_pa_base + heap_limit)``;
* a live add is never sent without an open live allocation, allocations open
  equal the objects in the window past their ``live_alloc`` plus the adds
  queued, and when the scanner is idle every allocation has had its add;
* at most one continuation retires per cycle, continuations popped and not
  retired equal the continuations in the window, and when the scanner is idle
  every popped continuation has retired.

The harness joins the four window arrays into one record and rebuilds the
chunk bounds as the step pipeline does. Supporting invariants on the window
records (per state), the step pipeline,
the request queues and the list walker make these properties inductive. The
same properties run in simulation as the concurrent assertions
``a_read_in_heap``, ``a_live_balance``, ``a_cont_balance`` and
``a_retire_drained``. Aborts and loads are tied low in the proof, and the
uniqueness of read ids and the progress of every object are left to the
testbench.

5.2 Testbench
-------------

``dv/unit/scanner/tb_scanner.sv`` builds heaps with instances (reference
bitmaps and offset lists), reference arrays from empty to five chunks long,
primitive arrays, every kind of invalid header, descriptors that share cache
indices, and an object that ends above TAMS, in both reference modes. A
memory model answers with random latency and order under the 22-tag cap, and
the stack, filter, mark-bit and live-byte sides apply random backpressure.
Continuations are fed back to the stack model. The testbench computes the
expected multiset of slot references, continuations, live allocations, live
adds (region, size and ok), clears and bad references from the heap image and
compares them after every job. It also runs an abort in mid-job, a reset in
mid-job with a pop in the first cycle after it, and a throughput job.

The throughput job has 2,000 instances of 32 to 64 bytes with one to five
references, twelve types, a fixed read latency of 120 cycles and no
backpressure. The results are listed below.

==================================  ===============================
Measure                             Result
==================================  ===============================
Objects per 1,000 cycles            64 to 66 over seeds 1 to 5 (target 60)
Reads in flight at most             16 (the line count)
Reads per object                    1.48
==================================  ===============================

The extractor needs three cycles for two 64-bit slots in one word, so long
reference arrays are scanned at about 0.6 slots per cycle.

6 Implementation
================

The unit synthesis estimate of the scanner alone (ASAP7 slow corner, clock
constraint only, 1,739 ps) is listed below.

==================================  ===============================
Measure                             Result
==================================  ===============================
Cells                               53,933
Registers                           14,057
Slack at 1,739 ps                   1 ps
Largest flop array                  2,736 bits (``object_q``)
==================================  ===============================

Synthesis trades spare time for area, so the slack is small on every
path. The latest path runs from the step pipeline's record through the line
mask to the per-object line counters. The 32-bit add of the bad-reference
pipeline has a stage of its own so that it is not loaded by the step
pipeline.

The window arrays hold about 7,800 of the registers, the descriptor cache tags
about 2,000 and the list line buffers 1,024. The scanner's share of the
instance budget is 25,000 cells.
