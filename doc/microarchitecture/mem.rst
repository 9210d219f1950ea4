.. ============================================================================
.. mem.rst : memory request unit microarchitecture
.. ============================================================================

=====================
Memory request unit
=====================

1 Design
========

The memory request unit (``sbg_mem``) is the only AXI4 master of an instance.
It takes read requests from six clients and write requests from five, checks
each one against the range of its own job slot for its class, and issues it
on AXI with 48-bit addresses and 256-bit beats. Reads carry one of 32 tags as
their AXI ID and may return in any order. Returned beats are written into a
read buffer indexed by tag, so the R channel is always ready, and lines are
delivered from the buffer on a shared response bus to clients that have
signalled room for them. Writes all use ID 0, so their responses return in
order, and at most 8 are outstanding, one of which is kept for the job unit.

Every request carries its slot (``slot`` of ``mem_rd_req_t`` and
``mem_wr_req_t``), and every tag and tracked write keeps it. The tags, the
read buffer, the write buffer and the AXI port are shared by the two slots.
The read lanes (section 2.1), the abort, load, idle flags and fault report are
per slot, so that one slot's reads and completion record never wait on the
other slot's write responses. With only slot 0 in use the unit
behaves as the one-slot unit did, apart from the fault address path, the
delivery of faulted lines without room, the kept write and the classes that
each guard admits.

The unit is split into the modules below.

==================  ===========================================================
Module              Contents
==================  ===========================================================
``sbg_mem``         Sub-module instances and the per-slot fault registers
``sbg_mem_rd``      Read arbitration, tag table, AR queue, read buffer, delivery
``sbg_mem_wr``      Write arbitration, write tracker, write buffer, AW, W and B
``sbg_mem_guard``   Three-stage range check, one per read lane and one for writes
==================  ===========================================================

2 Read path
===========

2.1 Pipeline
------------

A read moves through the stages below. S1, its skid entry and S2 form a
lane, and each slot has its own lane, so a read held in S2 for a write never
stands in front of the other slot's reads. With AR ready and a free tag, one
request enters every cycle and one AR leaves every cycle.

=========  ====================================================================
Stage      Work
=========  ====================================================================
Grant      Round-robin grant among eligible clients, registered as the ready
Accept     Request taken from the granted client, first free tag allocated,
           request passed to the lane of its slot, range of its class
           selected into the lane guard's range register
S1         Half-width range compares, line compare against every tracked write
           of the lane's slot
S2         Range result, then drop, hold for a write of its slot, or push to
           the AR queue. The lanes take turns when both push
AR queue   Two entries, drives the AR channel from flops
R          Beat written to the buffer at (tag, beat) as it arrives, flags registered
Select     Round-robin among complete tags whose class has room
Read       Buffer read into its output register, response fields from the tag table
Output     Buffer output register and response fields drive ``rd_rsp_o``
=========  ====================================================================

``rd_req_ready_o`` is a flop, or is high while the slot of the client's
request aborts. A client with a valid request is granted in one cycle and its
request is taken in the next, while the client still holds it. The grant is
given only when the accept will find a free tag, a place under the scanner and
ingest cap, and a place in S1 of the lane of the request's slot, each counted
with the request taken in the same cycle. Each S1 has one skid entry behind
it, so the place check uses the S1 advance of the current cycle and the stream
still accepts one request per cycle. A client is not granted in the cycle its
request is taken, so a single client gets at most one request every two
cycles.

The scanner and ingest clients together hold at most ``ScanIngestTagCap``
(22) tags. The remaining tags are then always open to the mark-bit, stack,
live-byte and job clients, whose reads free other work. The tag is allocated
at acceptance, so the cap counter is exact. A tag is freed when its last beat
is read from the buffer, or when its request fails the range check. The tag
records the slot of its read.

2.2 Read buffer and delivery
----------------------------

The buffer is one 64 by 256 ``sbg_ram_1r1w`` (four ``fakeregfile_64x64``),
addressed by tag and beat. A per-tag beat bit selects the write address, and
the tag becomes complete when the beat matching its length arrives. Each tag
records the delivery class of its read, taken at acceptance from the client
and, for the scanner, from id bits 5:4. The select stage is one round-robin
arbiter over the 32 tags. A tag requests it when it is complete and
``rd_room_i`` of its class is high, so the select needs no search of the
table and a class without room never holds up another. A complete tag whose
line has an error or poison on any beat, or whose slot aborts, requests the
select whatever the room, and its client drops the line. A fault report
therefore never waits for a client that may itself wait on the job, and an
abort never waits on the other slot's backlog in a client. A complete tag of
a slot that is loaded is freed without a buffer read.

A line is delivered as beat 0 and beat 1 in consecutive reads of the buffer.
The buffer has a one-cycle read latency, and its output register is the
output stage of the unit, so a beat is presented one cycle after its read and
only for that cycle. No select is made in the cycle of a second beat read. The
``err`` and ``poison`` bits of both beats report an error or poison on any
beat of the request, and ``slot`` is the slot of the read. The select stage takes the response fields of the picked
tag with its one-hot grant, and the second beat uses a copy taken at the pick.

The scanner and ingest cap counter sees freed tags one cycle late, off the
select path. It can only overstate the count, so the cap still holds.

2.3 Delivery contract
---------------------

Read data returns on a shared bus, one 256-bit beat per cycle, with one valid
bit per read client. There is no ready on this bus. Each client instead drives
one room bit per delivery class from a flop. The ports of a read client are
listed below.

======================  ===  ==========================================================
Port                    Dir  Function
======================  ===  ==========================================================
``rd_req_valid_i[c]``   in   Request valid, held until ready
``rd_req_i[c]``         in   Slot, class, address, size and id (``mem_rd_req_t``)
``rd_req_ready_o[c]``   out  From a flop, or high while the request's slot aborts
``rd_rsp_valid_o[c]``   out  Beat on ``rd_rsp_o`` is for client c
``rd_rsp_o``            out  Data, slot, id, beat, last, err, poison (``mem_rd_rsp_t``)
``rd_room_i[k]``        in   Room of delivery class k, from a client flop
``rd_fault_addr_i[c]``  in   Address of the read whose first beat was faulted, from a
                             client flop in the cycle after that beat
======================  ===  ==========================================================

The delivery classes are listed below.

==================  ========  ======================================
Class               Index     Reads
==================  ========  ======================================
``RoomJob``         0         Job unit
``RoomIngest``      1         Ingest unit
``RoomMark``        2         Mark-bit fills
``RoomStack``       3         Stack fills
``RoomLive``        4         Live-byte unit
``RoomScanHeader``  5         Scanner, ``ScanReadHeader``
``RoomScanFill``    6         Scanner, ``ScanReadFill``
``RoomScanSlot``    7         Scanner, ``ScanReadSlot``
==================  ========  ======================================

A scanner read carries its kind in bits 5:4 of its read id, and
``room_class`` in ``sbg_pkg`` maps a client and those bits to the class. A
line starts in the cycle in which the select stage picks its tag. The unit
keeps rules 1 and 2 below, and a client may size its buffers to them.

1. A line of class k starts only in a cycle in which ``rd_room_i[k]`` is
   high, unless it has an error or poison or its slot aborts. Its first beat
   is presented in the next cycle, and the second beat of a 64-byte read in
   the cycle after that. A 32-byte read has one beat. The client takes every
   beat presented, and drops the data of a faulted line or of a line of an
   aborting slot without counting it against its room.
2. At most one line, of any class, is between its start and its first beat.
   A line therefore starts no earlier than the cycle in which the line before
   it presents its last beat.
3. A client raises room only while it can store every line that can then be
   presented to it under rules 1 and 2. Because room is a flop, it falls at
   the earliest in the cycle after the client sees a first beat. No line
   starts in the cycle after a 64-byte line starts, so a client whose lines
   are all 64 bytes keeps room high only while one more line fits. A class
   that also takes 32-byte lines can be sent a line in each of two
   consecutive cycles, so it needs space for two. A client that can always
   take a beat may tie its room high.
4. A line whose class has no room waits in the read buffer and keeps its
   tag. It never holds up a line of another class. A client may withhold
   room for any length of time.
5. In the cycle after a faulted first beat, the client presents the address
   of that read as it issued it on ``rd_fault_addr_i``. The scanner presents
   it one cycle later, because it adds the address in two stages. The port is
   not read in other cycles.

Rules 1 and 2 are concurrent assertions in ``sbg_mem_rd`` and properties of
the response proof (section 10.1). The proof and the unit testbench model each
class as a client of one line, which is sent only 64-byte reads, or of two
lines, so rule 3 is checked at the unit for both sizes of client.

The clients meet rule 3 as listed below.

================  ===============================================================
Client            Room
================  ===============================================================
Job unit          Tied high, every beat is taken in the fetch state
Ingest unit       Tied high, every beat is taken
Live-byte unit    Tied high, a response stalls the add input instead
Mark-bit unit     Flop, high while its one-line fill buffer is free after the
                  cycle, and again in the cycle after a fill's first beat has
                  been in stage 2, from which point stage 3 reads each beat
                  before a line started on that room can overwrite it
Stack             Flop, low in the cycle after every beat, so a line starts only
                  once the two-stage delay line has written the high halves of
                  the previous line into the RAM pair
Scanner           Flop per read kind, high while one line of that kind is free
                  and the one-beat write buffer will be empty in the next cycle,
                  which suffices because every stored line has two beats and no
                  line starts in the cycle after another starts
================  ===============================================================

3 Write path
============

A write is range checked while its client still holds it, because a client
keeps valid and payload stable until the transfer. Stage S1 picks a client by
round robin and registers only its index and one-hot grant, its slot, address
bits 47:5 and its size, while the guard registers the range of the request's
slot and class. A
request with any of address bits 4:0 set is registered as a line at an odd
beat, a shape that the guard refuses, so no stage holds a flag for it. Stage
S2 takes the range result. A request that fails is dropped, and its fault
address is read from the client port, where the request is still held. A
request that passes is accepted once the write buffer is empty or empties in
the same cycle, and no other request is being loaded. In the next cycle an
accepted request is loaded into the write buffer and the tracker, with its
address and its lower beat of data and strobes taken straight from the client
port. The payload and the fault address are taken from the client ports by an
AND-OR over the one-hot grant of the stage, not by its index. With five
clients an index select of the 630-bit request cost about 4,800 cells more in
synthesis (section 9).

The buffer holds address bits 47:5 of one write, its slot and the W beat
being sent (256 data bits and one strobe bit per 32-bit word). Clients strobe
whole 32-bit words, which the unit asserts at every load of a beat. The
buffer issues its AW when fewer than ``MaxWrites`` writes are outstanding,
and then sends its W beats, starting the cycle after AW at the earliest. The
upper beat of a line is taken from the client port in the cycle in which W
takes the lower beat. The next write can be accepted in the cycle of the last
W beat and is loaded in the cycle after, so back-to-back line writes take
four cycles each. The entry index of every issued write is pushed into an
order queue, which the in-order B responses pop, and the entry names the slot
of the response.

The write clients are listed below. Stage S1 serves them by one round robin,
so a client that requests is picked within five picks, and no client can
keep another from its turn.

=========  =====  ==========================  ====================================
Client     Index  Unit                        Classes written
=========  =====  ==========================  ====================================
WrJob      0      Job and register unit       Completion ring
WrMark     1      Mark-bit unit               Bitmap
WrStack    2      Mark stack                  Spill area
WrLive     3      Live-byte unit              Live-byte table
WrList     4      Reference list writer       Discovery area
=========  =====  ==========================  ====================================

One of the ``MaxWrites`` writes is kept for the job unit (``WrJob``), which
writes the completion records. The other four clients together hold at most
``MaxWrites - 1`` writes, counted from the pick in S1 to the B response, so a
client of theirs is not picked while they hold seven. The list writer's beats
and header blocks count among these writes and among its slot's writes in
``wr_idle_o`` like every other write, so a slot's record follows the
responses of its lists. A slot's record is written only after its own writes
have their responses, so at most the other slot's record can hold the kept
write, and the other slot then has no other write outstanding.

The check stages and the buffer are shared and keep their order, so a record
can wait there behind a write of the other slot. That write waits only for
AXI readiness and for a queued read of its own slot and line (section 4),
never for a B response. A shared write in the buffer reaches the
``MaxWrites`` limit only while two job unit writes are outstanding, because
the shared clients hold at most seven writes with the one in the buffer. Those
are the records of both slots, so no record is then waiting.

The client sees ``wr_req_ready_o`` from a flop, so no AXI ready reaches it.
The handshake comes at the times listed below, and until then the client holds
its request and is not picked again.

=====================  ==================================================
Request                Handshake
=====================  ==================================================
Out of range           The cycle after S2 drops it
32-byte write          The cycle of its load into the buffer
64-byte write          The cycle after W takes its lower beat
Slot aborting          At once, the request is dropped
=====================  ==================================================

Every accepted write holds an entry of the write tracker from its load until
its B response, or until it is dropped. The tracker has ``MaxWrites + 1`` (9)
entries, which covers 8 issued writes and the one in the buffer. An entry
holds the write's address bits 47:5, used by the read hold and for write fault
reports, its slot and whether the job unit wrote it. The entry index is 4 bits
wide, and every read and update of the tracker decodes its 9 entries one by
one, so a code past the last entry selects nothing.

4 Ordering
==========

AXI orders nothing between reads and writes of different IDs, so a read of a
64-byte line is held while a write of its slot to that line is tracked. The
interface specification orders a read only after the writes of its own slot,
so every hazard compare of the unit matches the slot first. Stage S1 compares
the low 16 bits of the read's line address (address bits 21:6) with the 9
tracker entries of its slot and registers the match vector. Every hazard
compare takes these 16 bits only, so the compares stay short. A write of the
same slot to another line with the same low bits holds a read as well, which
is rare and costs that write's round trip. Stage S2 holds while any matched
entry is still valid. An entry freed in a later cycle clears its bit. At most
one entry becomes valid in a cycle, and it holds the write that was loaded
into the write buffer in the cycle before. Stage S2 compares its read with the
buffer address and slot and adds that entry to its hold, so a write accepted
while the read waits in S2 holds it as well.

A read that has left S2 waits in the two-entry AR queue, where a write
accepted later could overtake it on the AW channel. Both entries of the queue
are compared with the write at the head of the write buffer, which is not
presented on AW while a queued read of its slot has its line. So no read is
ever presented on AR while a write of its slot to its line is outstanding,
whichever was requested first, as the interface specification requires at
the memory port.
The wait cannot close a loop, because a queued read waits only for
``arready``.

Clients hand a write over before they issue a read of the same line. This
order, together with the hold, means that a read never returns data older than
a write accepted before it.

5 Range guard
=============

A request passes when its class is one that its path admits, its address is
aligned to its size, ``base <= addr`` and ``addr + size <= limit`` for the
range of the request's slot and class. The guard works in three stages. The
first registers the range of the slot and class as the request enters S1, so
the slot and class multiplexers never sit in front of a compare, as the
two-slot timing rule requires. The second compares the upper 24 and lower 24
bits separately, and the third combines the results. The limit is exclusive
and 49 bits wide. Because the address is aligned, the last byte is the
address with its offset bits set, and ``last < limit`` replaces the add. The
offset bits of the limit then never decide the compare, and those of the
base only through a flag that they are not zero, so the range register holds
base bits 47:5, that flag and limit bits 48:5.

Each path admits only the classes listed below. A class outside them, or a
code past the tenth, selects an empty range and fails the check. Clients send
only the ten classes, and both paths assert this at acceptance.

=======  ============================================================
Path     Classes
=======  ============================================================
Read     Every class but the completion ring and the discovery area
Write    Bitmap, live-byte table, spill area, completion ring and
         discovery area
=======  ============================================================

A request that fails is not issued, and a range fault is raised for its slot
unless the slot aborts. A read frees its tag, and a write is accepted and
dropped before it takes a tracker entry. The client sees nothing more of it,
and it does not hang, because its request has been taken.

6 Faults
========

The unit reports faults on ``fault_valid_o`` and ``fault_o``, whose ``slot``
names the slot of the request. The sources are listed below in their order of
priority within a slot.

======================  ========================  =====  ================================
Source                  Kind                      Write  Address
======================  ========================  =====  ================================
Read error or poison    SlvErr, DecErr or Poison  0      ``rd_fault_addr_i`` of the client
B error                 SlvErr or DecErr          1      Tracker entry of the response
Read range check        Range                     0      Address of the request
Write range check       Range                     1      Address of the request, from the
                                                         client port
======================  ========================  =====  ================================

A read fault is reported once, two cycles after its first beat is
delivered. The address of every client but the scanner is taken into a
register in the cycle after the beat, when the client presents it, and the
scanner's is taken from its port in the cycle of the report. An error
on any beat ranks above poison, and DecErr above SlvErr. The tag keeps three
flag bits (error, DECERR, poison) set by its beats. The other sources are
registered and reported in the next cycle.

Each slot keeps one fault until it is reported, so a fault of one slot never
hides a fault of the other. Kept faults go first, the slots taking turns, and
a read fault found while a kept fault is reported is kept with its address. A
fault of a slot that still keeps one is dropped, because the first one
already ends that slot's job. A fault is therefore reported at most one cycle
late, which the job unit allows for when it waits for the completion record's
response. ``job_load_i[s]`` clears the fault kept for slot s.

7 Abort, load and reset
=======================

At the top level ``job_abort_i[s]`` is the job unit's ``mem_abort_o[s]``,
which is high only while slot s is in its abort state, so the completion
record and the next descriptor fetch are never dropped. While it is high every
client request of slot s is taken and dropped. The check stages drop requests
of slot s, and the read lane of slot s is empty three cycles into the abort
whatever the other lane holds. Queued ARs and AWs of slot s that have not yet
been presented are dropped. A dropped AW frees its tracker entry. A dropped
read keeps its tag, which is marked complete with no data, so the read is
delivered like one that returned and its client frees whatever the read held.
An AR or AW already presented stays valid until it is accepted, as AXI
requires, and every accepted AW gets all its W beats. R beats keep arriving
and complete their tags, and complete tags of slot s are delivered without
room, so that their clients drop them and free whatever the reads held. A line
write of slot s whose AW has been presented but whose upper beat has not yet
been taken from the client sends that beat with no strobes, because the client
may withdraw its request once the abort has taken it. The other slot's
requests and lines are not touched.

``rd_idle_o[s]`` is high when no tag of slot s is in use and no beat of slot
s is in the output stage. ``wr_idle_o[s]`` is high when no tracker entry
holds a write of slot s, which means that no write of slot s is in the
buffer, no W beat of it is pending and no B of it is outstanding. Both are
flops taken from the next state, so a request accepted in cycle t makes its
slot busy from cycle t+1, and a flag rises in the cycle after the last free.

``job_load_i[s]`` clears the fault kept for slot s and frees no tag. A slot
loads only once its reads are done, after the job unit's abort drain or at
the end of a completed job, so no line of the old job can reach the new
job's clients. The assertion ``a_load_idle`` checks this in simulation.
Transactions that are on AXI are never cleared, since their responses must
still be taken. In normal operation slot s is idle at its load, since a job
completes only after its reads and writes have finished. ``rready`` and
``bready`` are driven by one flop that is low in reset and high after it. A
reset clears both slots.

8 Storage
=========

The arrays and queues of the unit are listed below.

================  ================  ================  ================================
Array             Organization      Implementation    Reason
================  ================  ================  ================================
Read buffer       64 x 256, 1R1W    4 fakeregfile     32 tags, 2 beats each
Tag table         32 entries        Flops             Class, id, slot, length, beat,
                                                      fault flags
Read lanes        2 x 120 bits      Flops             S1, S2 and the S2 hazard vector
                                                      of each slot
S1 skid entries   2 x 58 bits       Flops             Keep the read ready a flop
Guard ranges      3 x 89 bits       Flops             Range of the slot and class
AR queue          2 x 50 bits       Flops             Breaks the ready path from AXI
Write tracker     9 x 45 bits       Flops             8 issued, 1 in the buffer
Write buffer      1 x 313 bits      Flops             Address and the W beat being sent
B order queue     8 x 4 bits        Flops             Tracker entry per issued write
Kept faults       2 x 52 bits       Flops             One fault per slot
================  ================  ================  ================================

The unit keeps no address per read tag. The client of a faulted read presents
its address, which it keeps anyway to use the data.

9 Area and timing
=================

The unit synthesis estimate (ASAP7 slow corner, clock constraint only, the
unit synthesized alone, ``make synth-units``) is given below. The budget of
the unit with two slots is 12,850 cells. The rerun is the last two-slot build
synthesized again with clock gating. The two rows after it add the discovery
class and the list writer (section 3).

=========================  ======  =========  =================
Build                      Cells   Registers  Slack at 1,739 ps
=========================  ======  =========  =================
One slot                   15,550  3,150      15 ps
Two slots                  12,927  2,102      16 ps
Two slots, guard classes   12,529  2,085      31 ps
No load sweep, hazards on  11,819  2,085      56 ps
16 line bits
Two slots, rerun           12,684  2,085      26 ps
Five write clients         14,829  2,090      9 ps
One-hot payload select     10,013  2,105      16 ps
=========================  ======  =========  =================

The read address array of the one-slot unit (32 by 43 bits of flops, with its
write and read multiplexers) took about 5,400 cells. The second slot adds
about 2,200 cells: the guards' range registers and their wider multiplexers,
the slot of every tag, the per-slot idle flags and the two kept faults.
Admitting only the classes each path uses halves the write guard's
multiplexer. The synthesis trades spare time for area, so the slack stays
small at any size. The latest path runs from ``rd_room_i`` through the tag
arbiter of the select stage to the idle flags. The last build removes the
load-time delivery sweep and shortens the hazard compares, and is 1,031
cells below the budget. Its latest path runs from ``job_abort_i`` to the idle
flags.

Reference discovery adds the discovery area class and the list writer as a
fifth write client, with a budget of 700 cells. The package change alone
(ten classes and five write clients, with the RTL of the unit unchanged) gave
14,752 cells, and admitting the discovery area to the write guard 77 more.
Almost all of that growth was the five-way index select of the write payload
in the load and upper beat stages and of the fault address. Selecting by the
one-hot grant instead brings the unit to 10,013 cells, 2,671 below the figure
before the change, with six more register bits for the grants.

The read lane of the second slot adds a stage 1, a skid entry, a stage 2 and a
read guard, about 270 register bits. Because each lane's guard serves one
slot, its range multiplexer selects among the classes of that slot only, so
the two multiplexers together are about the size of the one they replace.
The hazard compares gain the slot of each entry, and S2 gains the choice of
the lane that pushes, which lies on the path from the hold through the S1
advance to the grant. The build with the lanes has not been through
synthesis.

10 Verification
===============

10.1 Proofs
-----------

The proofs below are run with SymbiYosys. The unit proofs use four tags, two
outstanding writes, fixed ranges for both slots, 16-bit request addresses,
2-bit client ids (scanner ids also carry the read kind in bits 5:4), three
read clients (job, ingest and scanner, so five delivery classes and the tag
cap are in play) and three write clients (job, mark-bit and list writer). The slot 1 range of each class
overlaps the slot 0 range by half, so a request checked against the wrong
slot's range is found. The range check itself is proven for any ranges of
both slots at full width. A bounded proof starts from reset.

==================  ========================================================  ================
Proof               Property                                                  Method and depth
==================  ========================================================  ================
``guard.sby``       The three-stage check equals the direct 49-bit compare    k-induction, 4,
                    with the range of the request's slot and class, for       for each task
                    every class (task ``all``) and for the classes of the
                    read and write paths (``reads``, ``writes``)
``range.sby``       Every AR and AW of an address and size is matched by      BMC, 12 cycles
                    an earlier request of that address and size inside its
                    own slot's range for its class, a read from its
                    acceptance and a write from the cycle it is first
                    presented
``tags.sby``        No tag is issued while it is outstanding, and AR IDs      BMC, 14 cycles
                    are tags
``responses.sby``   A response to a client, slot and id is delivered only     BMC, 14 cycles
                    while a request of that client, slot and id is open, to
                    one client, beat 0 then beat 1 on consecutive cycles
                    with no other beat between and the same fault flags,
                    with the data and slot of that request. A first beat
                    of a line that is not faulted and not of an aborting
                    slot follows a
                    cycle with room for its class, and no line overflows a
                    client of one or two lines that raises room by rule 3
                    of section 2.3
``writes.sby``      Outstanding writes never exceed ``MaxWrites``, and        BMC, 20 cycles
                    those of clients other than the job unit never exceed
                    ``MaxWrites - 1``
``lanes.sby``       A read in S2 that passed its range check stays there,     BMC, 16 cycles
                    while the AR queue has room and no lane pushes, only
                    if a tracked write of its own slot matches its line in
                    the 16 compared bits, and the lane of a slot is empty
                    three cycles into its abort, whatever the other slot's
                    writes and responses do
==================  ========================================================  ================

The environment returns R beats only for outstanding IDs, in beat order with a
correct ``rlast``, with the beat address in the low data bits, and B only
after the last W beat of a write. Write clients hold valid, slot, class,
address and size until their request is taken, and a read client does not
reuse an id of a slot while it is open in that slot. The other slot may take
the same id at any time, as the live-byte unit does after an abort. A slot's
abort ends only while its reads are idle, as the job unit's drain ensures. In
the write proof the job unit writes only its completion ring and the other
clients never do, so an AW is known to be shared by its address. Each delivery
class is a client that stores one line or two lines, a free choice per class
that is made at reset and then held, so one run of the proof covers every mix
of client sizes. A one-line class is sent only 64-byte reads. Each client
empties its lines at random and raises room from a flop by rule 3 of section
2.3, with no margin beyond it, and it may also withhold room for any number of
cycles. Each proof but the response proof takes about a minute or less. The
response proof took 840 s at depth 14 with the two read lanes, against 146 s
with one lane on the same machine, so it was not run deeper.

The harness properties are clocked assertions of one expression each. The
same properties are concurrent assertions in the RTL and are checked by every
simulation: every read issued and every write taken lies inside its own
slot's range for its class, the guard equals the direct compare, the shared
clients leave one write for the job unit, and no slot with a tag or tracked
write in use is idle. The RTL also states rules 1 and 2 of section 2.3
directly: a line starts only with room for its class unless it is faulted or
its slot aborts, its first beat is presented in the next cycle and its second
beat in the cycle after with the same flags and slot, and at most one line is
between its start and its first beat. It further checks that every delivered
class matches its client and id, that clients send only the ten range
classes, that write strobes cover whole 32-bit words, that every tracker
entry index is below 9, that the tracker entry that has just become valid
holds the buffer address, that a read fault with no kept fault ahead is
reported at once, and that with both slots keeping a fault the other is
reported next.

The RTL further asserts that a read in S2 is held only by a tracked write of
its own slot with a matching line, and that a slot's lane is empty three
cycles into its abort. The proofs do not cover the read-after-write hold
itself, the fault reports, fairness or progress. The testbench covers these.

10.2 Testbench
--------------

``tb_mem`` drives six read clients and five write clients at random against
an AXI slave model with random latency, out-of-order returns, random ready on
AR, AW and W, and fixed addresses that return SLVERR, DECERR or poison. Each
slot has its own window for each class. The phases of the one-slot unit run
in slot 0 alone, and three phases follow on both slots. The
slave applies write data only when it sends the B response and takes read
data when it accepts the AR, so a read issued too early returns stale data.
The testbench keeps every version of every beat and accepts any version not
older than the newest write accepted before the read.

Each delivery class is modelled as a client buffer that is emptied at random.
A one-line class stores one line and is sent only 64-byte reads. A two-line
class stores two to four lines and is sent reads of both sizes. Room is a flop
raised by rule 3 of section 2.3 with no margin. A two-line class raises it
while two more lines fit if room is high in the current cycle, and one more if
it is low. A one-line class raises it while one line fits. Room is dropped at
random as well, and every beat presented is taken. A faulted line and a line
of an aborting slot are dropped and not counted against room. A client keeps
at most 8 reads open per class, as the units do with their own buffers. In
the cycle after a faulted first beat a client presents the read's address on
``rd_fault_addr_i`` (the scanner a cycle later), and noise in every other
cycle.

The sizes change only while no read is open. They are listed below by phase.

==========================  ==================================================
Phase                       One-line classes
==========================  ==================================================
First random phase and cap  Those of the units (mark-bit, stack, scanner)
Throughput                  None
Withhold                    A random choice per class
Abort                       Those that are two-line in the units
After reset, two slots      A random choice per class
==========================  ==================================================

Write clients strobe whole 32-bit words. The testbench fails when a line
arrives past the room of its class, when the second beat of a line does not
follow the first, when a beat is lost, repeated or delivered to the wrong
client or with the wrong slot, when a fault is reported that is not expected
or with the wrong slot, kind or address, when a read fault is not reported
two cycles after its first beat while no other fault is, when an idle flag is
high while the testbench has a read or write of that slot open, or when the
shared clients hold more than seven writes on AXI.

The run covers requests past the limit, below the base and straddling the
limit of each range and in the other slot's window, writes with offset bits
set, lines at an odd beat and writes of classes that are only read, the
scanner and ingest tag cap, an abort
under traffic with its drain, a reset in mid-traffic, and a request in the
first cycle after reset. A throughput phase with 32-byte reads,
room always high and a fixed latency requires at least 950 ARs and 950
response beats in 1,000 cycles. In the withhold phase the mark-bit class and
then the scanner's slot class keep room low for 2,500 cycles each while the
other clients stream. The limits checked in that phase are listed below.

==========================================  ==============================
Check                                       Limit
==========================================  ==============================
Lines delivered to the withheld class       0
Reads of the withheld class left waiting    at least 1
Lines delivered to the other classes        at least 250
Age of any read of another class            at most 1,000 cycles
Faults reported during the window           at least 1
==========================================  ==============================

The withheld reads are then delivered, and the unit must drain to idle with
no read left open.

The two-slot phases are listed below.

==============  ================================================================
Phase           Checks
==============  ================================================================
Slots           Random traffic in both slots with faulted beats in the windows
                of every read client, each of which must see a faulted line
Slot abort      Every class withholds room while both slots read, then slot 1
                aborts. Its lines are delivered and dropped and its reads go
                idle, while slot 0's lines that are not faulted keep waiting
                and slot 0 stays busy. Slot 1 is then loaded.
Kept write      The four shared clients write in slot 1 while B responses are
                held, and must stop at seven writes on AXI. A job unit write in
                slot 0 must then be issued as the eighth.
Share           Every write client, the list writer included, requests at every
                chance in both slots for 2,000 cycles with AW and W ready a
                quarter of the time. Each client must take at least a tenth of
                the writes. A list write past the end of its area and a job
                read of the discovery area then each give one range fault.
Other slot      Slot 0 writes seven bitmap lines whose B responses take 1,500
                to 2,500 cycles and reads the first, which must wait for its
                write. Slot 1 then reads on four clients. In the first round
                all four must be issued on AR within 40 cycles, in the second
                slot 1 aborts three cycles after its reads are presented and
                must be read idle within 100 cycles, while slot 0's read
                still waits in both rounds.
==============  ================================================================

10.3 Results
------------

The runs below were made on the build with a read lane per slot. Synthesis
was not run on it, and the last figure is that of the build before the lanes.

=====================================  ===========================================
Run                                    Result
=====================================  ===========================================
``make test ONLY=unit_mem``            5 of 5 pass (``tb_mem`` seeds 1 to 3,
                                       ``tb_mem_tags`` seeds 1 and 2), and
                                       ``tb_mem`` seeds 4 to 6 by hand
``guard.sby`` all, reads, writes       PASS, k-induction depth 4
``range.sby``                          PASS, depth 12
``writes.sby``                         PASS, depth 20
``tags.sby``                           PASS, depth 14
``responses.sby``                      PASS, depth 14
``lanes.sby``                          PASS, depth 16
Verilator build of ``tb_mem``          Seeds 1 to 3 pass
``make synth-units`` (``sbg_mem``)     Not run; 10,013 cells, 2,105 registers and
                                       +16 ps before the lanes
=====================================  ===========================================

Copies of the design with a hazard compare that ignores the slot, and with a
stage 1 that waits while the other lane's stage 2 is held, each fail
``lanes.sby``.

A fault planted in a copy of the design, with the list writer's payload left
out of the one-hot select, fails the testbench at once, with writes outside
every range and failed assertions in the write path.
