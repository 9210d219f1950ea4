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
(``clear``). A mark found clear is set and pushed onto the mark stack as an
object entry (kind ``EntryObject``, chunk 0). A mark found set, and every
completed clear, counts one on ``work_dec_o``.

The cache holds 128 lines of 64 bytes, ``Cfg.BitmapWays`` (4) ways by
``Cfg.BitmapSets`` (32) sets, so one region of 1 MiB fits exactly. A line
covers 8 KiB of heap, or 512 granules. The set index is granule bits 13:9
(heap offset bits 17:13) and the tag is the rest of the line number, granule
bits 35:14, less granule bits 17:16 (heap offset bits 21:20). Those two bits
name the owning instance, so they are equal for every granule that reaches one
unit. The unit keeps them once, in a register loaded by every admitted request,
and stores 20-bit tags. The line of a granule is stored at ``bitmap_base +
(granule >> 9) * 64``. The unit is built from the six modules below.

===================  ===============================================================
Module               Contents
===================  ===============================================================
sbg_markbit          Input registers, selection, admission, lookup and stage 2
sbg_markbit_tags     Tag flops with the stage 1 read, valid, dirty and lock flops
sbg_markbit_data     Data RAM, stages 3 and 4, push queue
sbg_markbit_miss     MSHRs, replay pool, read requests, fill buffer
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
Tags                   4 x 32 x 20  Flops, one array per way (2,560 bits), read in
                                    stage 1 with no register
Owner                  2            Heap offset bits 21:20 of the job's lines
Valid, dirty, locked   128 x 3      Flops, one bit each per way
Input registers        3 x 36       One ``sbg_bypass`` per input
MSHRs                  8 x 38       Line, way, state and waiting count (``Cfg.Mshrs``)
Replay pool            32 x 15      Waiting requests as MSHR index and bit index
                                    (``Cfg.PoolEntries``)
Fill buffer            2 x 256      One returned line
Write-back buffer      512          One victim or flushed line
Push queue             2 x 36       Granules of newly set marks waiting for the stack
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
2      Hit: read the word. Miss: join or allocate an MSHR. Victim, flush and
       fill beats
3      Test the bit in the word read (or forwarded), set or clear it
4      Write the word back, set the dirty bit, push, count, fill the
       write-back buffer
=====  =====================================================================

The RAM has one port, and a write in stage 4 takes it before a read in stage
2. A request therefore reads only when no older request is writing, and the
only older request that can still write its word after the read is the one in
stage 3. Stage 3 compares its word address with the write in stage 4 and takes
the written word when they match. This is the whole forwarding window, so a
request sees every older set bit and two requests for one granule produce one
newly set mark. Marks found already set and clears of a clear bit write
nothing, so a stream of them runs at one per cycle. A stream of newly set
marks on hits runs at one every two cycles.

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

Among the inputs, ring ingress goes first, then the filter, then the clears.
Only the first valid input can be taken, so the lock bits are read for its set
alone.
``job_abort_i`` and ``job_load_i`` empty the input registers.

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

A miss picks an unlocked invalid way if there is one, else the first unlocked
way after a rotating pointer. The way is locked until the MSHR is freed. The
MSHR issues a 64-byte read (range ``RngBitmap``, id the MSHR index) through a
two-cycle address adder. Bitmap lines are 64-byte aligned, so the adder
and the request register carry address bits 47:6 only, and the high half
adds the six line bits above the low half. A read waits while the write-back buffer is busy at
the time of the allocation, because that buffer may hold the same line, and
the memory unit orders a read behind a write only once the write has been
handed to it.

The two beats of the response fill the one-line fill buffer. The fill goes
down the pipeline ahead of all other sources. Its first beat sets the tag
valid and marks the MSHR done in stage 2, and both beats are written in stage
4. A request can join an MSHR until that moment, and later ones hit.

``rd_room_o`` is a flop. It is high while the buffer is free, and it is also
raised in the cycle after the fill's first beat has been in stage 2. A fill
never stalls after stage 1, so stage 3 reads beat 0 and beat 1 in the two
cycles after that, and a line started on that room presents each beat only
after stage 3 has read the beat it replaces. The room falls in the cycle
after a first beat arrives, and the memory unit starts no second line before
the last beat of the first, so one line of storage is enough. A new line can
then start every six cycles while the fills pass stage 0 without waiting.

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
is rebuilt from its way's tag, the owner bits and the set. The write-back
buffer takes that line with the first beat, and the second beat takes it back
from the buffer. The way is locked, so no fill changes its tag before the
victim has left. Every victim, clean or dirty, then occupies stage 2 for two
beats and reads both words through the pipeline behind every older request, with
the same forwarding. Each beat is stored into the write-back buffer in stage
4. The dirty bit is tested when the second beat is in stage 4, after every
older write to the line. A dirty line becomes a 64-byte write with full
strobes, and a clean one releases the buffer. The dirty bit is cleared only
there, never by the fill that follows. A victim can only start while the
buffer is free, and the buffer is released when the memory unit accepts the
write. The buffer takes the line address when the first beat is read in stage
2 and computes the write address (bits 47:6) over the next two cycles, before the
second beat can reach stage 4.

3 Flush, abort and load
=======================

``flush_i`` stops input admission. Once the pipeline is empty and every MSHR
is free, a walk visits all 128 ways and sends each valid dirty way down the
pipeline like a victim without invalidating it. Its line is taken from the
tag read in stage 1. ``flush_done_o`` rises when
the walk is over, the pipeline is empty and the last write has been accepted,
and it stays high until the next ``job_load_i``.

``job_abort_i`` and ``job_load_i`` clear the valid, dirty and lock bits, the
pipeline, MSHRs, pool, fill buffer, write-back buffer, push queue and flush
state and the input registers. Nothing is written back. During an abort no
read or write request is raised and the read response ready stays high.

4 Outputs
=========

Each operation leaves stage 4 with the results below.

======================  =============================  =========================
Result                  Output                         Count
======================  =============================  =========================
Mark newly set          Push of ``{EntryObject, 0,     ``obs_mark_o`` pulse
                        granule}``
Mark already set        None                           ``work_dec_o`` = 1
Clear (set or not)      None                           ``work_dec_o`` = 1
======================  =============================  =========================

5 Verification
==============

5.1 Pipeline model
------------------

The Murphi model ``model/markbit.m`` follows the pipeline cycle by cycle with
the tag array, MSHRs, replay pool, forwarding, victims, fills, the write-back
buffer, a memory that answers in any order and holds a read behind a write of
its line, stack backpressure and the flush. Each rule is one clock with the
environment's choices (a new request, which read returns, whether the
outstanding write lands, whether the stack takes an entry). A ghost bitmap is
updated in stage 3 and checked against every bit stage 3 reads. The model
checks the properties below.

* Every bit reported newly set is held by memory, a write in flight, the
  write-back buffer, a RAM way holding its line or the write in stage 4.
* After the flush, memory equals the ghost bitmap.
* Every request gets exactly one result, and a mark is reported newly set
  only when the ghost bit is clear.
* A line that is invalid is dirty only while its eviction is in progress.
* No state is stuck. A finished job starts over, so a state whose every
  successor is itself is reported as a deadlock. Livelock is not checked.

Covers show that a cleared granule is marked again, dirty lines are written
back and lines are evicted with a hit to them in flight. The model runs one
set of two ways, three lines, two granules per line in two words, two MSHRs,
three pool entries, a two-entry push queue, two marks and one clear. It explores
443,317 states in under a minute. Three marks without a clear (209,689 states)
and two sets of one way with three marks and a clear (1,761,439 states) were
also run with no error. Three marks and a clear in the first configuration, or
four marks, do not finish in five minutes, and two sets of two ways were not
run because evicting in one set then takes five lines. The model leaves out
abort, load, read errors, the address arithmetic, the input registers and the
input priority (it has one input). Like the unit, it looks the tags up in flops
in stage 1.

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
* Removing the stage 1 compare against the victim changes nothing, because a
  victim holds stage 2 for its two beats and the request in stage 1 looks up
  again. The compare is kept because it is cheap and guards a later change
  to the victim timing.
* Resource stalls in stage 2 can deadlock fills and replays behind a miss, so
  resources are checked at admission instead.

Each counterexample is a directed case in the testbench.

5.3 Proofs
----------

The harness ``formal/markbit/fv_markbit.sv`` runs two sets of two ways, two
MSHRs and four pool entries over five lines, with up to four requests, any
stack backpressure, reads answered after any delay and in any order, and
writes accepted after any delay. A symbolic granule is watched. The RAM
wrapper is replaced by ``fv_ram_sp.sv``, which keeps bit 37 of each word, and
the symbolic granule is bit 37 of either word of its line. The bit position is
a constant of the harness rather than an assumption, so the other bits of the
stage 3 and 4 words, the fill buffer and the write-back buffer drop out of the
proofs. Memory answers with zeros except for the symbolic bit, which starts at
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

Every proof also checks that a returned beat never overwrites a beat of the
fill buffer that stage 3 has not read, which is the condition that lets the
fill buffer hold one line.

The proofs are listed below. ``make formal`` runs each one under its row name
in ``dv/lists/formal.list``. Times are wall-clock times on the shared build
machine.

===================================  =======  ==========  =====  ======  ============================================
Row                                  Mode     Engine      Depth  Time    Property
===================================  =======  ==========  =====  ======  ============================================
formal_markbit_no_double_mark        bmc      abc bmc3    24     231 s   Reports of the symbolic granule never
                                                                         exceed one plus its clears, no result comes
                                                                         without an open request, memory sees only
                                                                         whole bitmap lines, no line is valid in two
                                                                         ways of a set, no fill beat is overwritten
                                                                         before it is read
formal_markbit_no_lost_mark          bmc      abc bmc3    24     183 s   A set bit of the watched granule is held in
                                                                         memory, a RAM way owning its line, the stage
                                                                         4 write or the full write-back buffer, every
                                                                         write of its line carries it, and after the
                                                                         flush it is in memory, together with the
                                                                         properties above
formal_markbit_no_lost_mark_deep     bmc      abc bmc3    40     36 s    The properties of no_lost_mark, with the
                                                                         requests in a fixed order of lines
formal_markbit_reach                 cover    smtbmc      20     28 s    A newly set mark of the symbolic granule (at
                                              yices                      cycle 19)
formal_markbit_reach_evict           cover    smtbmc      24     230 s   The host's bit in a RAM way (cycle 14) and in
                                              yices                      the stage 4 write (cycle 17), a dirty
                                                                         eviction of line 0 written with the bit
                                                                         (cycle 23)
formal_markbit_reach_flush_free      bmc      abc bmc3    30     25 s    A completed flush that wrote the bit of line
                                                                         0 back (cycle 29), in the configuration of
                                                                         no_lost_mark
formal_markbit_reach_flush           bmc      abc bmc3    40     16 s    A completed flush that wrote the bit of line
                                                                         0 back (cycle 29), in the configuration of
                                                                         no_lost_mark_deep
formal_markbit_reach_refill          bmc      abc bmc3    40     17 s    The refill of line 0 after its dirty
                                                                         eviction, holding the bit in a RAM way
                                                                         (cycle 38), in the configuration of
                                                                         no_lost_mark_deep
===================================  =======  ==========  =====  ======  ============================================

The proofs are bounded. With free requests and free memory, a dirty eviction
of line 0 is written to memory at cycle 23 and a dirty flush of it completes
at cycle 29. The earliest refill of line 0 after its eviction reaches a RAM
way at cycle 38, with free requests as with the fixed order. The search with
free requests (task refill_free of ``reach.sby``, with a memory that answers
at once) finds no refill before cycle 38. It took 590 s and 1,056 s in two
runs on the shared machine, so it is not in the list, and the listed refill
witness keeps the fixed order, where the engine finds it in seconds.
no_lost_mark therefore covers the dirty eviction within its 24 cycles, and
only no_lost_mark_deep reaches the refill and the dirty flush.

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

An unbounded proof needs invariants that tie the tags, the MSHRs, the pool,
the fill buffer, the pipeline and the write-back buffer to the watched bit,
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
a_fill_beat_read            sbg_markbit_miss    A returned beat never overwrites a beat of the
                                                fill buffer that stage 3 has not read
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
line arrives on the room given while the line before is still in the fill
buffer.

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

The tags (2,560 bits), the fill buffer and the write-back buffer (512 bits
each), the replay pool (480 bits) and the stage 4 word (256 bits) now hold
most of the registers. A flop of an array with a write enable synthesizes to
three cells, the flop, an inverter on its output and the hold multiplexer, so
the tags alone take about 7,700 cells before their read multiplexers. The unit
remains above its budget of 23,000 cells. The next largest array is the
replay pool, which is sized by ``Cfg.PoolEntries``.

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

The latest path of the last build runs from the set bits of the stage 2 line
to the way field of the stage 2 register, through the lock read and the
victim choice, with 1 ps to spare. Synthesis trades spare time for area, so
the slack of this build says little about the margin of one path.
