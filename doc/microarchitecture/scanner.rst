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
reference slot to the reference filter. It works on lines rather than on
objects. Every read carries a small record, kept by its read id, of what to do
with the line when it is delivered. No record of an object is kept while a
read is in flight, except for an object parked on a descriptor miss. In a job
that discovers weak and soft references, the scanner also tags the referent
slot of each reference object it scans (section 2.8).

The scanner serves both job slots at once. Every stack entry, read record,
read id, stored line, pipeline entry, parked object and queued output carries
the slot of the job it belongs to, and each output to another unit carries it
on a ``*_slot_o`` port or in the stack entry or read request. The storage,
read ids, tags and pipeline are shared by the two slots, and the slot of an
item selects the job context wherever the item uses it (section 4).

The scanner is built from the modules listed below.

========================  =======================================================
Module                    Contents
========================  =======================================================
``sbg_scanner``           Pop, read ids and records, request queues, address
                          translation, live-byte allocation, work events
``sbg_scanner_store``     Line storage, write buffer, room, header words, slot
                          extractor
``sbg_scanner_object``    Lookup pipeline, object checks, size, dispatch,
                          parked objects, clears, live adds, bad references
``sbg_scanner_desc``      Descriptor cache valid bits, data RAM and fill table
``sbg_scanner_gen``       Line generator and continuations
``sbg_scanner_list``      Offset list walker
``sbg_scanner_queue``     Queue with the slot and a live flag of each entry
``sbg_scanner_pkg``       Records and sizes
========================  =======================================================

2 Operation
===========

2.1 Reads and their records
---------------------------

Reads fall into three ranks, and each rank has its own read ids. The read
kind is carried in bits 5:4 of the id, and bits 3:0 select the record. The
ranks are listed below.

======  ==============================  ===  ================================================
Kind    Read                            Ids  Record
======  ==============================  ===  ================================================
Header  64-byte header line             13   Entry kind, granule, place of the chunk, object
                                             number
Fill    32-byte descriptor, or 64-byte  4    Descriptor index, tag and half (in the cache),
        offset list line                     or list position, object, size and count left
Slot    64-byte line                    8    16-bit word mask, and the referent fields of
                                             section 2.8 when the line holds a referent
======  ==============================  ===  ================================================

The id counts are ``Cfg.ScanHeaderReads``, ``Cfg.ScanFillReads`` and
``Cfg.ScanSlotReads``. A list line takes one of the two lowest fill ids, and
only while two fill ids are free, so one id is always left for descriptor
fills. Every read id is held until its line has left scanner storage, and a
descriptor fill frees its id when its beat is written into the cache. The
chunk of a continuation is kept in one of four chunk places, taken at the pop
and given back with the header read id. ``pop_ready_o`` is a flop and is high
only while two header ids and two chunk places are free.

Each rank has its own request queue. The queues are served later rank first
into a translation of two stages ahead of a three-entry output queue. The
first stage registers the heap offset and the low bits of the
``heap_pa_base`` of the read's slot, and adds address bits 26:5. The second
registers that sum with its carry and the high bits of the slot's base, and
adds address bits 47:27 with the carry. Each slot multiplexer therefore sits
in front of a register and not of an adder. A request enters the translation
only while the output queue has room for everything already in it and in
both stages, so ``rd_req_ready_i`` reaches no further than the output queue.
Because the queue's count is a flop, an entry's place is given back in the
cycle after it leaves, and at most three requests are taken in four cycles
(two in three with the earlier single stage and two entries).

The ids add up to 25, but a request also enters the translation only while
the reads in flight, in both translation stages and in the output queue number fewer than
``Cfg.ScanIngestTagCap`` (22), the tags that the scanner shares with ingest.
Header and fill reads hold at most 17 of them, so slot reads always have five,
and they use the spare ones when there are fewer header reads. A read counts
as in flight from its request until its last beat.

The ranks cannot deadlock on each other because every later rank has ids,
tags and line storage that an earlier rank cannot take. A header line waits
for its descriptor fill, and its object waits for queue places that slot
reads free, but no fill, list or slot read ever waits for a header id or a
header line. Descriptor fills keep one fill id that list lines cannot take
and need no line storage. List lines have their own two lines. Slot reads
have their own eight ids, five tags and one line per id, so a slot read
waits for nothing but the write buffer once its request has been issued.

2.2 Line storage and room
-------------------------

Delivered lines are kept in the 1 KiB line RAM (``sbg_ram_1r1w``, 64 words of
128 bits, two ``fakeregfile_64x64``). A RAM word holds one 16-byte granule of a
line, and the RAM holds ``Cfg.ScanLines`` (16) lines.

A read id is held until its line has left storage, so a kind can never fill
more lines than it has read ids. The list and slot partitions therefore get
one line per read id, and the header partition gets the lines that are left,
at most one per header read id. The partitions of the default configuration
are listed below.

==========  =====  ========  =====  ====================================================
Kind        Lines  Line      Ids    Held from the first beat until
                   numbers
==========  =====  ========  =====  ====================================================
Header      6      0 to 5    13     Dispatch, or the end of its header-line slot job
List        2      6 and 7   2      The walk of the list line ends
Slot        8      8 to 15   8      Its last slot enters the reference queue
==========  =====  ========  =====  ====================================================

Descriptor fills are written straight into the descriptor cache and take no
line storage. A line is allocated when its first beat is presented, to the
lowest free line of its kind.

Room for a kind is raised, from a flop, only while one line of that kind is
free and the write buffer will be empty in the next cycle. One free line is
enough because every stored line is a 64-byte read of two beats. A line
started in the cycle in which room is computed takes its line only at its
first beat, but the memory request unit cannot start another line in the
next cycle, and by then room has fallen. The room of each kind is listed
below.

==========  =============================================================
Kind        Room is raised while
==========  =============================================================
Header      One of the 6 header lines is free and the buffer will be empty
Fill        One of the 2 list lines is free and the buffer will be empty
Slot        One of the 8 slot lines is free and the buffer will be empty
==========  =============================================================

A list or slot read in flight always has a free line of its kind, because
its kind has as many lines as ids. Only header reads can wait for a line, and
a header line is freed by dispatch or by its slot job, which need only later
ranks.

The RAM takes one granule a cycle and a beat carries two. The low granule of
a beat that finds the write buffer empty is written at once, and the rest of
the beat waits in the one-beat buffer. After room falls a line can still
present both its beats. The second finds only the high granule of the first
waiting, which is written in that cycle, so the buffer never holds more than
one beat. The write port allows one stored line every five cycles.

A header line is handed to the lookup pipeline only when all its granules are
in the RAM. Its header and length words are then read from the line RAM into
a stage ahead of the lookup, in a cycle in which neither the extractor nor the
list walker reads the RAM. The line of a woken parked object is read first,
then a line that made way for one, then the head of the header line queue. A
parked object keeps its header line, so the line is held until the object is
dispatched.

2.3 Lookup and dispatch
-----------------------

The lookup pipeline takes one object a cycle from two sources, in order of
priority: a list verdict and a header line. A parked object whose fill has
arrived comes back as its header line, read again from the line RAM. The
pipeline has six stages, listed below.

=====  ============================================================================
Stage  Work
=====  ============================================================================
0      Select, admit, read the descriptor RAM and valid bit
1      Tag compare on the registered RAM data, offset alignment and limit
       check
2      Descriptor fields, reference type checks, size, chunk bounds,
       continuation flag, a miss parks here
3      Object end, slot range from the object start
4      End against TAMS, list offset checks, absolute range, slot words of the
       first line, low half of the bad reference
5      Dispatch, high half of the bad reference
=====  ============================================================================

The pipeline never stalls. An object is admitted only while the live-add
queue, the clear queue, the header-line job queue, the range queue and the
list start queue each have more free places than there are objects in stages
1 to 5, and the parking table has more than there are objects in stages 1 and
2, the only ones that can still park. A list verdict needs only the live-add
and clear queues.

At dispatch an object takes exactly one of the actions below.

=================================  ===================================================
Outcome                            Action
=================================  ===================================================
Slots to scan                      Header line slots to the extractor, the other
                                   lines as a range to the line generator, live add
                                   (ok = 1)
No slots (primitive array, empty   Header line released, live add (ok = 1)
chunk, empty bitmap)
Offset list                        List start queued, header line released, live add
                                   waits for the list verdict
Invalid header                     Clear, bad reference, live add (ok = 0), header
                                   line released
Descriptor miss (stage 2)          Parked with its slot, descriptor offset and
                                   header line, which keeps its read id
=================================  ===================================================

Every object entry is numbered, modulo 64, by the object entries popped before
it, and the number travels with the object. A live add is presented only when
its number is not among those of the allocations still queued, so it never
overtakes its own allocation, and it is held once presented. A number that has
wrapped can only delay an add. An add never waits for allocations behind its
own, because the live-byte unit can hold an allocation until an add frees an
entry.

A slot at its live-byte share allocates only over an idle entry of its own,
and objects finish out of order. A younger object's add can therefore wait at
the head of the add queue for an allocation that waits in turn for the adds of
older objects behind it. To avoid this, the scanner keeps the object entries
between their pop and their live add at or below the entries that their slots
may take. Both slots together hold at most ``Cfg.LiveEntries`` (16), and each
slot at most ``Cfg.LiveSplitShare`` (8) while ``split_i`` is high. An object
entry that would pass its limit is not popped. A slot may hold more than its
share in the cycle that the split rises, so the live-byte unit's split
(``live_split_o``) rises only once each slot is within its share, and falls
with ``split_i``. While one of a slot's allocations waits, fewer entries are
pinned than the victim rule needs, so an entry it may take goes idle without
the scanner.

A continuation entry never sends a live add. It retires on ``work_dec_o`` at
dispatch, and a continuation whose array now ends above TAMS scans nothing.

The size of an object and the header checks are those of the interface
specification (section 5.2). The live-byte allocation of an object entry is
sent when it is popped, so its region's count is read alongside the header
line.

2.4 Descriptor cache
--------------------

The cache has ``Cfg.DescEntries`` (64) direct-mapped entries. The index rule
depends on ``split_i``, as listed below.

===============  ==============================  =======
``split_i``      Index                           Entries
===============  ==============================  =======
Low (lone job)   Descriptor offset bits 9:4      64
High (split)     Slot, offset bits 8:4           32 per slot
===============  ==============================  =======

The tag is offset bits 40:9, so it holds every offset bit above the index of
a split half. An entry written under one rule and read under the other then
hits only for the same descriptor. Every entry also holds its slot in a flop
next to its valid bit, and a lookup hits only an entry of its own slot. The
cache is read-only, so a change of rule needs no flush. ``job_load_i[s]``
clears the valid bits of slot s's entries alone. The tag, 32 bits kept of
descriptor word 0 and word 1 share one 128-bit RAM word. The tag is
compared in stage 1, which takes the registered RAM data, and stage 2 keeps
only the result.

Word 0 is kept in the form listed below. The code is checked as the fill is
written, so its byte holds the result of the check, the reference type and
the referent granule, and the other fields keep their places in word 0.

==========  =============================================================
Kept bits   Field
==========  =============================================================
31:16       Granule count (word 0 bits 31:16)
13:12       Log2 of the element size (word 0 bits 13:12)
10          Offset list flag (word 0 bit 10)
9:8         Kind (word 0 bits 9:8)
7:3         Referent granule g (word 0 bits 38:34)
2:1         Reference type (word 0 bits 33:32)
0           Code is 0xC5
15:14, 11   Zero
==========  =============================================================

A lookup that meets the fill write of its own index is treated as a miss.

A missing object is parked in one of two places. A parked object asks for a
fill only while no fill of its index is outstanding. A fill wakes the object
that asked for it, whatever the index rule has become, and every other parked
object whose index under the present rule is the one written. A woken object
goes through the pipeline again from its header line, which is read again from
the line RAM ahead of new header lines. A new header line waiting in the stage
ahead of the lookup makes way for a woken object, because with every parking
place taken the woken object may be all that can enter the lookup. The
displaced line waits aside and is read again after the woken one.

2.5 Line generator
------------------

A range gives the first line of the slot range, the number of further lines
(at most 32 for a 256-slot chunk of 64-bit slots), the first granule and last
word, and for an instance the 64-bit reference bitmap. The object's position in
its line is taken from the low bits of its granule. The generator takes one
line a cycle. The bitmap is kept one bit a slot, placed at the object's
position, and a line uses 16 of its bits in the compressed mode and 8 in the
other. The mask of a line is the words of the range in that line, ANDed with
the bitmap slots (an instance) or the slot pattern of the mode (an array). A line with an empty mask is skipped. The
header line is not part of the range when its slots were taken from storage
at dispatch, so an object whose slots all lie in its header line never waits
for a slot read id. When the last line of an array chunk has left
the generator, the continuation for the next chunk is pushed to a two-entry
queue that feeds ``cont_entry_o``. The range at the head of the range queue is
the one being walked, and it leaves the queue with its last line.

2.6 Offset lists
----------------

A list line is walked one 32-bit word a cycle. On the first line the count
word is checked (at most 4,095, and the count word and entries wholly below the
heap limit), and the verdict enters the lookup pipeline, which sends the live
add or the clear, bad reference and live add with ``ok = 0``. Entries at or
beyond the object size are ignored. Consecutive entries that fall in one line
become one slot read. When entries are left after the line, the next list line
is read on the same read id.

2.7 Slot extractor
------------------

The extractor takes completed slot lines and header-line jobs in turn, reads
one granule at a time and sends one slot a cycle into a two-entry reference
queue. Null slots are sent. The list walker reads the RAM in cycles in which
the extractor does not.

2.8 Referents of weak and soft references
-----------------------------------------

In a job whose context has ``discover`` set, the reference type and the
referent granule g of an instance are read from its type descriptor (word 0
bits 33:32 and 38:34). Stage 2 of the lookup checks them with the other
header checks, and an invalid header takes the path of every other invalid
header (clear, bad reference, live add with ``ok = 0``). The headers made
invalid by the reference fields are listed below. Array kinds, and every
object of a job that does not discover, ignore word 0 bits 63:32.

====================================================  =======================
Reference fields                                      Header
====================================================  =======================
Type 3                                                Invalid
Soft or weak, with an offset list                     Invalid
Soft or weak, g zero or not below the granule count   Invalid
Soft or weak, bitmap bit 2g (64-bit) or 4g            Invalid
(compressed) clear, or g above 15 (compressed)
Soft or weak, otherwise                               Checked as before, and
                                                      the referent handled
                                                      as below
Type 0 (none)                                         Checked as before, no
                                                      referent
====================================================  =======================

The referent is the slot at object byte 16g, and the timestamp the 64-bit
word at 16g + 8, in the same granule. A valid reference object carries its
list and g from stage 3 to dispatch. At dispatch the referent's place from
the start of the header line is the object's granule in its line plus g, at
most 34 granules. A referent in the header line goes with the header-line
job. Any other goes with the range, together with the number of its line
counted from the first line of the range. The line generator counts that
number down as it walks the range and hands the referent to the slot read of
that line, which keeps it by its read id beside the word mask. The bitmap
names the referent, so the line that holds it always has a slot read. The
fields that a record covering a referent holds are listed below.

===========================  ====  ==========================================
Field                        Bits  Meaning
===========================  ====  ==========================================
``valid``                    1     The line holds a referent
``list``                     1     Soft (0) or weak (1) list
``word``                     2     Granule of the referent in its line
``g``                        5     Referent granule in the object
``referent_line`` (range)    4     Line of the referent from the range's
                                   first line
Holder (header-line job)     36    Granule of the object
===========================  ====  ==========================================

At extraction the referent is word 0 of its granule. The extractor marks the
granule when it fetches it and compares the timestamp, the upper 64 bits of
the same RAM word, with the ``soft_clock`` of the line's slot in two stages.
The upper and lower 32-bit halves are compared as the word leaves the RAM,
and the three results (upper below, upper equal, lower below) are combined
as the referent enters the reference queue. A weak referent is always
tagged, and a soft one only while its timestamp is below the clock
(unsigned). Any other slot, and a soft referent whose timestamp is at or
above the clock, leaves untagged.

The holder granule of a header line's referent is the object's granule,
carried by the job. For a slot line it is the line's granule plus the
referent's word less g. Its low six bits and the borrow are formed as the
line is taken, from the line address kept for the slot read, and the borrow
is taken from the upper 30 bits in the next cycle. The referent leaves at
least two cycles after the line is taken, so the holder is ready. The tag
travels with the value through the reference queue to the port listed below.

===============  ===  ==================  ===================================================
Port             Dir  Type                Meaning
===============  ===  ==================  ===================================================
``ref_tag_o``    out  ``referent_tag_t``  Tag of the value on ``ref_o``, valid with
                                          ``ref_valid_o``. ``valid`` is 1 only for a tagged
                                          referent, and never in a job that does not
                                          discover. ``holder`` is the reference object's
                                          granule.
===============  ===  ==================  ===================================================

A tagged referent is one slot value like any other. It adds no read, no work
item and no change to the read ranks, and the filter accounts for it once it
is taken.

3 Work accounting
=================

Every popped entry brings one work item, and the live-byte unit retires an
object entry's item after its live add. The scanner adds and removes the items
listed below.

===========================  ====================================  =======================================
Item                         Added                                 Removed
===========================  ====================================  =======================================
Range                        At dispatch                           When its last line has left the
                                                                   generator, or when its continuation
                                                                   is accepted
Header line slots            At dispatch                           When its last slot is accepted by
                                                                   the filter
Slot read                    When the generator or the walker      When its last slot is accepted by
                             hands it over                         the filter
List read                    At dispatch                           When the walk of the last list line
                                                                   ends (the item passes to the next
                                                                   list read)
Continuation                 When the stack accepts it             By the scanner when it is popped and
                                                                   dispatched
Clear                        At dispatch                           By the mark-bit unit
===========================  ====================================  =======================================

At most three items are added in a cycle: two from dispatch (header line
slots and a range), one from a slot read hand-over and one from a
continuation. A slot read waits in a cycle in which dispatch adds two. Adds
are never delayed. Removals are
collected in a small counter and given out at most three a cycle, which can
only delay them. Because every child is counted before its parent's live add
or removal, the count is never zero while the scanner holds a line, a slot or
a read.

The header line slots of an object are counted as a job of their own, so the
object's live add can leave at dispatch while those slots are still being
extracted.

Every work event carries the slot of its item, and the items of each slot
are added and removed on ``work_inc_o[s]`` and ``work_dec_o[s]``, with a
counter of removals per slot.

4 Two job slots
===============

4.1 Context per slot
--------------------

The context of slot s is ``ctx_i[s]``. An item's slot never sits in front of
an adder or comparator of 48 or 41 bits. Where an item compares a heap offset
with a slot's limit or TAMS, both slots' comparisons are made and the item's
slot picks the result. The translation is described in section 2.1 and the
fault address in section 4.4. The reference mode and the host-virtual base of
the bad reference are picked by the slot directly.

4.2 Abort and load
------------------

A slot is dropped from ``job_abort_i[s]`` until its next ``job_load_i[s]``.
Every queue keeps the slot of each entry and a live flag, which the slot's
abort clears wherever the entry stands. Objects in the lookup stages and
lines being written are marked stale in the same way. A dead entry is taken
out when it reaches the head of its queue, also once its slot has loaded
again, so an item held behind the other slot's item through a quick reload
never acts in the new job. The other slot's items move on in order. What
happens to each kind of item is listed below.

==============================  ===================================================
Item of a dropped slot          Handling
==============================  ===================================================
Stack entry offered             Taken (``pop_ready_o`` high) and dropped
Read request not yet issued     Marked dead in its request queue, dropped at the
                                head of the output queue, its read id given back
Read beat                       Taken at any time without room, dropped, the read
                                id and any line freed at the last beat
Line being written              Marked stale, and queued as dead when written
Stored header line              Its header read marked stale. It passes the lookup
                                pipeline without effect, and its line and read id
                                are given back at stage 5.
Object in the lookup stages     Marked stale, squashed at dispatch
Parked object                   Woken at once, so that it passes the pipeline from
                                its header line and gives the line and read id
                                back at dispatch
List line being walked          Released uncounted, its read id given back
Range in the line generator     Marked dead, dropped at the head of the range queue
Slot line or header-line job    Released without extraction
Queued slot value, clear,       Marked dead, dropped at the head of its queue
allocation, add, continuation,
list start
==============================  ===================================================

No output of a dropped slot is valid from the cycle of its abort on, and its
work deltas are zero. ``pop_ready_o`` is the room flop ORed with the drop of
the offered entry's slot, so it follows ``pop_entry_i.slot`` within the
cycle. A load clears the slot's descriptor entries. The slot stays dropped
after an abort of a single cycle as well. A load is expected only once the
slot's reads have drained, as the job unit's abort drain ensures. Items of
the last job that still wait behind the other slot's items at the load are
dead and are dropped when they reach the head of their queue.

4.3 Faulted reads
-----------------

A beat with ``err`` or ``poison`` is taken in any cycle, without room, like a
beat of a dropped slot. The line's fate is set by its first beat, so a read
whose first beat is dropped stores nothing and frees its read id at its last
beat. A faulted descriptor fill writes nothing into the cache, and the object
that asked for it stays parked until its slot is aborted. The work item of a
faulted read is never removed, because the job unit aborts the slot next.

4.4 Fault address
-----------------

``rd_fault_addr_o`` gives the device address with which a read was issued,
two cycles after the read's first beat. The heap offset is found from the
read id in the cycle of the beat, as listed below, and added to the device
base of the response's slot in two registered stages. The first stage adds
address bits 26:5 and registers the sum with its carry, the upper offset
bits and the slot. The second adds bits 47:27 of that slot's base, the upper
offset bits and the carry. The output is loaded in every cycle, and only its
value two cycles after a faulted first beat is used. The memory request
unit reports every read fault two cycles after the beat and takes the
scanner's address in that cycle. Keeping each read's device address ready instead
would take 25 registers of 43 bits.

======  ===================================================================
Kind    Offset of the read
======  ===================================================================
Header  Line of the header read record's granule
Fill    Descriptor offset kept in the fill table (bits 40:5), or the line of
        the offset list record
Slot    Line kept for each slot read id (eight lines of 35 bits)
======  ===================================================================

5 Assumptions
=============

Line reads are aligned in device address space only when the heap device base
is a multiple of 64. The scanner assumes a 64-byte aligned device base.

6 Verification
==============

6.1 Proof
---------

``formal/scanner/scanner.sby`` runs the harness ``fv_scanner`` with four
header read ids, two fill and two slot read ids, 64 descriptor entries and
four-element chunks, which give a line RAM of 4 header, 2 list and 2 slot
lines. The two job contexts are 64 KiB heaps at different device bases in
either reference mode. Entries of either slot, readies, read data, faulted
lines and the split level are free, slot 1 may abort at any time and then
stays aborted until a load, which may come once its reads have returned and
after which it gets no entries, and the
outputs of the line RAM and of the descriptor RAM are cut points, so the
proof holds for any memory contents. The harness memory starts a line only
in a cycle in which its kind has room, unless the line is faulted or of an
aborting slot, presents the first beat in the next cycle and the second beat
in the cycle after, and starts no line while the line presenting its first
beat still has a second beat to come. Nothing else is assumed of the memory
request unit. A read may start as early as the cycle in which its request is
taken, which brings the first dispatch one cycle closer to reset.

The task ``bmc`` (row ``formal_scanner_scanner`` of ``make formal``) checks
the properties below by bounded model checking to a depth of 19 cycles from
reset, in 8 min 25 s of processor time (9 min 35 s elapsed). The depth was raised from 18 when the read translation took a
second stage, so that the first dispatch stays within it.

* Every read is in the heap range class, aligned to its size, inside
  ``[heap_pa_base, heap_pa_base + heap_limit)`` of its own slot, and never
  uses an id that is still in flight.
* Every read goes out under the slot of the record that caused it, and its
  stored line, lookup, dispatch and extraction keep that slot.
* Every stored line is a two-beat read, its first beat finds a free line of
  its kind, and no beat arrives while the write buffer holds a whole beat.
* No reference, clear, allocation, live add, continuation, read or work
  delta of slot 1 leaves the scanner from the cycle after its abort, and no
  bad reference from the cycle after that. This holds also once slot 1 has
  loaded again with old items still queued behind slot 0's.
* ``rd_fault_addr_o`` two cycles after the first beat of a faulted read is
  the device address with which that read was issued.
* A referent reaches a header-line job or a range only in a job that
  discovers, never both for one object, and every reference object scanned
  hands its referent to one of them. A header-line job's mask names its
  referent's slot, and a range's referent line lies within the range.
* Each slot's work count (its pops plus the scanner's adds, less its
  removals, live adds and clears taken) never falls below zero. One of the
  counts is nonzero while the scanner holds a read, a line, a slot, a parked
  object or any output, unless slot 1 is aborting, and both are zero when it
  holds nothing and owes no removal, unless a read has faulted or slot 1 is
  aborting.

The harness also follows every header and slot read id from its request
through the read, storage, one use and one release, on the line it was given,
and every fill id while it is held.

The free task ends at the first dispatch. The task ``deep`` (row
``formal_scanner_scanner_deep``) checks the id, line and work count properties
to a depth of 35 cycles on a model with one object entry, every ready high,
the memory starting each read as soon as its kind has room, fixed descriptor
contents and a free descriptor cache hit. The first descriptor of the model
has a free reference type and referent granule, and the contexts a free
``discover`` and ``soft_clock``. On this model the task also checks the tags
past the first dispatch, listed below.

* No value is tagged in a job that does not discover.
* The generator hands a range's referent to the line that holds it, whose
  mask names the referent's slot, and to no other line of the range.
* A tagged value is word 0 of the referent's granule. A soft referent is
  tagged exactly when the upper 64 bits of its granule are below its slot's
  ``soft_clock``, and a weak one always.
* Every tagged value carries the popped object's granule as its holder, and
  at most one value of the object is tagged.

The deep task passed at its depth of 35 cycles in 15 min 57 s of processor
time. On a loaded machine it took 35 min elapsed, against the row's limit of
50 min.

The task ``cover`` (row
``formal_scanner_scanner_cover``) runs on the same model and reaches the last
beat of the first header line at step 9, the first dispatch at step 20, the
first slot of a header line at step 24 and the first slot of a slot line at
step 35, and a tagged referent of a header line at step 24 and of a slot
line at step 35, in 9 min 51 s of processor time. The second stage of the read
translation delays the header read by one cycle and the slot read by one
more. Its depth is 36. The task ``cover_design``, outside the formal list, takes two entries
and the design's own cache hit and reached the two extractions at steps 34
and 39 on the one-slot scanner. It has not been run on the two-slot scanner. The verification document (section 10) lists what the deep model
leaves out. These three tasks use slot 0 alone, with no abort or fault.

``formal/scanner/scanner_desc.sby`` runs the harness ``fv_scanner_desc`` on
the descriptor cache alone, with its 64 entries and four fill ids. Loads,
the split level, lookups, fill starts and cancels and fill data are free. One
descriptor of one slot is watched, and every fill of it returns the same
words. The task ``bmc`` (row ``formal_scanner_scanner_desc``) shows to a depth
of 9 cycles from reset (16 min 53 s elapsed) that a hit on the watched descriptor returns its
words, under either index rule and whatever rule its entry was written under,
and that no hit follows a load of its slot without a new fill. The words
returned are word 1 and the kept form of word 0 of section 2.4, each field
checked against the watched descriptor's word 0 bits 38:0. The task
``cover`` (row ``formal_scanner_scanner_desc_cover``) reaches a hit on an
entry written under the other index rule at step 5. The same properties run in every
simulation as the assertions
``a_read_in_heap``, ``a_read_aligned``, ``a_slot_id_free``,
``a_header_id_free``, ``a_freed_ids_busy``, ``a_line_two_beats``,
``a_line_free_on_alloc``, ``a_buffer_room``, ``a_header_read_slot``,
``a_list_read_slot``, ``a_lookup_slot``, ``a_line_slot``,
``a_extract_slot``, ``a_fault_not_stored``, the ``a_killed_`` assertions and
``a_fill_own_slot``, the referent assertions ``a_tag_discover``,
``a_tag_header_holder``, ``a_referent_discover``, ``a_referent_one_place``,
``a_referent_handed``, ``a_referent_in_header_mask``,
``a_referent_line_walked``, ``a_referent_in_mask``, ``a_referent_once``,
``a_tag_soft_clock`` and ``a_tag_at_referent``, and the room and handshake
assertions of each module. The assertions ``a_header_id_known``,
``a_header_line_kind`` and ``a_list_id_low`` check in simulation that the
padded selects of section 7 are only read at indices that exist.

6.2 Testbench
-------------

The unit testbench ``dv/unit/scanner`` is written from the interface
specification. It passes on seeds 1 to 6 (``make test ONLY="unit_scanner"``).
The release 1.0 cases run in slot 0 alone and cover the throughput job, mixed
heaps in both modes, each read kind held for 4,000 cycles, offset lists,
nested and wide arrays, bursts of backpressure, aborts and a reset. The
throughput job (2,000 instances of 32 to 64 bytes, twelve types, 120-cycle
reads) reaches 79 objects per 1,000 cycles against a target of 60, with and
without referent tagging.

The two-slot cases run both slots at once, with the entries of both slots
interleaved on the stack and each slot's results compared on their own. They
are listed below.

==============================  =========================================================
Case                            Contents
==============================  =========================================================
Two slots, same job             A copy of slot 0's heap at slot 1's device base, with a
                                new reference bitmap in every bitmap descriptor, so a
                                descriptor taken for the wrong slot changes the slots
                                seen. Both reference modes.
Two slots, own heaps            Each slot a heap of its own, slot 0 in one reference
                                mode and slot 1 in the other
Split changing                  24 types sharing cache indexes, ``split_i`` toggled
                                every 20 to 300 cycles
One slot aborts                 Each slot aborted 400 to 1,500 cycles in, while the
                                other slot's reads are in flight. The other slot's
                                results must be complete, and nothing of the aborted
                                slot may leave after the abort.
Faulted read                    One read of each kind (header, fill or list, slot) of
                                each slot delivered with ``err`` or ``poison``, the slot
                                aborted three cycles later. ``rd_fault_addr_o`` is
                                checked, two cycles after the first faulted beat,
                                against the read as issued.
Faulted slot line               A slot line of each slot delivered with ``poison``, and
                                one with ``err``, each checked as above
Abort and reload                Every output closed, slot 1 aborted and loaded again
                                while its items wait behind slot 0's, then the
                                outputs opened. Nothing of slot 1's old job may
                                leave or be counted.
==============================  =========================================================

The memory model delivers every read of an aborted slot, and every faulted
read, without waiting for room, as the memory request unit does.

The discovery cases run reference objects of both kinds with the header at
each granule of its line and the referent in the header line, the next line
and lines further on, in both modes. Soft references take timestamps below,
equal to and above the soft clock, and with equal upper halves and lower
halves on either side. Three headers of each invalid reference kind of
section 2.8 are added, and other objects whose types carry random reference
fields. The expected tags (list, holder and value) and slots are worked out
from the object format of the interface specification. The cases are listed
below. With ``+references`` the testbench runs only these and the faulted
slot line case.

=================================  =========================================================
Case                               Contents
=================================  =========================================================
References, 64-bit and compressed  The heap above, discovering, with a soft clock whose
                                   halves are both inside their range
The same, not discovering          The same heap and stack, so every referent is an
                                   ordinary slot and every type is valid
The same, soft clock zero and      Discovering, so no soft referent, or every soft
at the top                         referent whose timestamp is not all ones, is tagged
Two slots, slot 1 discovers        A compressed reference heap in slot 1 beside a 64-bit
                                   mixed heap in slot 0, which does not discover
=================================  =========================================================

6.3 Throughput of the instance
------------------------------

The four-instance throughput job on the 4 MiB benchmark heap
(``make perf``, perf_bench4m) marks at least 69.9 objects per 1,000 cycles per
instance (target 60), with a termination latency of 29 cycles. With five slot
read ids it reached 58.0, because all five were busy in 88 percent of the
cycles, so ranges waited in the generator, dispatch stopped and header lines
held their ids. These figures were measured on the one-slot instance of
release 1.0, and the two-slot instance has not been run yet.

7 Implementation
================

The unit synthesis estimate (``make -f tools/synth.mk
build/synth/units/scanner/summary.txt``, ASAP7 slow corner, 1,739 ps, with
clock gating) is listed below for the scanner of the two-slot release and for
the scanner with referent tagging and the two-stage fault address, both
synthesized on the same day with the same settings.

==================  ==============  ===============  =========  ====================
Measure             Two slots       With referents   Change     Budget of the change
==================  ==============  ===============  =========  ====================
Cells               17,151          18,505           +1,354     +2,300
Registers           5,884           6,228            +344
Clock gates         414             431              +17
Slack at 1,739 ps   +22 ps          +11 ps
==================  ==============  ===============  =========  ====================

The registers added are the referent fields of the lookup stages (stages 3
to 5), of the two range queue entries, the two header-line jobs (with the
holder granule) and the eight slot read records, the extractor's referent,
holder and compare registers, the tag in the two reference queue entries,
and the two fault address stages, less the 25 carries per read id that the
single-stage fault address kept. The latest path still runs from the list
walker's word register to ``work_inc_o``. The wide steps of the change are
split over two cycles each: the timestamp compare into 32-bit halves and a
combine, the holder into a 6-bit difference and a decrement of the upper
bits, and the fault address into two halves.

The earlier figures below were taken without clock gating, against the
two-slot budget of 25,100 cells. The area cuts read header words from the
line RAM, keep parked objects on their header lines and use one adder in the
read translation with a two-entry output queue. The address split that
followed them adds each address in two halves, registers the second stage of
the translation and a third output queue entry, and keeps the carry of each
read id.

==================================  ===============  ===============  ===============  ===============
Measure                             Before the cuts  After the cuts   Address split    Budget
==================================  ===============  ===============  ===============  ===============
Cells                               26,050           23,757           24,106           25,100
Registers                           6,416            5,746            5,872
Slack at 1,739 ps                   26 ps            39 ps            21 ps
==================================  ===============  ===============  ===============  ===============

The largest flop arrays are the header read records (13 entries of 46
bits), the range queue (2 entries), the parking table, the write buffer (one
beat), the offset list records and the lines of the eight slot reads. The
lines of the slot reads serve the fault address and the holder of a
referent in a slot line.

Synthesis of the instance (``make synth``) keeps every scanner register bit,
so the equivalence check can pair each with one bit of the netlist. No bit is
constant, unread or equal to another. To keep it so, queues and stage
registers hold only the bits that can vary, as listed below.

==============================  ===============================================
Register                        Bits kept
==============================  ===============================================
Read request queues             Line address and read index of their own rank.
                                The kind, line flag and low address bits are
                                added at the pick.
Output queue                    Address bits 47:5, line flag and id, with the
                                slot and live flag in the queue. The heap class
                                and the low address bits are added at the output.
Continuation queue              Granule and chunk. The entry kind is added at
                                the output.
Range queue                     Slot once, position of the object in its line, and one
                                64-bit field that holds an instance's
                                reference bitmap or an array's granule (from
                                bit 2) and next chunk, and the referent fields
Lookup stages 3 to 5            The referent's valid flag, list and g. Its
                                word in the line is formed at dispatch.
Descriptor offsets              Bits from 4 up, with one flag that is set when
                                bits 3:0 of the header word are not zero
Sizes, ends, first slots        Bits from 4 up
Last slots, list end            Bits from 2 up
List entries                    Bits 31:2 of each word
Lookup stage 2                  The descriptor fields that are checked
==============================  ===============================================

The header read records and the header words are read through selects padded
with zeros to every index value, so no read passes the end of an array whose
size is not a power of two. The header line queue has eight places for the
six header lines for the same reason.
