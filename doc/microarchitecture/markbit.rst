.. ============================================================================
.. markbit.rst : mark-bit unit microarchitecture
.. ============================================================================

=============
Mark-bit unit
=============

1 Design
========

The mark-bit unit (``sbg_markbit``) tests and sets the mark of a granule in a
write-back cache of the bitmap. Each request carries a 36-bit granule index
(heap offset bits 39:4) and comes from one of three inputs: ring ingress
(``ring``), the reference filter (``local``) and the scanner's clears
(``clear``), each with the job slot it belongs to. A mark found clear is set
and pushed onto the mark stack as an object entry (kind ``EntryObject``, chunk
0, the request's slot). A mark found set, and every completed clear, counts
one on its slot's ``work_dec_o``.

The cache holds 128 lines of 64 bytes, ``Cfg.BitmapWays`` (4) ways by
``Cfg.BitmapSets`` (32) sets, so one region of 1 MiB fits exactly. A line
covers 8 KiB of heap, or 512 granules. The set index is granule bits 13:9
(heap offset bits 17:13) and the tag is the rest of the line number, granule
bits 35:14, less granule bits 17:16 (heap offset bits 21:20). Those two bits
name the owning instance, so they are equal for every granule that reaches one
unit. The unit keeps them once, in a register loaded by every admitted request.
Inside the unit a line is named by its slot above its 27-bit line number, so
the stored tag is 21 bits with the slot on top, and every compare of lines,
tags and MSHRs includes the slot. A lookup therefore hits only a line of its
own slot. The line of a granule of slot s is stored at ``ctx_i[s].bitmap_base
+ (granule >> 9) * 64``. The unit is built from the six modules below.

===================  ===============================================================
Module               Contents
===================  ===============================================================
sbg_markbit          Input registers, selection, admission, lookup and stage 2
sbg_markbit_tags     Tag flops with the stage 1 read, valid, dirty and lock flops
sbg_markbit_data     Data RAM, stages 3 and 4, push queue
sbg_markbit_miss     MSHRs, replay pool, read requests, fill beats
sbg_markbit_wb       Write-back buffer and 64-byte line writes
sbg_markbit_flush    Flush walk
===================  ===============================================================

1.1 Storage
-----------

The arrays are listed below. The line data is in a RAM macro. The tags are
in flops, because the instance's 16 KiB of SRAM macros are taken by the line
data, the mark stack, the read buffer, the descriptor cache and the scanner's
line storage. The valid, dirty and lock bits stay in flops because admission,
victim choice and the flush walk read them in the same cycle.

=====================  ===========  ======================================================
Array                  Size         Use
=====================  ===========  ======================================================
Line data              256 x 256    One ``sbg_ram_sp`` (fakeram7_256x256), two words a
                                    line, address ``{set, way, granule bit 8}``
Tags                   4 x 32 x 21  Flops, one array per way (2,688 bits), read in
                                    stage 1 with no register, slot in the top bit
Owner                  2            Heap offset bits 21:20 of the job's lines
Valid, dirty, locked   128 x 3      Flops, one bit each per way
Input registers        3 x 37       One ``sbg_bypass`` per input, slot and granule
MSHRs                  8 x 39       Line with slot, way, state, waiting count
                                    (``Cfg.Mshrs``) and address carry
Replay pool            32 x 15      Waiting requests as MSHR index and bit index
                                    (``Cfg.PoolEntries``)
Write-back buffer      512          One victim or flushed line
Push queue             2 x 37       Slot and granule of newly set marks waiting for the
                                    stack
=====================  ===========  ======================================================

1.2 Pipeline
------------

Every operation takes the same five stages, shown below. Stage 4 never stalls,
and stage 2 is the only stage that holds an operation back.

=====  =====================================================================
Stage  Work
=====  =====================================================================
0      Select one source: fill, replay, flush walk, then ring, local, clear
1      Read the four tags of the set from flops, compare them and every MSHR
       with the line
2      Hit: read the word. Miss: join or allocate an MSHR. Victim and flush
       beats, fill tags
3      Test the bit in the word read (or forwarded), set or clear it
4      Write the word or a returned fill beat, set the dirty bit, push,
       count, fill the write-back buffer
=====  =====================================================================

The RAM has one port, and a write in stage 4 takes it before a read in stage
2. A request therefore reads only when no older request is writing, and the
only older request that can still write its word after the read is the one in
stage 3. Stage 3 compares its word address with the write in stage 4 and takes
the written word when they match. This is the whole forwarding window, so a
request sees every older set bit and two requests for one granule produce one
newly set mark. Clears of a clear bit write nothing and need no push
credit, so a stream of them runs at one per cycle. Marks found already set
write nothing either, but the push credit counts every mark in stages 3 and 4
whether or not it will push, so a stream of them runs at two in three cycles.
A stream of newly set marks on hits runs at one every two cycles.

A returned fill beat goes straight into stage 4 and is written in the next
cycle, so it must find stage 3 empty. Stage 2 therefore reads nothing in a
cycle in which ``rd_room_o`` is high or a first beat arrives. While a read is
open, hits may lose every other cycle to the room (section 2.3).

2 Requests
==========

2.1 Admission
-------------

Each input passes a one-entry register (``sbg_bypass``) whose ready output is
the register being empty. An empty register passes its input straight to
admission, and a request that admission does not take in its first cycle is
held there. The ready outputs are therefore flops, and no stall of the
pipeline reaches the filter, the ring port or the scanner in the same cycle.
A source that is taken every cycle keeps its register empty and runs at one
request per cycle.

An input request enters stage 1 only when the resources it may need are free,
so a miss never waits in stage 2 for an MSHR, a pool entry or a way. Fills and
replays would otherwise queue behind a stalled miss and never free what it
waits for. A request is admitted when all of the following hold:

* no fill, replay or flush walk wants stage 1 in this cycle;
* free MSHRs and free pool entries each exceed the input requests in stages 1
  and 2;
* the unlocked ways of its set exceed the input requests in stages 1 and 2
  that fall in the same set.

While ``split_i`` is high, the unlocked ways of the request's own half (ways
2s and 2s+1 for slot s) must also exceed the requests of its slot in stages 1
and 2 that fall in the same set.

Among the inputs, ring ingress goes first, then the filter, then the clears.
Only the first valid input of a slot that is neither loading nor aborting can
be taken, so the lock bits are read for its set alone. An input of a loading
or aborting slot is taken and dropped.

2.2 Lookup
----------

Stage 1 reads the four tags of its set from the flops and compares them in
the same cycle. Tags are written only by a fill in stage 2, one way at a
time. A tag written in the current cycle is not in the flops yet, so stage 1
takes the fill's tag for that way when the sets match.

Stage 1 compares the line with the tags of its set and the lines of all MSHRs,
as they stand in that cycle. Stage 2 can change the valid bits and MSHRs in
the same cycle, so stage 1 is patched with what stage 2 does:

* a line that stage 2 allocates becomes an MSHR match, so a second miss to
  one line in the next cycle joins the first one's MSHR;
* a way that stage 2 chooses as a victim no longer hits;
* a line whose fill passes stage 2 hits in its way;
* an MSHR that stage 2 frees no longer matches.

Stage 2 then acts on the lookup as shown below.

====================  ====================================================
Lookup                Action in stage 2
====================  ====================================================
Hit                   Read the word (waits for a stage 4 write or push room)
MSHR match            Join: take a pool entry, leave the pipeline
Miss                  Allocate an MSHR and a pool entry, lock a way, leave
                      the pipeline, and start the victim if the way is valid
====================  ====================================================

A mark can only be read into stage 3 while the push queue has a slot for
every mark in stages 3 and 4 and one more, so the push in stage 4 always
fits. A slot is held from the read in stage 2 until the stack takes the
entry, which is four cycles when the stack is ready, and newly set marks read
at most two words in four cycles. The queue therefore has two slots, and it
holds only the granule.

2.3 Misses and replay
---------------------

A miss picks among the unlocked ways it may use: while ``split_i`` is high the
two ways of its own slot, otherwise all four. It takes an invalid one if
there is one, else the first after a rotating pointer. A request admitted
just before the split rose may find both ways of its slot locked, and then
takes any unlocked way, which admission guarantees. Lines in the other
slot's ways stay and hit, so neither edge of the split needs a flush. The way
is locked until the MSHR is freed. The MSHR issues a 64-byte read (range
``RngBitmap``, slot and id the MSHR's) through a three-cycle address path.
Each half of the slot's bitmap base is selected into a register of its own a
cycle ahead of its add, the low half first, and the line is read from the
MSHR, which holds it unchanged while the read is in the path. The slot of an
MSHR is the top bit of its line. Bitmap lines are 64-byte aligned, so the adders
and the request register carry address bits 47:6 only, and the high half
adds the six line bits above the low half. A read waits while the write-back buffer is busy at the
time of the allocation, because that buffer may hold the same line, and
the memory unit orders a read behind a write only once the write has been
handed to it. A miss that evicts a valid line also waits until the
write-back buffer has released that line, because the fill's beats are
written into the victim's way as they arrive.

Each kept beat of the response goes straight into stage 4 and is written
into the way of its MSHR in the next cycle. Only the MSHR of the line is held, until its tags are written in stage 2. The fill then goes down the pipeline
ahead of all other sources and passes stage 2 once, which sets the tag valid
and marks the MSHR done. A request can join an MSHR until that moment, and
later ones hit.

``rd_room_o`` is a flop. It is high only while a read is open (an MSHR whose
read has been issued) and no line is held, and it falls in the cycle after a
first beat arrives. The memory unit starts a line only on room and presents
its first beat in the next cycle and its second beat in the cycle after, so
stage 2 reads nothing in a cycle with room or with a first beat arriving, and
every beat finds stage 3 empty. When the room held off a read in stage 2 (a
hit, a victim beat or a flush beat), the room is taken back for the next
cycle, so a hit stream loses at most every other cycle while a read is open.

A beat with ``err`` or ``poison``, and every beat of a loading or aborting
slot, may arrive without room. Such a beat is dropped, and a line cut off
after a kept first beat releases its hold. The last dropped beat of a
faulted read leaves its MSHR waiting for the slot's abort, and one of an
aborting slot marks it done without a fill. Until the abort arrives, stage 1
still matches the faulted MSHR's line, so a later request to that line joins
it. The abort marks the MSHR done, and every request waiting on it replays
as a dead replay that retires in stage 2 with no read, mark or push. In the cycle after the first
faulted beat, ``rd_fault_addr_o`` gives the line address of that read. It is
added again from the MSHR's line and its slot's base, with the carry between
the halves kept per MSHR when the read was issued, so both halves add side by
side.

Pool entries of a done MSHR replay one per cycle through the whole pipeline.
The way stays locked while any entry of its MSHR waits, so a replay always
hits, and the MSHR is freed in stage 2 by its last replay. Duplicates in the
pool therefore yield one newly set mark and already-set results for the rest.

2.4 Victims
-----------

The victim's tag is invalidated in the cycle it is chosen, so no later request
can hit it. Stage 2 keeps the requester's line and records only the victim's
way. While the victim's first beat is in stage 2, stage 1 cannot advance, so
the tag read of stage 1 is pointed at the victim's set and the victim's line
is rebuilt from its way's tag, the owner bits and the set, so it keeps the
slot of the line and not of the request that evicted it. The write-back
buffer takes that line with the first beat, and the second beat takes it back
from the buffer. The way is locked, so no fill changes its tag before the
victim has left. Every victim, clean or dirty, then occupies stage 2 for two
beats and reads both words through the pipeline behind every older request, with
the same forwarding. Each beat is stored into the write-back buffer in stage
4. The dirty bit is tested when the second beat is in stage 4, after every
older write to the line. A dirty line becomes a 64-byte write with full
strobes to its own slot's bitmap, and a clean one releases the buffer. The dirty bit is cleared only
there, never by the fill that follows. A victim can only start while the
buffer is free, and the buffer is released when the memory unit accepts the
write. The buffer takes the line and its slot's bitmap base when the first beat is read
in stage 2 and computes the write address (bits 47:6) over the next two
cycles, before the second beat can reach stage 4.

3 Flush, abort and load
=======================

3.1 Flush
---------

``flush_i[s]`` (the DONE flush of slot s) queues a walk for that slot, and one
walk runs at a time, slot 0 first. The walk waits until slot s has no MSHR
and no request in the pipeline, then visits all 128 ways, one a cycle while
stage 0 is not needed for a fill or a replay. A way that holds a valid dirty
line of slot s goes down the pipeline like a victim and shares it with the
other slot's requests, which are admitted in every cycle the walk does not
take stage 0. Its line is taken from the tag read in stage 1. In stage 2 the
flush checks the way again, in the cycle it takes it: the way must still be
valid, unlocked, dirty and hold a line of slot s. If it does, the tag is
invalidated and both words are read into the write-back buffer. If not, the
flush leaves, because the other slot has taken the way since the walk chose
it. ``flush_done_o[s]`` rises once the walk is over, no flush is left in the
pipeline and ``wb_idle_o[s]`` is high, and it stays high until the slot's
next load or abort.

3.2 Abort and load
------------------

``job_abort_i[s]`` is held until the slot's next load, and ``job_load_i[s]``
is a one-cycle pulse. Both clear the slot's state in every cycle they are
high, as listed below, and leave the other slot's alone.

=====================  ======================================================
State                  Action
=====================  ======================================================
Lines                  A way is cleared (valid and dirty) only if its tag
                       names a line of the slot and the way is unlocked in
                       that cycle. A victim choice of the same cycle wins.
Input registers        Items of the slot are taken and dropped
Stages 1 and 2         New requests of the slot leave the pipeline
Replays                Go on to stage 2 and retire there without a read,
                       freeing the pool entry and, with the last one, the
                       MSHR and its way
Stages 3 and 4         Requests of the slot set no dirty bit, push nothing
                       and count nothing
MSHRs                  Waiting ones, and those whose read is still in the
                       address path, go to done without a fill. A read in
                       flight is dropped when it returns.
Write-back buffer      A line of the slot is dropped instead of written
Flush walk             A walk of the slot stops and reports no flush
=====================  ======================================================

An aborted slot's MSHRs and pool entries retire through stages 1 and 2, and a
miss of the other slot can hold stage 2 while its victim waits for the
write-back buffer, whose line may wait for that slot's write responses. The
abort drain therefore does not wait for them: ``wb_idle_o[s]`` counts only
write-backs, and ``mshr_idle_o[s]`` (registered, low while an MSHR or pool
entry of the slot is busy) holds the slot's next descriptor fetch in the job
unit instead. ``job_abort_i[s]`` stays high until that load, so the dead
replays still see the abort, and a load finds no MSHR of its slot.

3.3 Write-back count
--------------------

``wb_idle_o[s]`` is a flop that is low while a write-back of a line of slot s
is between its victim choice or flush pick and the memory unit's acceptance
of the write, wherever it is (stage 1 or 2, the victim beats, the write-back
buffer). It falls in the cycle after the victim choice or pick and rises in
the cycle after the handshake, so together with the memory unit's write count
it has no gap.

4 Outputs
=========

Each operation leaves stage 4 with the results below.

======================  =============================  =========================
Result                  Output                         Count
======================  =============================  =========================
Mark newly set          Push of ``{EntryObject, 0,     ``obs_mark_o[slot]`` pulse
                        slot, granule}``
Mark already set        None                           ``work_dec_o[slot]`` = 1
Clear (set or not)      None                           ``work_dec_o[slot]`` = 1
======================  =============================  =========================

5 Verification
==============

5.1 Pipeline model
------------------

The Murphi model ``model/markbit.m`` follows the pipeline cycle by cycle with
two slots, the tag array, MSHRs, replay pool, forwarding, victims, fill beats
written from stage 4 as they arrive, the room flop with its one-cycle yield,
the victim wait before a read, the write-back buffer, a memory that answers in any order and holds a read behind
a write of its line, the flush walk and the abort. A line index names its
slot, and each slot has its own bitmap in memory. Each rule is one clock with
the environment's choices: a new request of either slot, which read returns,
whether the outstanding write lands, and whether the split is high in that
cycle. A separate rule raises the abort of slot 0 at any time before its
flush is done, and it is held until nothing of the slot is left in the unit.
A slot whose requests are all answered asks for its DONE flush, and one walk
runs at a time while the other slot's requests go on. A ghost bitmap is
updated in stage 3 and checked against every bit stage 3 reads. The model
checks the properties below.

* Every bit reported newly set in a slot that is not aborting is held by
  memory, a write in flight, the write-back buffer, a RAM way holding its
  line or the write in stage 4.
* Once a slot's flush is done and none of its writes is in flight, its
  memory equals its ghost bitmap, and it keeps no dirty line.
* A request hits, reads and writes only a way holding its own line, and joins
  only an MSHR of its own line, so no line takes the other slot's request.
* Every MSHR holds a locked way, and a fill goes only to a locked invalid way.
* Every request gets exactly one result, and a mark is reported newly set
  only when the ghost bit is clear.
* A line that is invalid is dirty only while its eviction is in progress.
* No state is stuck. When both jobs are over the model starts again, so a
  state whose every successor is itself is reported as a deadlock. Livelock
  is not checked.

Covers show a flush of one slot while the other slot allocates, an abort
clear decided in the same cycle as the other slot's victim choice, dirty
lines of each slot written back, an aborting slot emptied and a flush that
finishes while the other slot runs. The model runs one set of two ways, so a
slot owns one way while split, two lines per slot, two granules per line in
two words, two MSHRs, two pool entries and a one-entry push queue that the
stack drains every cycle. Slot 0 (the one that may abort) gets one mark and
slot 1 two. It explores 977,197 states in 169 seconds on two threads.
With stack backpressure, two marks for each slot did not finish in five
minutes (over 2.4 million states with 520,000 still queued), nor did this
configuration. One mark for each slot finishes, but never brings an abort
clear and a victim choice together. The model leaves out clears, stack backpressure, load,
reset, a second abort or a retry of a slot, an abort of slot 1 (the rules
are the same for both slots), read errors, the address arithmetic, the input
registers and the input priority (it has one input), and four ways. Like the
unit, it looks the tags up in flops in stage 1. The release 1.0 model, with
one slot, two marks and a clear, stack backpressure and three lines in one
set, explored 443,317 states with no error before this change.

5.2 Findings
------------

The points below were found with the model or settled while writing it.

* Reserving one way per request in flight across all sets stopped a second
  request to a set with one unlocked way, so the model never saw a join. The
  reservation counts only requests in the same set.
* A request may join an MSHR whose fill has already been selected but has not
  passed stage 2. Only a join after that point is an error.
* Without the stage 1 compare against the line allocating in stage 2, two
  misses to one line in consecutive cycles allocate two MSHRs, and stage 3
  reads a stale bit.
* Without forwarding from stage 4, two replays of one granule in consecutive
  cycles both report it newly set.
* Without the stage 2 block on room, a hit read in a cycle with room is still
  in stage 3 when the second beat of the line started on that room arrives.
* A miss with a valid victim that reads at once lets its own line's beats
  overwrite the victim's second word while room holds that word's read in
  stage 2. The read therefore waits for the write-back buffer's release, and
  the set 5 case of ``unit_markbit`` drives it.
* Removing the stage 1 compare against the victim changes nothing, because a
  victim holds stage 2 for its two beats and the request in stage 1 looks up
  again. The compare is kept because it is cheap and guards a later change
  to the victim timing.
* Resource stalls in stage 2 can deadlock fills and replays behind a miss, so
  resources are checked at admission instead.
* A flush or abort clear decided on the flops of an earlier cycle, which also
  clears the way's lock, removes a way that the other slot's miss has just
  locked. The model with that rule (``FIX_CLEAR_RULE`` 0) stops on an MSHR
  whose way is unlocked, after an abort clear of slot 0 met a victim choice of
  slot 1 in the same set. The clear therefore checks slot and lock in its own
  cycle, and a victim choice of that cycle wins.
* A request admitted just before the split rose can find both ways of its slot
  locked. Stalling it in stage 2 would hold the replays that free those ways,
  so it takes any unlocked way. Admission while split also counts the slot's
  own ways. Without that count (``FIX_SPLIT_ADMIT`` 0) the model finds no
  error, because of the fallback, but requests would often leave their half.

Each counterexample is a directed case in a testbench, the two-slot ones in
``tb_markbit_slots.sv``.

5.3 Proofs
----------

The harness ``formal/markbit/fv_markbit.sv`` runs two sets of two ways, two
MSHRs and four pool entries over five lines, with up to four requests, any
stack backpressure, reads answered after any delay and in any order, and
writes accepted after any delay. A symbolic granule is watched. The RAM
wrapper is replaced by ``fv_ram_sp.sv``, which keeps bit 37 of each word, and
the symbolic granule is bit 37 of either word of its line. The bit position is
a constant of the harness rather than an assumption, so the other bits of the stage 3 and 4 words and the write-back buffer drop out of the proofs. Memory answers with zeros except for the symbolic bit, which starts at
a free value, and a write lands when it is accepted. The tags are the same
flops as in the full configuration.

no_lost_mark narrows the harness further (define ``KEEP_SYMBOLIC``). The
watched granule is in line 0 and is never cleared, and the filter input stays
idle. Requests hit bit 36 or 37 of either word, and bit 36 stands for every
other granule of its word, because the test-and-set logic treats every bit of
a word alike. Set 0 holds lines 0, 2 and 4, so the third of them evicts one of
the first two soon after reset.

no_lost_mark_deep checks the same properties past that depth, in a narrower
environment (defines ``SCRIPTED`` and ``FAST_MEMORY``). Marks of lines 0, 2, 4
and 0 again arrive on the ring input in that order, each offered from the
cycle after the one before was taken, at bit 36 or 37 of either word. A free
count of one to four ends the sequence, and the flush may follow. Memory takes
every request at once and starts a line as soon as one is open and room
allows, in any order among the open reads, and the stack backpressure stays
free. The third mark evicts line 0 and the fourth reads it back, so the proof
spans a dirty eviction, the refill of the same line and a dirty flush.

Every proof also checks that every returned beat finds stage 3 empty, which
is the condition that lets a beat go straight to stage 4.

two_slots runs the configuration of no_lost_mark with both slots (define
``TWO_SLOTS``). Ring and clear requests carry a free slot, the watched granule
has a free slot that never loads or aborts, the split may change in any cycle,
and the other slot may flush, load or abort in any cycle. Its abort or load
may end only once its reads are answered and ``wb_idle_o`` of that slot is
high, as the job unit's drain waits. Slot 1's bitmap is placed at 4 GiB, so
an address names its slot. Besides the properties of no_lost_mark for the
watched slot, it checks that a request hits only a valid way of its own slot,
that every request write in stage 4 lands in a way last filled with its own
slot's line, that ``wb_idle_o`` is low in the cycle after a victim choice of
the slot and while the slot's write is offered, that every read and write
goes to its own slot's bitmap, and that the flush is done only with the
write-back count idle.

The proofs are listed below. ``make formal`` runs each one under its row name
in ``dv/lists/formal.list``. Times are wall-clock times on the shared build
machine. Those of the three cover rows were taken after the fill buffer was
removed, and the others before.

===================================  =======  ==========  =====  ======  ============================================
Row                                  Mode     Engine      Depth  Time    Property
===================================  =======  ==========  =====  ======  ============================================
formal_markbit_no_double_mark        bmc      abc bmc3    24     166 s   Reports of the symbolic granule never
                                                                         exceed one plus its clears, no result comes
                                                                         without an open request, memory sees only
                                                                         whole bitmap lines, no line is valid in two
                                                                         ways of a set, every returned beat finds
                                                                         stage 3 empty
formal_markbit_no_lost_mark          bmc      abc bmc3    26     592 s   A set bit of the watched granule is held in
                                                                         memory, a RAM way owning its line, the stage
                                                                         4 write or the full write-back buffer, every
                                                                         write of its line carries it, and after the
                                                                         flush it is in memory, together with the
                                                                         properties above
formal_markbit_no_lost_mark_deep     bmc      abc bmc3    40     49 s    The properties of no_lost_mark, with the
                                                                         requests in a fixed order of lines
formal_markbit_reach                 cover    smtbmc      22     19 s    A newly set mark of the symbolic granule (at
                                              yices                      cycle 17)
formal_markbit_reach_evict           cover    smtbmc      26     211 s   The host's bit in a RAM way (cycle 10) and in
                                              boolector                  the stage 4 write (cycle 15), a dirty
                                                                         eviction of line 0 written with the bit
                                                                         (cycle 24)
formal_markbit_reach_flush_free      bmc      abc bmc3    33     93 s    A completed flush that wrote the bit of line
                                                                         0 back (cycle 29), in the configuration of
                                                                         no_lost_mark
formal_markbit_reach_flush           bmc      abc bmc3    40     12 s    A completed flush that wrote the bit of line
                                                                         0 back (cycle 30), in the configuration of
                                                                         no_lost_mark_deep
formal_markbit_reach_refill          bmc      abc bmc3    40     15 s    The refill of line 0 after its dirty
                                                                         eviction, holding the bit in a RAM way
                                                                         (cycle 39), in the configuration of
                                                                         no_lost_mark_deep
formal_markbit_two_slots             bmc      abc bmc3    22     436 s   No lost set bit of the watched slot, no
                                                                         request on the other slot's line, write-backs
                                                                         counted, own bitmap per slot, with the other
                                                                         slot's flush, load and abort and the split
                                                                         free
formal_markbit_two_slots_cover       cover    smtbmc      22     165 s   An abort clear with a locked way in set 0
                                              yices                      (cycle 13), the watched bit in a RAM way
                                                                         (cycle 10), a victim of the other slot's
                                                                         line (cycle 16), the watched bit in the
                                                                         stage 4 write (cycle 15)
===================================  =======  ==========  =====  ======  ============================================

The proofs are bounded. The register that selects the slot's bitmap base
ahead of the read address adders added one cycle to every miss, so each
event below lies one or two cycles later than with the one-slot unit, and the
depths were raised to match. With free requests and free memory, a dirty
eviction of line 0 is written to memory at cycle 24 and a dirty flush of it
completes at cycle 29 (cycle 30 with the fixed order). Writing fill beats
straight into the data RAM brought the first newly set mark from cycle 20 to
cycle 17, and the host's bit reaches a RAM way at cycle 10 instead of 15. The
eviction cover runs on boolector. Run both ways on the unit before this
change, it took 163 s of processor time on boolector against 276 s on yices
for the same cover statements. The earliest refill of line 0 after its eviction
reaches a RAM way at cycle 39 with the fixed order. The search with free
requests (task refill_free of ``reach.sby``, with a memory that answers at
once) found no refill before cycle 38 with the one-slot unit. It took 590 s
and 1,056 s in two runs on the shared machine, so it is not in the list, and
it was not run for the two-slot unit. no_lost_mark covers the dirty eviction
within its 26 cycles, and only no_lost_mark_deep reaches the refill and the
dirty flush. two_slots stops at 22 cycles, which reach the other slot's
victims (cycle 16) and an abort clear against a locked way (cycle 13) but
not a dirty eviction of the watched line.

Each cycle past 20 roughly doubles the solver's time of no_lost_mark. The
runs below tried to take it past cycle 38 or to make it unbounded, and none
of them decided the property of the watched bit. They are not in the list.

==========================================  =================================================
Run                                         Result
==========================================  =================================================
abc pdr, no_lost_mark configuration         Three properties proved, the others open after
                                            5 minutes at frame 19
abc pdr, registers without reset started    Three proved, the others open after 17 minutes
at zero                                     at frame 15
abc pdr, as above with marks of set 0 on    Three proved, the others open after 20 minutes
the ring only and the stack always ready    at frame 18
k-induction (smtbmc yices), depth 6 and 12  The base case holds. The step fails from states
                                            that reset cannot reach, such as a completed
                                            flush with the bit held only by a dirty way
abc bmc3, marks of set 0 on the ring only   The same doubling, cycle 20 in 11 s
and the stack always ready
abc bmc3, two requests                      The same doubling, cycle 20 in 18 s
==========================================  =================================================

An unbounded proof needs invariants that tie the tags, the MSHRs, the pool, the pipeline and the write-back buffer to the watched bit,
so that the induction step starts only from states that reset can reach.

The same properties run in simulation as assertions at the end of the modules
listed below. The watched granule of ``sbg_markbit`` is the first one newly
set after a load.

==========================  ==================  ===============================================
Assertion                   Module              Property
==========================  ==================  ===============================================
a_never_marked_twice        sbg_markbit         The watched granule is not newly set twice
                                                without a clear in between
a_victim_keeps_mark         sbg_markbit         A victim or flush beat of the watched line,
                                                while the cache holds the only copy of its set
                                                bit, carries the bit and finds the line dirty
a_flush_keeps_mark          sbg_markbit         When the flush is done, no set watched bit is
                                                left only in the cache
a_one_copy                  sbg_markbit_tags    A fill never makes a second valid way of its
                                                line in the set
a_beat_meets_empty_stage    sbg_markbit_data    A returned fill beat finds stage 3 empty
a_fill_second_beat          sbg_markbit_miss    A second beat belongs to the line whose first
                                                beat is held
a_own_slot_hit              sbg_markbit         A hit in stage 2 is a valid way of the
                                                request's own slot
a_own_slot_join             sbg_markbit         A join is to an MSHR of the request's slot
a_wb_counted                sbg_markbit         A write of slot s is offered only while
                                                ``wb_idle_o[s]`` is low
a_victim_counted            sbg_markbit         ``wb_idle_o[s]`` is low in the cycle after a
                                                victim choice of a line of slot s
a_done_idle                 sbg_markbit         ``flush_done_o[s]`` implies ``wb_idle_o[s]``
a_take_own_line             sbg_markbit_tags    A flush takes only a valid unlocked way
==========================  ==================  ===============================================

5.4 Testbench
-------------

The testbench ``dv/unit/markbit/tb_markbit.sv`` runs the full configuration
against a memory with random latency, out-of-order responses and write
backpressure, which holds a response while a write of its line is in flight.
Requests go to nine lines in each of three sets, with a third of them repeats
of recent granules, so lines are evicted constantly, clean and dirty. A
scoreboard checks that each granule is reported newly set at most once until
it is cleared, that every request is answered, and after each flush that
memory holds exactly the expected marks. It runs the directed cases from the
model, random traffic with the stack held off, slow memory, clears followed by
marks of the same granules, the same bitmap after a completed job, an abort in
mid-traffic and a reset in mid-traffic, each followed by a clean job, and a
ring request waiting in the first cycle after reset. A run fails unless some
line arrives on room that held back a read in stage 2, and unless a line
arrives while a dirty victim of set 5 is still in stage 2. With four lines
resident and no read open, 32 back-to-back clears of clear bits must be taken
in 32 cycles and all answered, since room holds stage 2 only while a read is
open. The waits for the
writes after a flush and for the abort drain give up after the drain limit
and count an error. Every case runs in slot 0 with slot 1 idle, and the memory answers
the reads of an aborting slot without waiting for room, as the memory unit
does. The abort is held until every read is answered and ``wb_idle_o[0]`` is
high, as the job unit's drain waits.

The testbench ``dv/unit/markbit/tb_markbit_slots.sv`` runs both slots, with
each slot's bitmap at its own base and a scoreboard per slot. Its cases are
listed below. After each DONE flush the slot's memory must hold exactly its
expected marks, no write of an aborted slot may reach memory once its drain
is over, every write must come while its slot's ``wb_idle_o`` is low, and
every read and write must fall in its own slot's bitmap.

===========================  ====================================================
Case                         Sequence
===========================  ====================================================
Flush meets allocation       Slot 0 fills set 3 with dirty lines, then its DONE
                             flush walks while slot 1's misses allocate in set
                             3, over several offsets and memory latencies until
                             a flush finds its way taken since the walk chose it
Abort meets allocation       Slot 0 aborts in the cycle that a slot 1 miss
                             chooses a way of slot 0 as its victim, then slot 0
                             reloads and runs a clean job on the same set
Split change                 Lines of both slots in all four ways of set 7, then
                             the split rises, both slots hit and miss, and the
                             split falls and rises again. While split, every
                             allocation after the first four cycles must be in
                             the slot's own two ways.
Held cross-slot write-backs  Slot 1 evicts slot 0's dirty lines while writes are
                             held, then slot 0 aborts and retries on a cleared
                             bitmap. Again before slot 0's DONE, whose flush
                             must not finish while its write-back is held.
Faulted fill                 A read of slot 0 returns with ``err``, and
                             ``rd_fault_addr_o`` must give its line address in
                             the cycle after the first beat. Slot 0 then aborts
                             and slot 1 completes.
Join to a faulted fill       A read of slot 0 returns with ``err``, and two
                             more requests to its line arrive 30 cycles before
                             the abort. They must join the faulted MSHR, and
                             slot 0 must push nothing and set no mark until its
                             abort is over. Slot 1 completes.
===========================  ====================================================

A run fails unless it sees a flush that found its way taken, a victim choice
that met an abort clear, allocations in the slot's own ways while split,
victims of the other slot's lines, held write-backs, the fault and a join to
a faulted MSHR.

6 Synthesis
===========

The unit is synthesized alone at the slow corner with
``make -f tools/synth.mk build/synth/units/markbit/summary.txt``. The
estimates of the builds so far are given below. Two register-file macros for
the tags would save about 10,000 cells but take the instance past its 16 KiB
SRAM budget.

==========================  ===========  ===========  ===============================
Build                       Cells        Registers    Slack at 1,739 ps
==========================  ===========  ===========  ===============================
First version               27,938       5,814        22 ps
Tags in macros              15,958       3,201        8 ps
Tags in flop RAM            26,327       6,105        32 ps
Input registers, tags read  24,558       5,682        16 ps
in stage 1
Two-line fill buffer        27,037       6,203        11 ps
One-line fill buffer,       24,328       5,609        1 ps
two-slot push queue
Address registers without   24,328       5,609        1 ps
their zero bits
One slot, later build of    24,405       5,609        -1 ps
the synthesis tool
Two slots                   26,570       5,952        9 ps
Fill beats straight to the  24,420       5,392        5 ps
data RAM, miss line read
from the MSHR table
==========================  ===========  ===========  ===============================

The last build drops the bits that synthesis had already removed: the six zero
bits of the read and write address registers, the 15 zero bits of the high
line half of the read address, and the stage 4 fill flag, which nothing read.
The figures do not move, and in ``make synth`` of the instance every register
bit of the unit is now kept. The build before it differs from its predecessor
as listed below.

* The fill buffer holds one line instead of two (512 data flops, the head and
  tail pointers and the second line's read multiplexer).
* The push queue has two slots of 36 bits instead of four stack entries of 64
  bits.
* Admission reads the lock bits of one set, the set of the first valid input,
  instead of one read for each input.

The tags (2,560 bits), the write-back buffer (512 bits), the replay pool
(480 bits) and the stage 4 word (256 bits) now hold most of the registers. A flop of an array with a write enable synthesizes to
three cells, the flop, an inverter on its output and the hold multiplexer, so
the tags alone take about 7,700 cells before their read multiplexers. The unit
remains above its budget of 23,000 cells. The next largest array is the
replay pool, which is sized by ``Cfg.PoolEntries``.

6.2 Two slots
-------------

The two-slot unit was built once more from the one-slot text with the same
synthesis build, which gives 24,405 cells, so the second slot costs 2,165
cells. The budget of 25,400 allows about 1,000, and the unit is 1,170 cells
over it. The new registers (343) are listed below.

=====================================  =========  =====================================
Addition                               Registers  Reason
=====================================  =========  =====================================
Slot bit in every tag                  128        A lookup hits only its own slot
Slot base register of the read         73         The slot's base is selected into a
address, with the line and MSHR index             register ahead of the adders
Slot base register of the write-back   42         As above, for the write address
Fault address and carries              50         ``rd_fault_addr_o`` one cycle after
                                                  the first faulted beat
Slots of items, pipeline and queues,   about 50
walk slot, pending and done flags,
write-back count
=====================================  =========  =====================================

Builds of variants, each synthesized alone, gave the figures below. The
synthesis tool trades spare time for area, so differences of about 150 cells
between builds are within its spread.

===============================================  ======  ===========================================
Variant                                          Cells   Note
===============================================  ======  ===========================================
Without the fault address                        26,209  Required by the memory unit's rules
Clear without the victim-choice term             26,416  The clear never touches a lock, so the term
                                                         is redundant; not taken, within the spread
Flush check without the dirty bit                26,485  Redundant behind the lock check; not taken
Write-back base selected without a register      26,575  No saving
``Cfg.PoolEntries`` 16 instead of 32             25,548  Saves about 1,000 cells, halves the waiting
                                                         requests; the configuration is shared
===============================================  ======  ===========================================

The last build removes the fill buffer. Fill beats are written into the
data RAM as they arrive, and stage 2 keeps its read port free in every cycle
in which a beat may arrive. The read path no longer copies the line and the
whole bitmap base into its select stage, and the slot of an MSHR is taken
from its line. The unit is now 980 cells below its budget of 25,400. The
replay pool remains the largest array that a configuration change can
shrink.

6.1 Timing paths
----------------

The paths removed or fixed are listed below, with the slack of the unit
synthesis before and after.

===============================  ===============================  ======  ==============
Start                            End                              Before  After
===============================  ===============================  ======  ==============
``ring_granule_i``               ``ring_ready_o``                 32 ps   Gone, the ready
                                                                          is a flop
Stage 2 stall                    ``ring_ready_o``,                n/a     Gone
                                 ``local_ready_o``,
                                 ``clear_ready_o``
===============================  ===============================  ======  ==============

The latest path of the last one-slot build runs from the set bits of the
stage 2 line to the way field of the stage 2 register, through the lock read
and the victim choice, with 1 ps to spare. In the two-slot build it runs
from the stage 2 line to the MSHR index of the stage 2 register, with 9 ps
to spare, and in the build without the fill buffer from the stage 2
operation to the stage 1 register, with 5 ps. Before the carry of each read was kept per MSHR, the fault address
path from ``rd_rsp_i`` to ``rd_fault_addr_o`` was the latest, with 7 ps. Synthesis trades spare time for area, so
the slack of this build says little about the margin of one path.
