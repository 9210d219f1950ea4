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
indexed by tag, so the R channel is always ready, and each client collects its
data from the buffer through a shared response bus. Writes all use ID 0, so
their responses return in order, and at most 8 are outstanding.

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
Accept     Round-robin grant among eligible clients, first free tag allocated
S1         Range mux and half-width compares, line compare against every tracked write
S2         Range result, then drop, hold for a write, or push to the AR queue
AR queue   Two entries, drives the AR channel from flops
R          R beat registered, then written to the buffer at (tag, beat)
Select     Round-robin among clients with a complete tag, then among its tags
Read       Buffer read into its output register, response fields from the tag table
Output     Buffer output register and response fields drive ``rd_rsp_o``
=========  ====================================================================

A client is eligible when a tag is free and, for the scanner and ingest
clients, when those two together hold fewer than ``ScanIngestTagCap`` (22)
tags. The remaining tags are then always open to the mark-bit, stack,
live-byte and job clients, whose reads free other work. The tag is allocated
at acceptance, so the cap counter is exact. A tag is freed when its last beat
is read from the buffer, or when its request is dropped.

2.2 Read buffer and delivery
----------------------------

The buffer is one 64 by 256 ``sbg_ram_1r1w`` (four ``fakeregfile_64x64``),
addressed by tag and beat. A per-tag beat bit selects the write address, and
the tag becomes complete when the beat matching its length arrives. Complete
tags are kept as one 32-bit vector per client, so the select stage needs no
search of the table. A line is delivered as beat 0 and beat 1 in consecutive
reads of the buffer. The ``err`` and ``poison`` bits of both beats report an
error or poison on any beat of the request.

The buffer has a one-cycle read latency, and its output register is the
output stage of the unit. The register keeps its value until the next read, so
a beat is held on ``rd_rsp_o`` until its client takes it. The next buffer read
is started only when the output stage is empty or its beat is taken in the
same cycle. One beat per cycle flows while the clients are ready. A client
that holds ``rd_rsp_ready_i`` low stalls the delivery to every client, which is
why a client may hold it low only briefly. Note that ``rd_rsp_ready_i`` reaches
the select stage and the buffer read address in the same cycle.

The select stage takes the response fields of the picked tag with its one-hot
grant, and the second beat of a line uses a copy taken at the pick. The
scanner and ingest cap counter sees freed tags one cycle late, off the select
path. It can only overstate the count, so the cap still holds.

3 Write path
============

A write is range checked while its client still holds it, because a client
keeps valid and payload stable until the transfer. Stage S1 picks a client by
round robin and registers only its index, class, address and size. Stage S2
takes the range result. A request that fails is accepted and dropped. A
request that passes is accepted once the write buffer is empty or empties in
the same cycle, and its data and strobes are taken straight from the client
port into the buffer. A client in S1 or S2 is not picked again until it is
accepted.

The buffer holds one write of up to 512 data and 64 strobe bits. It issues
its AW when fewer than ``MaxWrites`` writes are outstanding, and then sends its
W beats, starting the cycle after AW at the earliest. The next write enters the
buffer in the cycle of the last W beat, so a line write takes three cycles, as
it did with a queue, since AW and W of one buffer entry are serial. The index
of every issued write is pushed into an order queue, which the in-order B
responses pop.

Every accepted write holds an entry of the write tracker from acceptance until
its B response, or until it is dropped. The tracker has ``MaxWrites + 1`` (9)
entries, which covers 8 issued writes and the one in the buffer. An entry
holds the write's address bits 47:5, used by the read hold and for write fault
reports.

4 Ordering
==========

AXI orders nothing between reads and writes of different IDs, so a read of a
64-byte line is held while a write to that line is tracked. Stage S1 compares
the read's line address with all 9 tracker entries and registers the match
vector. Stage S2 holds while any matched entry is still valid. An entry freed
in a later cycle clears its bit, so a write accepted after the read never
holds it. A write accepted in the same cycle as a read is already in the
tracker when the read reaches S1, so it holds the read as well.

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

Read fault addresses come from a 32 by 43 ``sbg_ram_1r1w`` written in S1 and
read by tag when the beat arrives. A read error is also flagged in the
response delivered to the client.

7 Abort, load and reset
=======================

While ``job_abort_i`` is high every client request is taken and dropped.
Stage S2 drops its request, and queued ARs and AWs that have not yet been
presented are dropped, freeing their tags and tracker entries. An AR or AW
already presented stays valid until it is accepted, as AXI requires, and every
accepted AW gets all its W beats. R beats keep arriving and complete their
tags, and the select stage frees complete tags without reading the buffer or
driving a response. A beat held in the output stage is dropped. The write
stages drop the client they hold, whose request is then taken by the abort
handshake.

``rd_idle_o`` is high when no tag is in use and no beat is in the output
stage. ``wr_idle_o`` is high when the write tracker is empty,
which means that nothing is queued, no W beat is pending and no B is
outstanding.

``job_load_i`` drops a beat held in the output stage and clears the fault
register. Transactions that
are on AXI are never cleared, since their responses must still be taken. In
normal operation the unit is idle at a load, since a job completes only after
its reads and writes have finished. ``rready`` and ``bready`` are
flops that are low in reset and high after it.

8 Storage
=========

The arrays and queues of the unit are listed below.

================  ================  ================  ================================
Array             Organization      Implementation    Reason
================  ================  ================  ================================
Read buffer       64 x 256, 1R1W    4 fakeregfile     32 tags, 2 beats each
Read addresses    32 x 43, 1R1W     Flops             Fault address per tag
Tag table         32 entries        Flops             Client, id, length, beat, flags
AR queue          2 x 54 bits       Flops             Breaks the ready path from AXI
Write tracker     9 x 44 bits       Flops             8 issued, 1 in the buffer
Write buffer      1 x 629 bits      Flops             Holds W data until sent
B order queue     8 x 4 bits        Flops             Tracker index per issued write
================  ================  ================  ================================

9 Area and timing
=================

The unit synthesis estimate (ASAP7 slow corner, clock constraint only, the
unit synthesized alone) is given below.

===============  ======  =========  =================
Build            Cells   Registers  Slack at 1,739 ps
===============  ======  =========  =================
Earlier build    24,803  6,622      16 ps
Current build    16,740  3,898      22 ps
===============  ======  =========  =================

The figures come from ``/tmp/sbg_unit_synth.sh mem build/<name>/mem`` run from
the repository root. The synthesis trades spare time for area, so the slack
stays small at any size. The latest path runs from the output stage's client
field through the select stage to the tag arbiter. The 32 by 43 read address
array is the largest flop array left.

10 Verification
===============

10.1 Proofs
-----------

The proofs below are run with SymbiYosys. The unit proofs use four tags, two
outstanding writes, fixed ranges, 16-bit request addresses, 2-bit client ids,
three read clients (job, ingest and scanner) and two write clients. The range
check itself is proven for any ranges at full width. A bounded proof starts
from reset.

==================  ========================================================  ================
Proof               Property                                                  Method and depth
==================  ========================================================  ================
``guard.sby``       The two-stage check equals the direct 49-bit compare      k-induction, 4
``range.sby``       Every AR and AW of an address and size is matched by      BMC, 8 cycles
                    an earlier accepted in-range request of that address
                    and size
``tags.sby``        No tag is issued while it is outstanding, and AR IDs      BMC, 12 cycles
                    are tags
``responses.sby``   A response to a client and id is delivered only while     BMC, 12 cycles
                    a request of that client and id is open, to one client
``writes.sby``      Outstanding writes never exceed ``MaxWrites``             BMC, 20 cycles
==================  ========================================================  ================

The environment returns R beats only for outstanding IDs, in beat order with
a correct ``rlast``, and B only after the last W beat of a write. Write
clients hold valid, class, address and size until their request is taken. A tag can be
reused from cycle 11, so the tag and response proofs cover one reuse. The tag
proof was also run to 15 cycles, which took 17 minutes. The same properties
are concurrent assertions in the RTL and are checked by every simulation.

The proofs do not cover read data values, the read-after-write hold, fairness
or progress. The testbench covers these.

10.2 Testbench
--------------

``tb_mem`` drives six read clients and four write clients at random against
an AXI slave model with random latency, out-of-order returns, random ready on
AR, AW and W, and fixed addresses that return SLVERR, DECERR or poison. The
slave applies write data only when it sends the B response and takes read
data when it accepts the AR, so a read issued too early returns stale data.
The testbench keeps every version of every beat and accepts any version not
older than the newest write accepted before the read.

The run covers out-of-range requests of every kind, the scanner and ingest
tag cap, an abort under traffic with its drain, a reset in mid-traffic, and a
request in the first cycle after reset. A throughput phase with 32-byte reads,
no backpressure and a fixed latency requires at least 950 ARs and 950
response beats in 1,000 cycles.
