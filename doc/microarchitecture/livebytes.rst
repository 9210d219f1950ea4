.. ============================================================================
.. livebytes.rst : live-byte accumulator microarchitecture
.. ============================================================================

======================
Live-byte accumulator
======================

1 Design
========

The live-byte accumulator (``sbg_livebytes``) adds the size of every valid
object to the 32-bit count of its region in the live-byte table of the
object's job slot. It holds ``Cfg.LiveEntries`` (16) fully associative
write-combining entries shared by the two slots, so a table is read once when
a region comes in and written once when it leaves. Every entry, allocation,
add, read, write-back and statistic carries its slot, and an entry reads and
writes only its own slot's table (``ctx_i[slot].live_base``).

The scanner names a region twice for each object entry it pops. The allocation
(``alloc``) comes at the pop, so the region's count is read alongside the
object's header. The add (``add``) comes after the first chunk has been
scanned, with the size in bytes and ``ok`` set for a valid object. An
allocation pins its entry and the add releases the pin, so an entry is never
evicted while an object that names it is still in the scanner.

1.1 Entry
---------

Each entry holds the fields below, all in flops.

===========  =====  ==============================================================
Field        Bits   Meaning
===========  =====  ==============================================================
valid        1      Entry in use
slot         1      Job slot of the region
region       20     Region index (heap offset bits 40:20)
count        32     Table word once read, else the sum of adds since allocation
fresh        1      No update written since allocation, so the count reads as zero
pins         5      Allocations not yet added
held         5      Counted adds waiting for the read (not yet retired)
need_read    1      Table read not yet issued
reading      1      Table read issued, response outstanding
dirty        1      A counted add has been applied since allocation
===========  =====  ==============================================================

An allocation hit stalls while ``pins + held`` would reach 31. With a scanner
window of 24 objects that takes more than 7 adds to one region during a single
table read, and it only delays the allocation. A region is matched only
against entries of the same slot, so both slots may hold the same region
number at once.

2 Allocation
============

Each input is held in one register (``alloc_valid``, ``alloc_slot``,
``alloc_region`` and ``add_valid``, ``add_in``), and its ready is the register
being empty. The readys come from flops, selected by the arriving slot, and no
path runs from ``add_valid_i`` or the memory readys to them. An input of a
slot that is loading or aborting is taken and discarded. An add is taken at
most every other cycle and an allocation at most every third, which is far
above the rate of one allocation and one add per object. An allocation is
admitted only into an empty register with no allocation arriving, and only
while its slot's victim class (section 2.2) holds a free or idle entry
(``admit_q``). Only the allocation register takes entries, so that entry is
still there when the allocation fires, and a held allocation never waits on
an add. The add register keeps the size as a granule count,
because every object size is a multiple of 16 bytes, and an assertion checks
that the low four bits of ``add_bytes_i`` are zero.

An add that is held while an allocation of the same region is held waits,
because that allocation may be its own, and an add that ran ahead of its own
allocation would release a pin that was never taken.
Allocations and adds share one region compare against every valid entry. When
both wait for it they take turns (``add_turn_q``), and otherwise the waiting
one has it.

An allocation hit increments the pins. A miss takes a victim from its slot's
class, preferring a free entry, and otherwise picks round-robin among the
class's entries that are not busy. An
entry is busy while it has pins, a read needed or outstanding, or a count
write waiting in stage 2 of the update pipeline (section 3). A dirty victim's
region goes straight into the request pipeline of section 2.1, and its count
is read through the count port of the update pipeline in the same cycle. The
entry then takes the new region, one pin, ``need_read`` and ``fresh``. Its
count is not written, since ``fresh`` makes it read as zero until the first
update. A held allocation waits while its victim is dirty and the pipeline
cannot take the write-back.

2.1 Slots and shares
--------------------

While ``split_i`` is high, each slot's share is ``Cfg.LiveSplitShare`` (8)
entries, and otherwise a lone job may use all 16. In the instance,
``split_i`` is the scanner's ``live_split_o``, which follows the split of the
mark-bit unit but rises only once neither slot has more than its share of
objects between pop and live add (scanner page, section 2.3). The number of valid entries
of each slot is kept in a counter (``owned_q``) that follows every
allocation, eviction, flush and clear, so the class of a slot is decided from
flops. The classes are given in the table below.

=================================  ==========================================
Case                               Victims the allocation may take
=================================  ==========================================
Not split                          Any free entry, or any idle entry
Split, slot at or above its share  An idle entry of its own slot
Split, slot below its share        A free entry, or an idle entry of the
                                   other slot while that slot is above its
                                   share
=================================  ==========================================

An idle entry is valid and not busy. The split level is registered with the
admission and kept with the held allocation, so its victim is chosen by the
rule that it was admitted under. A change of ``split_i`` therefore needs no
flush: entries of the other slot stay and are replaced as allocations arrive.
An evicted entry writes back to its own slot's table and counts among its own
slot's write-backs, whichever slot's allocation took it.

2.2 Request pipeline
--------------------

Table reads and write-backs share one two-stage pipeline. Stage A takes the
entry's region and slot and registers bits 21:5 of that slot's table base, so
the slot select sits ahead of a register, and a write-back's count goes into
one count register (``wb_count_q``). Stage B adds the low part of
``live_base + 4 * region`` (bits 21:5) and keeps the carry. On the way out the
carry picks the high part of the address from the slot's base or from a
register per slot that holds the base's high part plus one, so no 48-bit add
sits in one cycle. Both requests carry the entry's slot. Stage B raises
``rd_req_valid_o`` or ``wr_req_valid_o`` and holds its request until taken.
The read id is the entry index. Stage A loads only when it is empty, so
``rd_req_ready_i`` and ``wr_req_ready_i`` reach stage B and the load of stage
A but no further. A request then takes two cycles per stage A slot, which is
far above the rate of one read per object.

The table below gives which request enters stage A.

==============  ============================================================
Request         Enters stage A when
==============  ============================================================
Read            Stage A is empty, no write-back is in stage A or B and the
                entry's slot is not clearing
Write-back      Stage A is empty, no entry needs a read, no write-back is
                in stage A or B, no read response arrives and the entry's
                slot is not clearing
==============  ============================================================

At most one write-back is in the pipeline, so its count register stays
stable until the write is taken. Write-backs then leave at most one every
three cycles, which only slows a flush of many dirty entries.

The memory unit holds a read of a line behind writes it has already taken, but
it cannot see a write-back still in stage A or B, so a region evicted and
allocated again would otherwise read its old count. A write-back waits for
pending reads, and reads only come from allocations, which stall behind a
dirty victim, so neither side can starve the other.

3 Update pipeline
=================

Adds and read responses share a three-stage pipeline. Stage 0 matches the
add's region against the entries (or takes the entry index from the response
id) and registers the entry index, the value and the entry's count (zero while
the entry is fresh). Stage 1 adds the value to the count, saturates at
0xFFFFFFFF and registers the result in ``sum_q``. Stage 2 writes ``sum_q``
into the entry and clears ``fresh``. The add is built from two 16-bit halves
with a carry select, and no path runs from the adder to the 16 count
registers. A match, select and add in one cycle would not meet 575 MHz.

Two updates of one entry can be in flight at once, and neither reads a stale
count. The table below gives where stage 0 takes the count from.

=====================================  =======================================
Entry of the update in stage 0         Count used by stage 1
=====================================  =======================================
Also in stage 1                        The stage 1 sum, through ``s1_chain_q``
Also in stage 2 (``write_pending_q``)  ``sum_q``, registered in stage 0
Neither                                The stored count, or zero while fresh
=====================================  =======================================

Stage 2 is held one-hot in ``write_pending_q``, and an entry with a pending
write is busy, so it is neither evicted nor flushed before its count is
written. A read response has priority over an add in stage 0, so the add
waits in its register for that cycle, and ``rd_room_o`` is always high, so
every beat is taken in the cycle it arrives. A beat of a slot that is loading
or aborting is dropped. A beat with ``err`` or ``poison`` set frees its read
as a normal response would, with its word taken as zero, because its job is
about to abort. Stage 1 carries the slot, and an update whose slot clears in
that cycle changes nothing.

The count port of stage 0 also serves write-backs. In a cycle with neither a
response nor an add, stage 0 reads the count of the entry chosen for eviction
or flush into ``wb_count_q``, so the 16 counts have one read multiplexer.
A write-back entry is not busy, so it is neither fresh nor pending a write,
and its stored count is current.

The count reads as zero when an entry is allocated. Adds that arrive before the
read returns are summed into it, and the response adds the table word to that
sum. For values that are never negative, saturating each sum in turn gives the
same result as saturating the total, so the order of adds and response does not
matter.

The table below gives what stage 1 does for each kind of update.

================  ================================================================
Update            Stage 1
================  ================================================================
add, ok = 1       Count plus bytes, dirty set, one pin released, ``stat_valid_o``
                  with the bytes. Retired now if the count has been read, else
                  held.
add, ok = 0       One pin released, no count change. Retired now if the count has
                  been read, else held, as for ok = 1, because the add of an
                  invalid header carries its object's work item.
read response     Count plus table word, ``reading`` cleared, held adds retired
================  ================================================================

Retirements are summed in a backlog counter that drives ``work_dec_o`` with at
most three per cycle, one cycle later. A late decrement only delays
termination. It can never make the work count reach zero early.

4 Flush, abort and load
=======================

``flush_i[s]`` starts the DONE flush of slot s. An allocation and its add of
that slot can still sit in the input registers when it arrives. They are taken
as usual, and the slot's entries start to leave only once neither register
holds an item of the slot, because an allocation held back by the flush would
hold its add and the flush with it. Each cycle the lowest idle entry of a
flushing slot then leaves the table, unless an allocation miss or an add uses
the victim choice or the count port in that cycle. A dirty entry goes through
the request pipeline and a clean one is dropped. The other slot's entries,
allocations and adds go on meanwhile. ``flush_done_o[s]`` rises once no entry
of the slot is valid, no write-back of the slot is waiting for the memory
unit's handshake, stage 1 holds no update of the slot and neither input
register holds an item of it. It stays high until the slot's next
``job_load_i``.

A write-back is a one-beat write of 32 bytes to the beat holding the region's
word, with the strobe covering only that word's 4 bytes, so other instances'
words in the same beat are untouched. The count is repeated in every word of
the beat, and only the strobe selects the word.

``job_abort_i[s]`` and ``job_load_i[s]`` clear slot s only. Its entries are
freed at once (only ``valid`` and ``need_read`` are cleared, since an
allocation sets every other field), its items in the input registers, stage 1
and the request pipeline are dropped without writing, and its backlog of
decrements is cleared. For a held abort, ``alloc_ready_o`` and
``add_ready_o`` are high for the slot's inputs, and no request of the slot is
raised. A load also clears the slot's ``flush_done_o``. A read of an aborted
entry may still be outstanding when the other slot takes that entry and reads
with the same id. Its beats arrive while the abort is still held, since the
job unit holds it until the slot's reads are back, and are dropped by their
slot.

4.1 Write-backs per slot
------------------------

``wb_idle_o[s]`` is a flop that is low from the cycle after a write-back of
slot s is chosen (an eviction or a flush pick of a dirty entry of the slot)
until the cycle after the memory unit takes it (``wr_req_valid_o`` and
``wr_req_ready_i``). At most one write-back is in the pipeline. An abort drops
its slot's write-back, and the flag rises in the next cycle.

4.2 Fault address
-----------------

In the cycle after a beat with ``err`` or ``poison``, ``rd_fault_addr_o``
gives the address that its read was issued with. The beat's entry region and
the table base of the beat's slot are added in the cycle of the beat (bits
21:5 and the carry are registered), and the carry picks the high part on the
way out from the same per-slot registers as the request pipeline. For a slot
that is already aborting, the entry may have been taken by the other slot,
and the address is then not that of the read.

5 Timing and area
=================

The figures below come from
``make -f tools/synth.mk build/synth/units/livebytes/summary.txt`` at the slow
corner with the synthesis wire estimate. The first column is the unit before
the input buffers, the second before the stage 2 count write, the third before
the changes listed below and the fourth the unit now.

======================  =============  =============  =============  ===========
Figure                  First build    Input buffers  Stage 2        Now
======================  =============  =============  =============  ===========
Cells                   7,669          8,745          8,835          6,904
Registers               1,377          1,571          1,587          1,447
Slack                   -188 ps        +4 ps          +12 ps         +16 ps
======================  =============  =============  =============  ===========

The area was taken from parts that held more than their rate or latency
needs. The changes are listed below in the order they were made, each with
the cells it saved in the synthesis run that followed it.

===========================================================  ===========
Change                                                       Cells saved
===========================================================  ===========
Write-backs read their count through the stage 0 port and    1,292
keep it in one register, and stage B keeps the carry in
place of the 48-bit address
One-entry input registers in place of skid buffers, and the  298
flush pick taken from the round-robin grant
Response word select written as an AND-OR of decoded         329
selects
Add register holds the size in granules, without the four    12
low bits that are always zero
===========================================================  ===========

Synthesis spends the spare time of a path on area, so the slack of the unit
alone stays within a few picoseconds of zero whatever its logic depth. The
paths fixed in this unit are listed below, with the slack of each path before
the change and the slack of the latest path of the unit after it. The first
figure of the fourth path was measured in ``make synth`` of the instance, and
all other figures on the unit alone.

==========  ===================  ===================  ========  ========
Unit        Start                Endpoint             Before    After
==========  ===================  ===================  ========  ========
livebytes   ``add_valid_i``      ``alloc_ready_o``    -188 ps   +4 ps
livebytes   ``s1_value_q``       ``s1_base_q``        -88 ps    +4 ps
livebytes   ``add_valid_i``      ``held_q``           -69 ps    +4 ps
livebytes   ``s1_chain_q``       ``count_q``          -3 ps     +5 ps
==========  ===================  ===================  ========  ========

The first and third paths ran from the add port through the region compare
into the allocation ready and the pin and held counters. The input registers
start them at a flop and end the ready at a flop. The second path ran through
the 32-bit add, the saturation and the same-entry select into ``s1_base_q``,
which the chain flag and ``sum_q`` remove. The fourth path ran from the chain
flag through the add and the saturation into the 16 count registers, whose
load the instance wire estimate made too slow. The count is now written from
``sum_q`` in stage 2, so the add ends at the 32 flops of ``sum_q``. The latest
path of the unit runs from ``need_read_q`` through the victim choice into
``pins_q``.

The unit is 1,904 cells above its budget of 5,000. The 16 entries hold 1,120
of the 1,447 flops, and with their write enables, the region compare and the
count and region read multiplexers they take about 5,000 cells on their own.
The budget cannot be met without fewer bits per entry.

Synthesis removes one register of the unit as constant: the top bit of the
victim arbiter's priority mask (``u_victim_arb.priority_q[15]``), which a
grant always sets. The arbiter is the shared ``sbg_rr_arb``, whose other
instances have the same constant bit, so the bit is left to that module.

5.1 Two slots
-------------

The figures below come from the same command. The first column is the
release 1.0 unit synthesized again with the two-slot package, the second the
first two-slot build, the third the build whose clear resets two flags only
(below), and the last the unit now.

=========  ===========  ===========  ============  =====
Figure     Release 1.0  First build  Clear of two  Now
=========  ===========  ===========  ============  =====
Cells      6,779        8,679        8,040         7,930
Registers  1,447        1,560        1,560         1,526
Slack      +12 ps       +26 ps       +28 ps        +5 ps
=========  ===========  ===========  ============  =====

A clear of a slot first reset every flag and counter of each of its entries,
which put a slot select in front of 16 entries of 16 bits. Only ``valid`` and
``need_read`` are read while an entry is free, so only they are cleared, and
this saved 639 cells. The pin and held counters were then narrowed from six
bits to five, which saved 110 cells. Sharing the request pipeline's region
select with the fault address instead added 208 cells, because it put the
fault adder behind the victim choice, and it was not kept.

The unit is 630 cells above its two-slot budget of 7,300 and 1,151 above the
release 1.0 unit in the same run. Of the 79 added registers, 19 hold the
fault address and 26 the second slot's base increment. The rest of the
difference is the slot compare in the region match, the victim classes and
their entry counts, the separate flush pick and the per-slot clears, and the
time that the synthesis no longer has to spend on area.

6 Verification
==============

The proofs in ``formal/livebytes`` run two slots that share two entries, with
a share of one entry each while split, and four regions that share one beat
of each slot's table, so evictions, write-backs and share changes happen
within a few cycles. The two tables sit at different bases. One slot, chosen
freely and fixed for the run, is watched, and the other may abort at any
time and then stays aborted. ``split_i`` is free. One region is checked. Regions differ only in their word of
the beat, so it stands for all of them, and the other words read as zero. The
checked word of each table starts with a free value, and a read takes its data
when the memory accepts it, so a read that overtakes a queued write-back sees
the old count. Reads are held per slot and entry, and the beats of the
aborted slot may come back at any time. One add of the watched slot, chosen
freely, carries a free byte count and every other add carries zero. Each
property is also written as a concurrent assertion at the end of the module.
The proofs are listed below.

===============  ====================================================  ==========
Proof            Property                                              Depth
===============  ====================================================  ==========
no_add_lost.sby  After the watched slot's flush its checked word       16 cycles
                 equals its start value plus the watched add if it
                 was counted there, saturated, and every read and
                 write goes to the table of its own slot
work.sby         After the watched slot's flush its work decrements    17 cycles
                 equal its adds, and they never run ahead of them
evict.sby        No eviction picks a busy entry, a split allocation    Unbounded
                 keeps to its class (section 2.1), a flush takes only
                 an idle entry of a flushing slot, no read is issued
                 while a write-back is in the request pipeline, a
                 write-back takes the count port only when it is free
                 and only while no other write-back is in the
                 pipeline, a slot's write-back keeps its
                 ``wb_idle_o`` low until it is taken and its
                 ``flush_done_o`` waits for it, and an aborted slot
                 holds no entry and raises no request
reach.sby        Cover: a flush of the watched slot that has counted   Step 14
                 the watched add and written it back
===============  ====================================================  ==========

The bounded proofs reach an allocation, a read, adds on either side of the
response and a flush (``reach.sby`` finds a counted add of the checked region
written back at the end of a flush at step 14), but not an eviction followed
by the same region's return, which takes about 25 cycles. Those sequences are
covered by ``evict.sby`` and by the testbench. Sums of several nonzero adds
in different orders are also left to simulation, because they make the
solver prove adder reassociation. The proofs leave out loads and read faults.

The testbench ``dv/unit/livebytes/tb_livebytes.sv`` runs the full configuration
with a scanner model that keeps up to 24 objects of each slot in flight over 40
regions (six of them hot, twelve sharing beats), a memory model with random
latency and backpressure that takes read data at acceptance and keeps one table
per slot, and a scoreboard of expected counts, decrements and statistics per
slot. The cases below run in order, the first five in slot 0 alone as in
release 1.0.

* Saturation from large adds and from table words near 0xFFFFFFFF.
* Evictions whose write-back waits while the region returns.
* An abort and a reset in mid-traffic, each followed by a clean job.
* Both slots with entries held while ``split_i`` changes eight times, then a
  flush of slot 0 while slot 1 goes on adding, then a flush of slot 1.
* A lone job in slot 1 under backpressure with saturating counts.
* An abort of slot 1 in mid-traffic while split, beside slot 0, then a clean
  slot 1 job beside slot 0.
* A faulted read of slot 1, whose address is checked in the next cycle,
  followed by an abort of slot 1 while slot 0 runs to its flush.

A monitor checks the class of every split allocation, and the memory model
checks that no write-back of a slot is taken while its ``wb_idle_o`` is high.
