.. ============================================================================
.. mem.rst : memory request unit microarchitecture
.. ============================================================================

=====================
Memory request unit
=====================

1 Design
========

The memory request unit (``sbg_mem``) is the only AXI4 master of an instance.
It takes read requests from six clients and write requests from four, checks
each one against the job's range for its class, and issues it on AXI with
48-bit addresses and 256-bit beats. Reads carry one of 32 tags as their AXI
ID and may return in any order. Returned beats are written into a read buffer
indexed by tag, so the R channel is always ready, and lines are delivered from
the buffer on a shared response bus to clients that have signalled room for
them. Writes all use ID 0, so their responses return in order, and at most 8
are outstanding.

The unit is split into the modules below.

==================  ===========================================================
Module              Contents
==================  ===========================================================
``sbg_mem``         Sub-module instances and the fault report register
``sbg_mem_rd``      Read arbitration, tag table, AR queue, read buffer, delivery
``sbg_mem_wr``      Write arbitration, write tracker, write buffer, AW, W and B
``sbg_mem_guard``   Two-stage range check, one instance in each path
==================  ===========================================================

2 Read path
===========

2.1 Pipeline
------------

A read moves through the stages below. With AR ready and a free tag, one
request enters every cycle and one AR leaves every cycle.

=========  ====================================================================
Stage      Work
=========  ====================================================================
Grant      Round-robin grant among eligible clients, registered as the ready
Accept     Request taken from the granted client, first free tag allocated
S1         Range mux and half-width compares, line compare against every tracked write
S2         Range result, then drop, hold for a write, or push to the AR queue
AR queue   Two entries, drives the AR channel from flops
R          Beat written to the buffer at (tag, beat) as it arrives, flags registered
Select     Round-robin among complete tags whose class has room
Read       Buffer read into its output register, response fields from the tag table
Output     Buffer output register and response fields drive ``rd_rsp_o``
=========  ====================================================================

``rd_req_ready_o`` is a flop. A client with a valid request is granted in one
cycle and its request is taken in the next, while the client still holds it.
The grant is given only when the accept will find a free tag, a place under
the scanner and ingest cap, and a place in S1, each counted with the request
taken in the same cycle. S1 has one skid entry behind it, so the place check
uses the S1 advance of the current cycle and the stream still accepts one
request per cycle. A client is not granted in the cycle its request is taken,
so a single client gets at most one request every two cycles.

The scanner and ingest clients together hold at most ``ScanIngestTagCap``
(22) tags. The remaining tags are then always open to the mark-bit, stack,
live-byte and job clients, whose reads free other work. The tag is allocated
at acceptance, so the cap counter is exact. A tag is freed when its last beat
is read from the buffer, or when its request is dropped.

2.2 Read buffer and delivery
----------------------------

The buffer is one 64 by 256 ``sbg_ram_1r1w`` (four ``fakeregfile_64x64``),
addressed by tag and beat. A per-tag beat bit selects the write address, and
the tag becomes complete when the beat matching its length arrives. Each tag
records the delivery class of its read, taken at acceptance from the client
and, for the scanner, from id bits 5:4. The select stage is one round-robin
arbiter over the 32 tags. A tag requests it when it is complete and
``rd_room_i`` of its class is high, so the select needs no search of the
table and a class without room never holds up another.

A line is delivered as beat 0 and beat 1 in consecutive reads of the buffer.
The buffer has a one-cycle read latency, and its output register is the
output stage of the unit, so a beat is presented one cycle after its read and
only for that cycle. No select is made in the cycle of a second beat read. The
``err`` and ``poison`` bits of both beats report an error or poison on any
beat of the request. The select stage takes the response fields of the picked
tag with its one-hot grant, and the second beat uses a copy taken at the pick.

The scanner and ingest cap counter sees freed tags one cycle late, off the
select path. It can only overstate the count, so the cap still holds.

2.3 Delivery contract
---------------------

Read data returns on a shared bus, one 256-bit beat per cycle, with one valid
bit per read client. There is no ready on this bus. Each client instead drives
one room bit per delivery class from a flop. The ports of a read client are
listed below.

=====================  ===  =====================================================
Port                   Dir  Function
=====================  ===  =====================================================
``rd_req_valid_i[c]``  in   Request valid, held until ready
``rd_req_i[c]``        in   Class, address, size and id (``mem_rd_req_t``)
``rd_req_ready_o[c]``  out  From a flop, or high during an abort
``rd_rsp_valid_o[c]``  out  Beat on ``rd_rsp_o`` is for client c
``rd_rsp_o``           out  Data, id, beat, last, err, poison (``mem_rd_rsp_t``)
``rd_room_i[k]``       in   Room of delivery class k, from a client flop
=====================  ===  =====================================================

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
   high. Its first beat is presented in the next cycle, and the second beat
   of a 64-byte read in the cycle after that. A 32-byte read has one beat.
   The client takes every beat presented.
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
round robin and registers only its index, the low three bits of its class,
address bits 47:5 and its size. Writes use the first eight ranges, since the
SATB buffer is only read. A request with any of address bits 4:0 set, or with
a class past the eighth, is registered as a line at an odd beat, a shape that
the guard refuses, so no stage holds a flag for it. Stage S2 takes the range
result. A request that fails is dropped, and its fault address is read from
the client port, where the request is still held. A request that passes is
accepted once the write buffer is empty or empties in the same cycle, and no
other request is being loaded. In the next cycle an accepted request is loaded
into the write buffer and the tracker, with its address and its lower beat of
data and strobes taken straight from the client port.

The buffer holds address bits 47:5 of one write and the W beat being sent
(256 data bits and one strobe bit per 32-bit word). Clients strobe whole
32-bit words, which the unit asserts at every load of a beat. The buffer
issues its AW when fewer than ``MaxWrites`` writes are outstanding, and then
sends its W beats, starting the cycle after AW at the earliest. The upper beat of a line is taken from the client port in the cycle
in which W takes the lower beat. The next write can be accepted in the cycle
of the last W beat and is loaded in the cycle after, so back-to-back line
writes take four cycles each. The index of every issued write is pushed into
an order queue, which the in-order B responses pop.

The client sees ``wr_req_ready_o`` from a flop, so no AXI ready reaches it.
The handshake comes at the times listed below, and until then the client holds
its request and is not picked again.

=====================  ==================================================
Request                Handshake
=====================  ==================================================
Out of range           The cycle after S2 drops it
32-byte write          The cycle of its load into the buffer
64-byte write          The cycle after W takes its lower beat
=====================  ==================================================

Every accepted write holds an entry of the write tracker from its load until
its B response, or until it is dropped. The tracker has ``MaxWrites + 1`` (9)
entries, which covers 8 issued writes and the one in the buffer. An entry
holds the write's address bits 47:5, used by the read hold and for write fault
reports. The slot index is 4 bits wide, and every read and update of the
tracker decodes its 9 entries one by one, so a slot code past the last entry
selects nothing.

4 Ordering
==========

AXI orders nothing between reads and writes of different IDs, so a read of a
64-byte line is held while a write to that line is tracked. Stage S1 compares
the read's line address with all 9 tracker entries and registers the match
vector. Stage S2 holds while any matched entry is still valid. An entry freed
in a later cycle clears its bit. At most one entry becomes valid in a cycle,
and it holds the write that was loaded into the write buffer in the cycle
before. Stage S2 compares its read with the buffer address and adds that entry
to its hold, so a write accepted while the read waits in S2 holds it as well.

A read that has left S2 waits in the two-entry AR queue, where a write
accepted later could overtake it on the AW channel. Both entries of the queue
are compared with the write at the head of the write buffer, which is not
presented on AW while a queued read has its line. So no read is ever
presented on AR while a write to its line is outstanding, whichever was
requested first, as the interface specification requires at the memory port.
The wait cannot close a loop, because a queued read waits only for
``arready``.

Clients hand a write over before they issue a read of the same line. This
order, together with the hold, means that a read never returns data older than
a write accepted before it.

5 Range guard
=============

A request passes when its class is one of the nine ranges, its address is
aligned to its size, ``base <= addr`` and ``addr + size <= limit``. The limit
is exclusive and 49 bits wide. Because the address is aligned, the last byte
is the address with its offset bits set, and ``last < limit`` replaces the add.
The first stage compares the upper 24 and lower 24 bits separately and the
second stage combines the results.

The class field has 16 codes. The guard looks the range up in a table with an
entry for every code, in which the codes past the ninth hold an empty range,
so no class reads past the range ports. Clients send only the nine classes,
and both paths assert this at acceptance. An unknown class fails the check.

A request that fails is not issued and a range fault is raised. A read frees
its tag, and a write is accepted and dropped before it takes a tracker entry.
The client sees nothing more of it, and it does not hang, because its request
has been taken.

6 Faults
========

The unit reports faults on ``fault_valid_o`` and ``fault_o`` within three
cycles of finding them. The sources are listed below. When several occur in one
cycle only the first in the table is reported, because any of them aborts the
job.

======================  ========================  =====  ============================
Source                  Kind                      Write  Address
======================  ========================  =====  ============================
R beat error or poison  SlvErr, DecErr or Poison  0      Address of the read request
B error                 SlvErr or DecErr          1      Address of the write
Read range check        Range                     0      Address of the request
Write range check       Range                     1      Address of the request
======================  ========================  =====  ============================

Read fault addresses are kept in a 32 by 43 flop array (``sbg_flop_ram``)
written in S1. The array is read in the cycle after the faulting beat, by the
tag kept from that beat. The tag is still in use then, so its entry cannot
have been written again. A read error is also flagged in the response
delivered to the client. The address of a B error comes from the tracker
entry at the head of the order queue.

7 Abort, load and reset
=======================

At the top level ``job_abort_i`` is the job unit's ``mem_abort_o``, which is
high only while the job unit is in its abort state, so the completion record
and the next descriptor fetch are never dropped. While ``job_abort_i`` is high
every client request is taken and dropped.
Stage S2 drops its request, and queued ARs and AWs that have not yet been
presented are dropped, freeing their tags and tracker entries. An AR or AW
already presented stays valid until it is accepted, as AXI requires, and every
accepted AW gets all its W beats. R beats keep arriving and complete their
tags, and the select stage frees complete tags without reading the buffer,
whatever the room. A beat in the output stage is not presented, and the
second beat of a line already started is not read. The write stages drop the
client they hold, whose request is then taken by the abort handshake. A line
write whose AW has been presented but whose upper beat has not yet been taken
from the client sends that beat with no strobes, because the client may
withdraw its request once the abort has taken it.

``rd_idle_o`` is high when no tag is in use and no beat is in the output
stage. ``wr_idle_o`` is high when the write tracker is empty,
which means that nothing is queued, no W beat is pending and no B is
outstanding.

In the cycle of ``job_load_i`` the select stage sweeps as during an abort, no
beat is presented, and the fault register is cleared. Transactions that are
on AXI are never cleared, since their responses must still be taken. In
normal operation the unit is idle at a load, since a job completes only after
its reads and writes have finished. ``rready`` and ``bready`` are
driven by one flop that is low in reset and high after it.

8 Storage
=========

The arrays and queues of the unit are listed below.

================  ================  ================  ================================
Array             Organization      Implementation    Reason
================  ================  ================  ================================
Read buffer       64 x 256, 1R1W    4 fakeregfile     32 tags, 2 beats each
Read addresses    32 x 43           Flop array        Fault address per tag
Tag table         32 entries        Flops             Class, id, length, beat, flags
S1 skid entry     1 x 58 bits       Flops             Keeps the read ready a flop
AR queue          2 x 54 bits       Flops             Breaks the ready path from AXI
Write tracker     9 x 44 bits       Flops             8 issued, 1 in the buffer
Write buffer      1 x 312 bits      Flops             Address and the W beat being sent
B order queue     8 x 4 bits        Flops             Tracker index per issued write
================  ================  ================  ================================

9 Area and timing
=================

The unit synthesis estimate (ASAP7 slow corner, clock constraint only, the
unit synthesized alone, ``make synth-units``) is given below. The budget of
the unit is 14,000 cells.

===============  ======  =========  =================
Build            Cells   Registers  Slack at 1,739 ps
===============  ======  =========  =================
Earlier build    24,803  6,622      16 ps
Previous build   16,949  3,645      2 ps
Shared R beat    15,289  3,233      3 ps
Current build    15,033  3,149      4 ps
===============  ======  =========  =================

The synthesis trades spare time for area, so the slack stays small at any
size. The latest path runs from ``rd_room_i`` through the tag arbiter of the
select stage to the client register of the output stage. The read beat is
written into the buffer from the R channel in the cycle it arrives, which
removes a 256-bit register. The write buffer holds one W beat instead of a
whole line, the AR queue is compared with the head write in place, and stage
S2 compares its read with the buffer address alone instead of every tracker
entry.

In the synthesis of the whole instance (``make synth``) no register bit of
the unit is removed as a constant or unread, or merged with another. The
write stages keep only address bits 47:5, stage S2 of the write path holds no
address, the write strobes are kept per 32-bit word, the count of freed tags
is two bits wide, ``rready`` and ``bready`` share one flop, and the arbiters
store no pointer bit for their last requester.

The read address array must hold every read address until the read is
answered, since any beat may fault and the fault address of a read error is
the address of that read. It stays in flops, because it holds 1,376 bits,
below the 4,096 bits from which arrays are placed in macros, and every macro
of the 16 KiB allowed is in use. The unit is over its budget by 1,033 cells
for this reason.

10 Verification
===============

10.1 Proofs
-----------

The proofs below are run with SymbiYosys. The unit proofs use four tags, two
outstanding writes, fixed ranges, 16-bit request addresses, 2-bit client ids
(scanner ids also carry the read kind in bits 5:4), three read clients (job,
ingest and scanner, so five delivery classes and the tag cap are in play) and
two write clients. The range check itself is proven for any ranges at full
width. A bounded proof starts from reset.

==================  ========================================================  ================
Proof               Property                                                  Method and depth
==================  ========================================================  ================
``guard.sby``       The two-stage check equals the direct 49-bit compare      k-induction, 4
``range.sby``       Every AR and AW of an address and size is matched by      BMC, 8 cycles
                    an earlier in-range request of that address and size,
                    a read from its acceptance and a write from the cycle
                    it is first presented
``tags.sby``        No tag is issued while it is outstanding, and AR IDs      BMC, 14 cycles
                    are tags
``responses.sby``   A response to a client and id is delivered only while     BMC, 14 cycles
                    a request of that client and id is open, to one client,
                    beat 0 then beat 1 on consecutive cycles with no other
                    beat between, with the data returned for that request.
                    A first beat follows a cycle with room for its class,
                    and no line overflows a client of one or two lines
                    that raises room by rule 3 of section 2.3
``writes.sby``      Outstanding writes never exceed ``MaxWrites``             BMC, 20 cycles
==================  ========================================================  ================

The environment returns R beats only for outstanding IDs, in beat order with
a correct ``rlast``, with the beat address in the low data bits, and B only
after the last W beat of a write. Write clients hold valid, class, address and
size until their request is taken, and a read client does not reuse an id
while it is open. Each delivery class is a client that stores one line or two
lines, a free choice per class that is made at reset and then held, so one
run of the proof covers every mix of client sizes. A one-line class is sent
only 64-byte reads. Each client empties its lines at random and raises room
from a flop by rule 3 of section 2.3, with no margin beyond it, and it may
also withhold room for any number of cycles. A tag is first reused by an AR
in cycle 12, so the tag proof covers one reuse and the response proof covers
the first lines of every tag. Each proof takes under a minute in ``make
formal``. A depth of 15 cycles takes the response proof past a minute and a
half, and 20 cycles did not finish in four minutes.

The same properties are concurrent assertions in the RTL and are checked by
every simulation. The RTL also states rules 1 and 2 of section 2.3 directly:
a line starts only with room for its class, its first beat is presented in
the next cycle and its second beat in the cycle after, and at most one line
is between its start and its first beat. It further checks that every
delivered class matches its client and id, that read clients send only the
nine range classes and write clients the first eight, that write strobes
cover whole 32-bit words, that every tracker slot index is below 9, and that
the tracker entry that has just become valid holds the buffer address.

The proofs do not cover the read-after-write hold, fairness or progress. The
testbench covers these.

10.2 Testbench
--------------

``tb_mem`` drives six read clients and four write clients at random against
an AXI slave model with random latency, out-of-order returns, random ready on
AR, AW and W, and fixed addresses that return SLVERR, DECERR or poison. The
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
random as well, and every beat presented is taken. A client keeps at most 8
reads open per class, as the units do with their own buffers.

The sizes change only while no read is open. They are listed below by phase.

==========================  ==================================================
Phase                       One-line classes
==========================  ==================================================
First random phase and cap  Those of the units (mark-bit, stack, scanner)
Throughput                  None
Withhold                    A random choice per class
Abort                       Those that are two-line in the units
After the reset             A random choice per class
==========================  ==================================================

Write clients strobe whole 32-bit words. The testbench fails when a line arrives past the room of its class,
when the second beat of a line does not follow the first, or when a beat is
lost, repeated or delivered to the wrong client.

The run covers requests past the limit, below the base and straddling the
limit of each range, writes with offset bits set, lines at an odd beat and
writes of the SATB buffer class, the scanner and ingest tag cap, an abort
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
