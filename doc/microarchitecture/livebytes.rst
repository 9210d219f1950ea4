.. ============================================================================
.. livebytes.rst : live-byte accumulator microarchitecture
.. ============================================================================

======================
Live-byte accumulator
======================

1 Design
========

The live-byte accumulator (``sbg_livebytes``) adds the size of every valid
object to the 32-bit count of its region in the live-byte table. It holds
``Cfg.LiveEntries`` (16) fully associative write-combining entries, so the
table is read once when a region comes in and written once when it leaves.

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
region       20     Region index (heap offset bits 40:20)
count        32     Table word once read, else the sum of adds since allocation
fresh        1      No update written since allocation, so the count reads as zero
pins         6      Allocations not yet added
held         6      Counted adds waiting for the read (not yet retired)
need_read    1      Table read not yet issued
reading      1      Table read issued, response outstanding
dirty        1      A counted add has been applied since allocation
===========  =====  ==============================================================

An allocation hit stalls while ``pins + held`` would reach 63. With a scanner
window of 24 objects that takes more than 39 adds to one region during a single
table read, and it only delays the allocation.

2 Allocation
============

Each input is held in one register (``alloc_valid``, ``alloc_region`` and
``add_valid``, ``add_in``), and its ready is the register being empty. The
readys are flops, and no path runs from ``add_valid_i`` or the memory readys
to them. An input is taken at most every other cycle, which is far above the
rate of one allocation and one add per object. An allocation is admitted
only while more entries are free or evictable than the allocation already
held plus the one arriving (``alloc_admit_q``). Evictable entries drop only
when an allocation takes one, so a held allocation always finds a victim and
never waits on an add. The add register keeps the size as a granule count,
because every object size is a multiple of 16 bytes, and an assertion checks
that the low four bits of ``add_bytes_i`` are zero.

An add that is held while an allocation of the same region is held waits,
because that allocation may be its own, and an add that ran ahead of its own
allocation would release a pin that was never taken.
Allocations and adds share one region compare against every valid entry. When
both wait for it they take turns (``add_turn_q``), and otherwise the waiting
one has it.

An allocation hit increments the pins. A miss takes a victim, preferring a free
entry, and otherwise picks round-robin among entries that are not busy. An
entry is busy while it has pins, a read needed or outstanding, or a count
write waiting in stage 2 of the update pipeline (section 3). A dirty victim's
region goes straight into the request pipeline of section 2.1, and its count
is read through the count port of the update pipeline in the same cycle. The
entry then takes the new region, one pin, ``need_read`` and ``fresh``. Its
count is not written, since ``fresh`` makes it read as zero until the first
update. A held allocation waits while its victim is dirty and the pipeline
cannot take the write-back.

2.1 Request pipeline
--------------------

Table reads and write-backs share one two-stage pipeline. Stage A takes the
entry's region, and a write-back's count goes into one count register
(``wb_count_q``). Stage B adds the low part of ``live_base + 4 * region``
(bits 21:5) and keeps the carry. On the way out the carry picks the high part
of the address from the base or from a register that holds the base's high
part plus one, so no 48-bit add sits in one cycle. Stage B raises
``rd_req_valid_o`` or ``wr_req_valid_o`` and holds its request until taken.
The read id is the entry index. Stage A loads only when it is empty, so
``rd_req_ready_i`` and ``wr_req_ready_i`` reach stage B and the load of stage
A but no further. A request then takes two cycles per stage A slot, which is
far above the rate of one read per object.

The table below gives which request enters stage A.

==============  ============================================================
Request         Enters stage A when
==============  ============================================================
Read            Stage A is empty and no write-back is in stage A or B
Write-back      Stage A is empty, no entry needs a read, no write-back is
                in stage A or B and no read response arrives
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
waits in its register for that cycle, and ``rd_room_o`` is always high.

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

``flush_i`` starts a flush. An allocation and its add can still sit in the
input registers when it arrives. They are taken as usual, and entries start to
leave only once both registers are empty, because an allocation held back by
the flush would hold its add and the flush with it. Each cycle the valid entry
that is not busy and holds the round-robin grant of the victim choice then
leaves the table. A dirty entry goes through the request pipeline and a clean
one is dropped. ``flush_done_o`` rises once no
entry is valid, no write-back is in stage A or B and stages 1 and 2 are idle,
and it stays high until the next ``job_load_i``.

A write-back is a one-beat write of 32 bytes to the beat holding the region's
word, with the strobe covering only that word's 4 bytes, so other instances'
words in the same beat are untouched. The count is repeated in every word of
the beat, and only the strobe selects the word.

``job_abort_i`` drops every entry, input register and pipeline stage without
writing, keeps ``alloc_ready_o``, ``add_ready_o`` and ``rd_room_o`` high
and raises no request. ``job_load_i`` clears the same state and ``flush_done_o``.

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

6 Verification
==============

The proofs in ``formal/livebytes`` run two entries and four
regions that share one beat of the table, so evictions and write-backs happen
within a few cycles. One region is checked. Regions differ only in their word
of the beat, so it stands for all of them, and the other words read as zero.
The checked word starts with a free value, and a read takes its data when the
memory accepts it, so a read that overtakes a queued write-back sees the old
count. One add, chosen freely, carries a free byte count and every other add
carries zero. The three proofs are listed below.

===============  ====================================================  ==========
Proof            Property                                              Depth
===============  ====================================================  ==========
no_add_lost.sby  After the flush the checked word equals its start     16 cycles
                 value plus the watched add if it was counted there,
                 saturated
work.sby         After the flush the work decrements equal the         17 cycles
                 counted adds, and they never run ahead of them
evict.sby        No eviction picks an entry that is busy, no read is   Unbounded
                 issued while a write-back is in the request
                 pipeline, and a write-back takes the count port only
                 when it is free and only while no other write-back
                 is in the pipeline
===============  ====================================================  ==========

The bounded proofs reach an allocation, a read, adds on either side of the
response and a flush (a counted add of the checked region reaches the end of
a flush by cycle 14, with the cycle each input register adds and the count
write of stage 2), but not an eviction followed by the same region's return,
which takes about 25 cycles. Those sequences are covered by ``evict.sby``
and by the testbench. Sums of several nonzero adds in different orders are also
left to simulation, because they make the solver prove adder reassociation. The
proofs leave out abort, load and read faults.

The testbench ``dv/unit/livebytes/tb_livebytes.sv`` runs the full configuration
with a scanner model that keeps 24 objects in flight over 40 regions (six of
them hot, twelve sharing beats), a memory model with random latency and
backpressure that takes read data at acceptance, and a scoreboard of expected
counts, decrements and statistics. It covers saturation from large adds and
from table words near 0xFFFFFFFF, evictions whose write-back waits while the
region returns, an abort in mid-traffic and a reset in mid-traffic, each
followed by a clean job.
