.. ============================================================================
.. stack.rst : mark stack microarchitecture
.. ============================================================================

==========
Mark stack
==========

1 Design
========

The mark stack (``sbg_stack``) holds the work of the marking engine as 64-bit
entries (``stack_entry_t``). It takes object entries from the mark-bit unit and
continuations from the scanner, and hands one entry per cycle to the scanner.
Each entry carries its job slot in ``stack_entry_t.slot``, and each slot has a
stack of its own. The order of entries does not matter to marking, so only
the multiset of each slot's entries must be kept.

The storage of a slot is in three levels, listed from the top:

* a top buffer of 4 flop places (``sbg_stack_top``) per slot, where pushes
  take place, and one pop register that both buffers feed;
* a stack in the shared RAM array of ``Cfg.StackEntries`` entries (512), two
  single-port RAMs of 256 by 64 bits interleaved by entry parity, so the pair
  of entries ``2w`` and ``2w+1`` is word ``w`` of both banks;
* the slot's spill area in memory (``ctx_i[slot]``), a stack of 64-byte blocks
  of eight entries each.

The two slots' stacks share the array and grow toward each other. Slot 0
grows up from word 0 and slot 1 down from word 255, so the word at depth
``k`` of a slot is ``k`` or its complement. Every transfer between a top
buffer and the array moves a whole word, and spills and fills move four
words. Both stacks therefore always hold whole words, and the free words lie
between them. A lone job may use the whole array.

Spill and fill both work at the top of a slot's stack in the array, since
order does not matter to marking. A spill takes the top four words, and a fill
reserves four words on top of the stack when it is issued and lands into them.

1.1 Ports
---------

The ports are those of ``u_stack`` in ``sbg_top``. The table below lists them
by group.

=====================  ===  ==========================================================
Port                   Dir  Description
=====================  ===  ==========================================================
ctx_i[s]               in   Context of slot ``s``, only ``spill_base`` and
                            ``spill_blocks`` are used
job_load_i[s]          in   Clears slot ``s`` only
job_abort_i[s]         in   Clears slot ``s`` only, for as long as it is high
split_i                in   Both slots are marking, each stack's high mark is
                            ``Cfg.StackSplitHighMark``
push_*                 in   Object entries from the mark-bit unit, slot in the entry
cont_*                 in   Continuations from the scanner, slot in the entry
pop_*                  out  Entries to the scanner with their slot, held stable
                            until taken
rd_req_*, rd_rsp_*     out  Fill reads of one 64-byte line (range ``RngSpill``),
                            with the slot in the request
rd_room_o              out  Room for a fill line to start delivery, from a flop
rd_fault_addr_o        out  Block address of the read whose first beat faulted,
                            in the cycle after that beat
wr_req_*               out  Spill writes of one 16-byte pair each (range
                            ``RngSpill``), with the slot in the request
spill_o[s]             out  Pulse per spill block of slot ``s``, on its last pair
                            accepted
overflow_o[s]          out  Pulse once when slot ``s`` needs a spill and its
                            area is full
=====================  ===  ==========================================================

``push_ready_o`` and ``cont_ready_o`` are the readies of the top buffer of the
slot named by the entry on offer. They are flops chosen by the entry's slot
bit.

2 Top buffers
=============

Each top buffer is a circular buffer of 4 places with a bottom pointer, a top
pointer and a count. Pushes, refill data and the pop register use its top end,
and drains use its bottom end. A place holds the kind, chunk and granule of
an entry. The slot follows from the buffer and the reserved field is zero, so
neither is stored. The places have two write ports. In the cycle in
which refill data arrives, it takes both ports and the push inputs of that
slot are not ready.

``push_ready_o`` is high while one place is free and ``cont_ready_o`` while
two are free, so both inputs can be taken in one cycle. Both readies are
flops, loaded from the refill reservation of the next cycle and a bound on
the next count that counts pushes, refill data and drains and leaves out pops,
so the scanner's pop ready does not reach them. With drains in the bound the
buffer takes one entry a cycle while it drains.

One pop register serves both buffers. It is loaded from the top place of one
buffer whenever it is empty or being taken, which keeps ``pop_entry_o``
stable while ``pop_valid_o`` waits for ``pop_ready_i``. It holds the kind,
chunk and granule of the entry and the slot of the buffer it came from, and
the reserved field of ``pop_entry_o`` is zero. The pops of the two slots are
served in turn: a turn flop names the buffer that is taken first when both
hold entries, and it passes to the other buffer after each take. A buffer
being cleared is never taken, and an entry of a slot being cleared leaves the
pop register in the next cycle.

Each buffer is kept between its two marks by its stack in the array. The
table below gives them.

===========  =====  ==========================================================
Mark         Value  Action
===========  =====  ==========================================================
Drain        3      Two places from the bottom are written to the stack top
Refill       0      A word from the stack top is read onto the buffer top
===========  =====  ==========================================================

A refill is issued only while the buffer is empty and no refill is in flight,
so the data finds two free places one cycle later even after two pushes. It
cannot count on a take in the same cycle, because the pop register may be
holding the other slot's entry. A drain leaves at least one entry, so a
refill never follows a drain of the same entries. Each buffer is half the depth of the release 1.0
buffer, which keeps the cost of the second buffer inside the unit's cells.

3 Array schedule
================

Each bank serves one access per cycle, and every access moves one word (a
pair of entries) at the same address in both banks. The table below gives the
order in which the pair of banks is granted.

========  ====================  ==================================================
Priority  Access                Reason
========  ====================  ==================================================
1         Fill write            Beats are taken without backpressure, and their
                                second halves are held for two cycles only
2         Spill read            Frees a word once read
3         Refill or drain       Keeps the top buffers between their marks, the
                                two slots in turn
========  ====================  ==================================================

The turn passes to the other slot after the slot whose turn it is has been
served, and a slot without a refill or drain leaves the cycle to the other.
A refill of a slot comes before a drain of the same slot.

4 Occupancy and marks
=====================

``used_q[s]`` counts the words of slot ``s`` in the array: entries, fill
reservations and spill words not yet read. It is a register of its own,
updated with the stack, so the mark compares start at a flop. The free words
are ``256 - used_q[0] - used_q[1]``.

A drain of a slot waits for a free word, and leaves four free words for a fill
issued in the same cycle. A push therefore waits for a free entry, and the
stacks never overlap. The wait is bounded by the other stack's spill writes,
because a full array lowers the high mark as below, and the larger stack is
then over it.

The high mark of each slot is chosen from the table below.

==================================  ==============================  ========
Condition                           Mark                            Entries
==================================  ==============================  ========
``split_i`` low, array not full     ``Cfg.StackHighMark``           496
``split_i`` high                    ``Cfg.StackSplitHighMark``      240
Array full                          ``Cfg.StackSplitHighMark``      240
==================================  ==============================  ========

With ``split_i`` low a stack reaches 496 entries only when it holds almost
the whole array, so a lone job sees the release 1.0 mark. When the array is
full, one stack holds at least 256 entries and spills. A change of
``split_i`` takes effect on the next spill decision. A stack over the new
mark spills as soon as no fill of its slot is outstanding.

5 Spill
=======

A spill of slot ``s`` starts when ``used_q[s]`` reaches the slot's high mark,
the stack holds at least four words, no spill is in progress, no fill of the
slot is outstanding or waiting to be requested, the slot is not stopped by a
faulted fill, and the spill engine holds the slot with its address settled.
It reads the slot's top word once per pair, taking whichever word is on top
at the time, and ``used_q[s]`` counts down by one with each read. Drains of
the same slot go on during the spill, since the stack only grows above the
words still to be read. Refills of that slot wait until the spill has ended.

The block is written at ``spill_base + 64 * blocks`` of the slot as four
writes of one pair. Each pair is held on the RAM outputs and sent as a
32-byte beat write with the pair in both halves of the beat and a 16-byte
strobe on its own half. No bank is read while a pair waits for the memory
unit, so the refills of both slots pause for the few cycles of a spill.
Drains write the banks and go on. ``blocks_q[s]`` counts up and
``spill_o[s]`` pulses when the memory unit takes the last pair.

A spill of a slot is never started while a fill of the same slot is
outstanding, including a fill request not yet taken. AXI does not order a
write behind a read of the same line, so a spill into the block being filled
could lose or repeat its entries. Fills and spills of different slots use
different spill areas.

When slot ``s`` needs a spill and ``blocks_q[s]`` equals
``ctx_i[s].spill_blocks``, ``overflow_o[s]`` pulses once for the job, which
then aborts with SPILL_FULL. Nothing is dropped. The stack fills, the top
buffer and the pop register fill, and then pushes of that slot wait.

6 Fill
======

A fill of slot ``s`` is issued when the level (``used_q[s]`` in entries, the
top buffer, the pop register and refill reads in flight) is at most
``Cfg.StackLowMark``, the slot's spill area holds a block, a fill id is free,
four words are free, and no spill of the slot is wanted or in progress.
``blocks_q[s]`` counts down at once, and the fill reads the new block
``blocks_q[s]``. Its four words are reserved on top of the slot's stack, and
``used_q[s]`` counts up by four. ``ceiling_q[s]`` records the top of that
block.

While fills of a slot are outstanding, its refills take only words above
``ceiling_q[s]``, which were drained after the newest fill was issued. The
words below wait until every fill of the slot has landed.

6.1 Fill table
--------------

The two slots share four fill ids, and a read carries its id. The table below
lists what each id holds.

===================  =====  ================================================
Register             Bits   Holds
===================  =====  ================================================
``fill_busy_q``      1      The id is in use
``fill_slot_q``      1      Slot of the fill
``fill_drop_q``      1      The fill's beats are thrown away
``fill_quarters_q``  3      Half beats written, 0 to 4
``fill_base_q``      8      Lowest word of the reserved block
``fill_low_q``       16     Block address bits 21:6, saved at the request
``fill_carry_q``     1      Carry of that sum into bits 47:22
===================  =====  ================================================

An id is freed when its four half beats are written, when the last beat of a
dropped read has come, or when its slot is killed after both beats came. A
fill request not yet taken is withdrawn at a kill of its slot and its id freed
at once.

6.2 Beats
---------

The beats arrive under the read delivery contract (Memory request unit,
section 2). By its rule 1 a clean line starts only in a cycle in which
``rd_room_o`` is high, and its two beats are presented in the two cycles
after the start, with no ready. By its rule 2 a line starts no earlier than
the cycle of the previous line's last beat. Every half beat (two entries) is
written to the array at ``fill_base_q + 2 * beat + half``. The low half of a
beat is written from the response bus in the cycle it arrives. The high half
goes down a delay line of two 128-bit stages, with its id and beat number,
and is written two cycles later. A line is therefore written in four cycles
in a row, in the order below.

=====  ===============  =========================
Cycle  Response bus     Array write
=====  ===============  =========================
0      Beat 0           Beat 0, entries 0 and 1
1      Beat 1           Beat 1, entries 4 and 5
2      None             Beat 0, entries 2 and 3
3      None             Beat 1, entries 6 and 7
=====  ===============  =========================

``rd_room_o`` is a flop that is low in the cycle after every beat written.
The two-stage delay line is then the only line storage, as in release 1.0.

A beat with ``err`` or ``poison``, a beat of a slot whose load or abort is
high, and a beat of a dropped fill are taken at any time without room and
thrown away. Such a beat marks its fill dropped, and the fill's id is freed
by its last beat. A faulted beat also stops its slot (``broken_q``): the
slot's reserved words never land, so its refills, spills and fills stop, and
the memory unit's fault report ends the slot's job. The block address of
every beat's read is registered and drives ``rd_fault_addr_o``, so in the
cycle after a faulted first beat the output names that read as issued. The
address is rebuilt from the id's low sum, and from its carry, which is added
to the slot's base bits 47:22 in the cycle of the beat. The two slots share
that one increment.

7 Spill engine and addresses
============================

The two slots share one spill and fill engine, because a spill takes the
array port for a few cycles at a time and fills wait for the memory. The
engine holds one slot at a time (``addr_slot_q``), and its address register
holds ``spill_base + 64 * blocks`` of that slot. The engine moves to the
other slot when that slot wants a spill or a fill and the held slot wants
neither or has just been served (a spill done, a fill request taken or an
overflow reported). It never moves while a spill is in progress or a fill
request waits.

The sum is split over two registers (bits 21:6 with the slot's block count,
then the carry into bits 47:22), and the slot's base is picked into the first
of them, where only the low 16 bits are added. The second stage reads bits
47:22 of the base from the context again rather than from a copy, because
the context does not change during a job. A request waits two cycles
after the engine's slot or that slot's block count moves. The spill room test
(``blocks_q < spill_blocks`` of the slot) is a flop loaded in the same stage.

8 Job load, abort and reset
===========================

``job_load_i[s]`` clears slot ``s``'s top buffer, counts, marks, block count
and stop flag, and so does ``job_abort_i[s]`` for as long as it is high. The
other slot is untouched. Entries of slot ``s`` pushed during its abort are
dropped, and its readies are high from the cycle after the clear. A spill of
slot ``s`` in progress is dropped, and its spill write is withdrawn when the
abort starts, since the memory unit takes no new work of an aborting slot.
The fills of slot ``s`` are dropped as in section 6.2, and their held halves
are marked empty at once. With only slot 0 in use the unit behaves as the
release 1.0 unit did, apart from the timing of its transfers.

A reset clears both slots.

9 Sizes and marks
=================

The sizes and marks are listed below with their reasons.

==================  =======  ============================================================
Item                Value    Reason
==================  =======  ============================================================
Array               512      Fixed by the requirements (two 256 by 64 macros)
Top buffer          4        One per slot, two pushes and a pop per cycle with word
                             transfers
Pop register        1        Shared by the slots, which take turns
Fill ids            4        Shared, 32 entries per round trip
StackHighMark       496      16 entries of headroom for a spill in progress
StackSplitHighMark  240      Half the array, less the same headroom
StackLowMark        80       A fill arrives before a steady pop stream empties the stack
==================  =======  ============================================================

10 Unit synthesis estimate
==========================

The unit alone is synthesized for the ASAP7 slow corner at 1,739 ps with
``make -f tools/synth.mk build/synth/units/stack/summary.txt``. The builds
of the two-slot unit are listed below, after the release 1.0 figure.

=========================================  =======  =========  =======
Build                                      Cells    Registers  Slack
=========================================  =======  =========  =======
Release 1.0, one slot, top buffer of 8     4,471    980        19 ps
Two slots, top buffers of 8                8,316    1,950      1 ps
Two slots, top buffers of 4                6,131    1,432      15 ps
Slot picked in the first sum stage,        5,980    1,318      16 ps
fault address read behind the id
Low sum and carry per fill id              5,853    1,270      4 ps
One pop register for both buffers          5,740    1,208      3 ps
Reserved field and slot not stored         5,712    1,208      2 ps
Fault address registered                   5,806    1,248      7 ps
Shared fault address increment, no copy    5,588    1,154      1 ps
of the spill base
=========================================  =======  =========  =======

The two-slot budget of the unit is 4,970 cells, and the last build is 618
cells over it. A top buffer of 8 with its pop register measured 2,511 cells
alone, and one of 4 measured 1,428, so the two buffers of 4 cost about 2,740
cells once the pop register is shared, against 2,511 in release 1.0. The
fault report costs about 600 cells: a build that drove no fault address
measured 5,342 cells against 5,980, before the low sum and carry were kept
(127 cells less) and the output was registered (94 cells more). The rest
grew with the per-slot counts, the spill engine's slot choice and the array
address choice. The latest path of the build before the last runs from ``job_abort_i[1]``
through the array schedule to the address of the RAM macro, and that of the
last build through the used count of slot 0, with 1 ps to spare.

11 Verification
===============

11.1 Proofs
-----------

The proofs in ``formal/stack`` run a configuration of 16 entries (8 words),
top buffers of 4, a high mark of 12, a split mark of 8, a low mark of 12 and
three spill blocks per slot, with ``split_i`` free, so spills and fills of
both slots follow each other within a few cycles. One push of a freely chosen
slot, chosen freely, carries a 1 in bit 0 and every other push a 0. The stack
never looks at the bits of an entry other than its slot, so this stands for
every entry. The harness follows the watched entry through the places of each
slot: its top buffer, the pop register while it holds an entry of the slot,
refill data, the array words inside
its stack that no fill still owes, the RAM outputs during a spill, the pairs
already written, its abstract spill area and its fills in flight, including
the high halves held for the array. The RAM wrapper is replaced by
``fv_ram_sp.sv``, which keeps bit 0 of each entry. The memory takes requests
with free backpressure and answers fills in any order after any delay, and
returns data read at response time. Rules 1 and 2 of the delivery contract
are assumed for clean lines as they are seen at the stack's ports, and lines
with an error or of an aborting slot come at any time. The proofs are listed
below.

==============  ==========================================================  ==========
Proof           Property                                                    Depth
==============  ==========================================================  ==========
multiset.sby    The watched entry is held exactly once, only in places of   Unbounded
                its own slot, from its push to its pop, in none before or
                after, and is popped with its slot
order.sby       The stacks never overlap, no spill write of a slot is       Unbounded
                raised and no spill starts while a fill of that slot is
                outstanding, every fill block lies inside its own slot's
                stack, requests stay inside their slot's spill area, a
                written beat never meets a held half, a dropped beat is
                never written, and the fault address names the faulted
                read
isolation.sby   With the other slot aborting at any time and its reads      Unbounded
                faulting, the watched slot still holds its entry exactly
                once and pops it with its slot, and is never stopped
reach.sby       Cover: a fill of slot 0 lands and slot 1 spills a block     60
                in one run (step 37), the same with the slots swapped
                (step 40), the two stacks meet (step 12), and a fill is
                outstanding while ``split_i`` changes (step 22)
==============  ==========================================================  ==========

The three proofs are by 4-induction, and the cover run shows that their
harness reaches spills and fills of both slots. ``formal_stack_multiset``
ran in about 6 minutes, ``formal_stack_isolation`` in about 10,
``formal_stack_order`` in about 10 seconds and ``formal_stack_reach`` in
about a minute. The harness asserts, and
proves with each, the invariants that make the properties inductive: the top
buffers' pointers, counts and readies, the stacks' occupancy, the progress of
a spill, the address pipeline, for each fill id its slot, block, reserved
words and the quarters written, matched with the memory's open reads and with
the newest fill's ceiling, the dropped fills of the other slot, and the held
halves and room flag, matched with the line being delivered.

The order and capacity rules also run as concurrent assertions in
``sbg_stack`` and ``sbg_stack_top``. ``a_entries_kept_0`` and
``a_entries_kept_1`` check that the entries held by each slot (top buffer,
pop register, refill reads, stack words, spill in progress, spill blocks and
fills in flight) change only by that slot's pushes and pops.

11.2 Testbench
--------------

The testbench ``dv/unit/stack/tb_stack.sv`` runs the full configuration
against a memory model with random latency, out-of-order responses and random
backpressure, and keeps one multiset scoreboard per slot. Reads of an
aborting slot and faulted reads are delivered without room, as the memory
unit does. The release 1.0 cases run first, in slot 0 alone: mixed traffic
with spills and fills, pushes past the high mark while fills are outstanding,
a full spill area, an abort with spill writes waiting, a reset in mid-traffic
and the three full cases below.

================================  =============  ==========================
Case                              ``used_q[0]``  Entries held
================================  =============  ==========================
No spill area                     256 words      517
Spill pair waiting for memory     256 words      519
Fills outstanding                 256 words      517, and 8 per spill block
================================  =============  ==========================

The entries held are those of the stack, the top buffer of 4, the pop
register, a spill pair on the RAM outputs and the spill area. A fill's
reserved words hold no entry until it lands, and its eight entries are
counted in its block until then. The
two-slot cases follow: both slots pushing with a slow memory until the two
stacks meet, ``split_i`` changing ten times a round while fills are
outstanding with a latency of 1 to 600 cycles, each stack spilling down to
its split share, four rounds in which one slot aborts while the other spills,
and faulted fills of slot 1 with the fault address checked, slot 1 stopped
and then aborted while slot 0 runs on.
