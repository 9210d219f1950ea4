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
The order of entries does not matter to marking, so only the multiset of
entries must be kept. The stack keeps them in stack order all the same, because
depth-first order keeps the stack short.

The storage is a deque in three levels, listed from the top:

* a top buffer of 8 flop slots and a pop register (``sbg_stack_top``), where
  pushes and pops take place;
* a circular deque of ``Cfg.StackEntries`` entries (512) in two single-port
  RAMs of 256 by 64 bits, interleaved by entry parity, so entry ``i`` is word
  ``i >> 1`` of bank ``i & 1``;
* the spill area in memory, a stack of 64-byte blocks of eight entries each.

The top buffer drains into the top of the RAM deque and is refilled from it.
Spills take eight entries from the bottom of the deque, and fills put eight
entries back below the bottom. Spill data moves in pairs straight from the RAM
outputs to the memory unit, so the stack holds no line buffer.

1.1 Ports
---------

The ports are those of ``u_stack`` in ``sbg_top``. The table below lists them
by group.

=====================  ===  ==========================================================
Port                   Dir  Description
=====================  ===  ==========================================================
push_*                 in   Object entries from the mark-bit unit
cont_*                 in   Continuations from the scanner
pop_*                  out  Entries to the scanner, held stable until taken
rd_req_*, rd_rsp_*     out  Fill reads of one 64-byte line (range ``RngSpill``)
rd_room_o              out  Room for a fill line to start delivery, from a flop
wr_req_*               out  Spill writes of one 16-byte pair each (range ``RngSpill``)
spill_o                out  Pulse per spill block, on its last pair accepted
overflow_o             out  Pulse once when a spill is needed and the area is full
=====================  ===  ==========================================================

2 Top buffer
============

The top buffer is a circular buffer of 8 slots with a bottom pointer, a top
pointer and a count. Pushes, refill data and the pop register use its top end,
and drains use its bottom end. The slots have two write ports. In the cycle in
which refill data arrives, it takes both ports and the push inputs are not
ready. Every slot then chooses between two sources rather than four.

``push_ready_o`` is high while one slot is free and ``cont_ready_o`` while two
are free, so both inputs can be taken in one cycle. Both readies are flops,
loaded from the count and refill reservation of the next cycle, so no input of
the stack reaches them in the same cycle. Slots of a refill read in flight are
counted as taken, and both readies are low in the cycle its data lands. The pop register is loaded from the top slot whenever it is empty or
being taken, which keeps ``pop_entry_o`` stable while ``pop_valid_o`` waits for
``pop_ready_i``. It holds the kind, chunk and granule of the entry, and the
reserved field of ``pop_entry_o`` is zero, because no client reads it.

The buffer is kept between its two marks by the RAM deque. The table below
gives them.

===========  =====  ==========================================================
Mark         Value  Action
===========  =====  ==========================================================
Drain        6      Two slots from the bottom are written to the RAM top
Refill       4      Two entries from the RAM top are read onto the buffer top
===========  =====  ==========================================================

A refill is issued only while the buffer holds at most 4 entries, counting the
pop register and reads in flight, so the data always finds two free slots when
it returns one cycle later, with room for two pushes in that cycle.

Drains and refills always move a pair. The deque then holds whole RAM words
(its bottom is a multiple of eight and its count is even), and the buffer's
bottom pointer stays even, so each drain read picks one of four slots. A
drain is taken while ``ram_used`` is below 512. Every term of ``ram_used``
moves in pairs or blocks of eight, so it is always even, and a deque that is
not full has room for a whole pair. The deque therefore fills to exactly
512 entries, with or without a spill or a fill in progress.

The pointers and counts keep only the bits that can change. They are listed
below.

=======================  =====  ==============================================
Register                 Bits   Holds
=======================  =====  ==============================================
``block_bottom_q``       6      Deque bottom in blocks of eight entries
``ram_pairs_q``          9      Deque count in pairs
``used_pairs_q``         9      ``ram_used`` in pairs
``unread_pairs_q``       3      Pairs of a committed spill not yet read
``refill_q``             1      A refill pair is in flight
``bottom_pair_q``        2      Buffer bottom in pairs
``top_pair_q``           2      Buffer top in pairs, low bit from the count
=======================  =====  ==============================================

3 RAM schedule
==============

Each bank serves one access per cycle. Every access moves a pair of entries,
one per bank, at the same word, because consecutive entries sit in different
banks and the deque holds whole words. The table
below gives the order in which the pair of banks is granted.

========  ====================  ==================================================
Priority  Access                Reason
========  ====================  ==================================================
1         Fill write            Beats are taken without backpressure, and their
                                second halves are held for two cycles only
2         Spill read            Frees eight RAM entries once read
3         Refill or drain       Keeps the top buffer between its marks
========  ====================  ==================================================

A stream of one push per cycle needs half of the RAM cycles for drains, and a
spill of eight entries takes four more cycles per eight pushes, so one push per
cycle is sustained while spilling. The same holds for one pop per cycle with
refills and fills. A fill line takes the RAM pair for four cycles in a row,
so refills and drains wait that long. Two pushes in every cycle are taken into the buffer until it
fills, and then at the RAM's rate.

4 Spill
=======

A spill starts when the RAM entries, fill reservations and spill entries not yet
read (``ram_used``) reach ``Cfg.StackHighMark``, the deque holds at least eight
entries, no spill is in progress and no fill is outstanding. ``ram_used`` is a
register of its own, updated with the deque, so the watermark compares start at
a flop. The bottom pointer moves up by eight at once. The eight entries stay
counted in ``ram_used`` until read, so a drain cannot overwrite them.

The block is written at ``spill_base + 64 * blocks`` as four writes of one
pair. Each pair is read from both banks and held on the RAM outputs, and it is
sent as a 32-byte beat write with the pair in both halves of the beat and a
16-byte strobe on its own half. No bank is read while a pair waits for the
memory unit, so refills pause for the few cycles of a spill. Drains write the
banks and go on. ``blocks`` counts up and ``spill_o`` pulses when the memory
unit takes the last pair.

A spill is never started while a fill is outstanding, including a fill request
not yet taken. AXI does not order a write behind a read of the same line, so a
spill into the block being filled could lose or repeat its entries. A fill is
not issued while a spill is in progress either, so the two strictly alternate.

When a spill is needed and ``blocks`` equals ``ctx_i.spill_blocks``,
``overflow_o`` pulses once for the job, which then aborts with SPILL_FULL.
Nothing is dropped. The deque fills to 512 entries, the top buffer and the
pop register fill, and then pushes wait.

A spill whose pair waits for the memory unit holds that pair on the RAM
outputs, outside ``ram_used``. Drains go on into the two freed entries, so
the stack then holds 514 entries besides the top buffer and the pop
register.

5 Fill
======

A fill is issued when the level (deque entries, fill reservations, top buffer,
pop register and refill reads in flight) is at most ``Cfg.StackLowMark``, the
spill area holds a block, fewer than four fills are outstanding, and the deque
has eight free entries. ``blocks`` counts down at once, and the fill reads the
new block ``blocks``.

Spills and fills share one address register, which always holds
``spill_base + 64 * blocks``. The sum is split over two registers (bits 21:6,
then the carry into bits 47:22), so a request waits two cycles after ``blocks``
moves. ``blocks`` is held while a request is raised, because a fill waits for
the previous fill request to be taken and a spill waits for every fill. Its
eight entries are reserved in ``ram_used`` below the reservations already
made, so fills land below the bottom in issue order. A fill's group is
therefore found from its distance to the oldest fill (``bottom - 8 * (rank +
1)``), and no base is stored per fill. The reservation is eight times the
number of fills outstanding.

The read carries the fill slot (0 to 3) as its id, so the lines of different
fills may be delivered in any order. The beats arrive under the read
delivery contract (Memory request unit, section 2). By its rule 1 a line
starts only in a cycle in which ``rd_room_o`` is high, and its two beats are
presented in the two cycles after the start, with no ready. By its rule 2 a
line starts no earlier than the cycle of the previous line's last beat. Every half beat (two entries) is written to the RAM pair at
``base + 4 * beat + 2 * half``. The low half of a beat is written from the
response bus in the cycle it arrives. The high half goes down a delay line of
two 128-bit stages, with its slot and beat number, and is written two cycles
later. A line is therefore written in four cycles in a row, in the order
below.

=====  ===============  =========================
Cycle  Response bus     RAM pair write
=====  ===============  =========================
0      Beat 0           Beat 0, entries 0 and 1
1      Beat 1           Beat 1, entries 4 and 5
2      None             Beat 0, entries 2 and 3
3      None             Beat 1, entries 6 and 7
=====  ===============  =========================

``rd_room_o`` is a flop that is low in the cycle after every beat and from
the cycle after a clear starts. It meets rule 3 of the contract with the
two-stage delay line as the only line storage. The table below follows a
line that starts in cycle 0 and the earliest next line.

=====  ===========  ===============  =================================
Cycle  Room         Response bus     Next line
=====  ===========  ===============  =================================
0      High         None             First line starts
1      Any          Beat 0           Barred by rule 2
2      Low          Beat 1           Barred by room
3      Low          None             Barred by room
4      High         None             Earliest start
5      High         Next beat 0      Held halves written in 3 and 4
=====  ===========  ===============  =================================

A start in cycle 3 would present its first beat in cycle 4, on top of the
held half of beat 1, so room must stay low through cycle 3. Room can still be
high in cycle 1, because the flop has not yet seen the first beat, and rule 2
keeps a line from starting there. The rule relies on every fill being a
64-byte read of two beats. The data stages load every cycle, without an
enable or a reset, and two reset valid bits mark them.

The bottom pointer moves down over the oldest fill once its four half beats
are written, and the entries join the deque. A fill's block keeps the order
in which the spill read its entries, so the stack order survives a spill and
fill.

6 Sizes and marks
=================

The sizes and marks are listed below with their reasons.

==================  =======  ============================================================
Item                Value    Reason
==================  =======  ============================================================
Deque               512      Fixed by the requirements (two 256 by 64 macros)
Top buffer          8        Two pushes and a pop per cycle with pair transfers
Fills outstanding   4        32 entries per round trip, 0.13 to 0.25 entries per cycle
StackHighMark       496      16 entries of headroom for a spill in progress
StackLowMark        80       See below
==================  =======  ============================================================

A fill returns 130 to 250 cycles after it is issued. The scanner holds at most
``Cfg.ScanHeaderReads`` (13) header reads, and each takes about 130 cycles
before its id is free again, so it pops at most 13 entries at once and then
about one entry per 10 cycles. The figures below take a faster scanner, with
24 entries at once and then one per 5.5 cycles (0.18 per cycle), to keep a
margin. In 250 cycles that is
24 + 45 = 69 entries, so a low mark of 80 lets the first fill arrive before a
steady pop stream empties the stack. Further fills are issued as the level keeps
falling, and each adds its eight reserved entries to the level, so the number of
fills in flight follows the pop rate. Four fills carry 0.13 entries per cycle at
the longest round trip, twice the target rate of 0.06 objects per cycle. At the
scanner's full rate and the longest round trip they fall short, and a stack
that has drained to the spill area empties slowly while the scanner waits.

6.1 Unit synthesis estimate
---------------------------

The unit alone is synthesized for the ASAP7 slow corner at 1,739 ps with
``make -f tools/synth.mk build/synth/units/stack/summary.txt``. The builds
are listed below.

===========================  =======  =========  =======
Build                        Cells    Registers  Slack
===========================  =======  =========  =======
First version                6,564    1,360      33 ps
Pairs from the RAM outputs   4,192    756        39 ps
Registered input readies     4,324    759        48 ps
Two-beat fill queue          6,694    1,286      1 ps
Fill halves in a delay line  5,255    1,027      11 ps
Pair drains and refills      4,620    1,022      4 ps
Derived bases and counts     4,490    982        1 ps
Drain test on a full deque   4,490    982        1 ps
Counts in pairs and blocks   4,471    980        19 ps
===========================  =======  =========  =======

Most of the first saving comes from the spill line buffer (512 flops), the
second spill address (113 flops) and the two-port top buffer. The readies
were first loaded from the exact next count, which put the scanner's pop
ready, the RAM schedule and the spill room test (a 16-bit compare with
``ctx_i.spill_blocks``) in front of them and cost 519 cells. They now take a
bound on the count that leaves out pops and drains, and the room test is a
flop loaded every cycle, which is current whenever the address has settled.
The synthesis trades any spare time for area, so the slack stays small in the
estimate. The latest path runs from ``job_abort_i`` into ``used_pairs_q``.
In the synthesis of the whole instance (``make synth``) no register bit of
the last build is removed as a constant or unread, or merged with another. The budget of
the unit is 4,500 cells.

The two-beat fill queue held whole beats (518 flops) and selected a half
from the queue head. Only the high halves wait now (256 data flops in stages
that load every cycle), and the low half goes from the response bus to the
RAM. Pair drains and refills remove the buffer's 8-to-1 drain reads and the
bank swap of refill and drain data. The fill bases, the reservation count
and the spill read index are now derived from the bottom pointer and the
fill and spill counts rather than held in registers.

The paths removed or fixed are listed below, with the slack of the unit
synthesis before and after.

=====================================  ==============================  ======  ===================
Start                                  End                             Before  After
=====================================  ==============================  ======  ===================
``job_abort_i``, ``job_load_i``        ``push_ready_o``,               n/a     Gone, the readies
                                       ``cont_ready_o``                        are flops
``ctx_i.spill_blocks``                 ``ram_count_q`` through the     7 ps    48 ps
                                       spill start
=====================================  ==============================  ======  ===================

7 Job load and abort
====================

``job_load_i`` clears every pointer, count and request, and so does
``job_abort_i`` for as long as it is high. Entries pushed during an abort are
dropped, and the push readies are high from the cycle after the clear.
``rd_room_o`` is low from the cycle after the clear starts through the first
cycle after it ends, beats that arrive during the clear are dropped, and the held
halves are marked empty. ``pop_valid_o`` is low, and no request is raised. A spill write that was waiting for the memory
unit is withdrawn when the abort starts, since the memory unit takes no new
work at abort.

8 Verification
==============

The proofs in ``formal/stack`` run a configuration of 16 entries
with a high mark of 8, a low mark of 12 and three spill blocks, so a fill can
follow a spill within a few cycles. One push, chosen freely, carries a 1 in bit
0 and every other push a 0. The stack never looks at the bits of an entry, so
this stands for every entry. The harness follows the watched entry through the
top buffer, the pop register, refill data, the RAM deque, the RAM outputs
during a spill, the pairs already written, an abstract spill memory and fills
in flight, including the high halves held for the RAM. The RAM wrapper is
replaced by ``fv_ram_sp.sv``, which keeps bit 0 of each entry. The memory
takes requests with free backpressure and answers fills in any order after
any delay, and returns data read at response time. Its beats, ids and beat
numbers are free inputs. Rules 1 and 2 of the delivery contract are assumed
as they are seen at the stack's ports: a first beat follows a cycle in which
``rd_room_o`` was high, the second beat of the same id follows in the next
cycle, a second beat only follows a first, and no first beat follows a first
beat. The stack's own side of the contract (rule 3) is proved as the property
that no beat meets a held half. The proofs are listed below.

============  ==========================================================  ==========
Proof         Property                                                    Depth
============  ==========================================================  ==========
multiset.sby  The watched entry is held in exactly one place from its     Unbounded
              push to its pop and in none before or after
order.sby     No spill write is raised and no spill starts while a fill   Unbounded
              is outstanding, ``ram_used`` stays within the deque and is
              even, a drain is held back for capacity only by a full
              deque, no fill beat meets a held half, the top buffer
              never overflows, requests stay inside the spill area, and
              a fill id is never reused while outstanding
reach.sby     Cover: a spill block is written and a fill of it later      40
              completes (step 29), the last pair drains into the deque
              with a spill in progress (step 17) and without one
              (step 22), and the deque holds all 16 entries (step 23)
============  ==========================================================  ==========

The two proofs are by 4-induction, and the cover run shows that their
harness reaches a spill and a fill. The harness asserts, and proves with each,
the invariants that make the properties inductive: the top buffer's pointers,
count and readies, the deque occupancy with its block-aligned bottom and even
count, the spill room flag, the progress of a spill, for each fill in flight
its slot, block and the quarters written, matched with the memory's open reads,
and the held halves and room flag, matched with the line being delivered.
``formal_stack_multiset`` runs in about 30 seconds,
``formal_stack_order`` in about 3 seconds and ``formal_stack_reach`` in about
15 seconds. The proofs leave out job load,
abort and faults.

The order and capacity rules also run as concurrent assertions in
``sbg_stack`` and ``sbg_stack_top``. The delivery rules 1 and 2 are checked
at the stack's ports in every simulation (``a_fill_start_with_room``,
``a_fill_first_beat_alone``, ``a_fill_second_beat_next`` and
``a_fill_second_beat_after_first``). The memory unit suppresses beats during
a load or an abort, so ``a_fill_second_beat_next`` is disabled by a clear.
``a_entries_kept`` checks that the entries held (top buffer, pop register,
refill reads, deque, fill reservations, spill in progress and spill blocks)
change only by pushes and pops.

The testbench ``dv/unit/stack/tb_stack.sv`` runs the full configuration
against a memory model with random latency (130 to 500 cycles), out-of-order
responses and random backpressure, and keeps a multiset scoreboard. It covers
mixed traffic with spills and fills, pushes past the high mark while fills are
outstanding, a full spill area, an abort with spill writes waiting, and a reset
in mid-traffic.

Three further cases push at full rate without pops until the pushes have
stopped for 200 cycles, check the deque and the entries held, and then pop
every entry back against the scoreboard. The table below gives the figures
that each case requires and that ``make test ONLY=unit_stack`` measured. The
entries held on chip are those of the deque (less fill reservations), the
top buffer, the pop register and a spill pair on the RAM outputs.

================================  ============  =================
Case                              ``ram_used``  Held on chip
================================  ============  =================
No spill area                     512           521
Spill pair waiting for memory     512           523
Fills outstanding                 512           521 less reserved
================================  ============  =================
