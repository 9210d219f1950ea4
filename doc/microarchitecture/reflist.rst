.. ============================================================================
.. reflist.rst : reference list writer microarchitecture
.. ============================================================================

======================
Reference list writer
======================

1 Design
========

The reference list writer (``sbg_reflist``) writes the discovery lists and
the header block of a discovering job (interface specification, sections 5.9
and 6.5). The filter hands it one entry per listed reference object, with the
entry's slot, list, index and the holder's granule. The writer turns the
granule into the holder's host-virtual address, collects four entries of a
list into a 32-byte beat, and writes each full beat to the memory unit as one
write. At the slot's DONE flush it writes the partial beats and then the
header block, and only then raises ``flush_done_o`` for the slot.

The writer holds one beat buffer per slot and list, four in all. Entries of
one list arrive with consecutive indices, so a beat fills from its first word
to its last, and the buffer of a list never holds entries of two beats. The
two slots share the address pipeline and the write port, and nothing else.

1.1 Ports
---------

The ports are listed below. ``NumSlots`` is 2.

====================  ===  =====================  ===================================================
Port                  Dir  Type                   Function
====================  ===  =====================  ===================================================
``ctx_i``             in   ``job_ctx_t [2]``      Heap host-virtual base, ``discover``, discovery
                                                  area base and size, job tag of each slot
``job_load_i``        in   ``[2]``                Load pulse, clears the slot
``job_abort_i``       in   ``[2]``                Abort level, clears the slot while high
``flush_i``           in   ``[2]``                DONE flush pulse of the job unit (``job_flush``)
``flush_done_o``      out  ``[2]``                Flush done level, from a flop
``entry_valid_i``     in                          Entry from the filter
``entry_i``           in   ``list_entry_t``       Slot, list, index, holder granule
``entry_ready_o``     out                         Entry taken (section 2)
``count_i``           in   ``disc_count_t [2]``   Entries and overflows of each list, from the filter
``wr_req_valid_o``    out                         Write request to the memory unit (client ``WrList``)
``wr_req_o``          out  ``wr_req_t``           Slot, ``RngDisc``, address, size, data, strobes
``wr_req_ready_i``    in                          Write handshake of the memory unit
====================  ===  =====================  ===================================================

2 Entry path
============

An entry passes the stages below, one entry per cycle, with no stall.

=========  ==================================================================
Stage      Work
=========  ==================================================================
S0         Context select. The entry's slot picks its heap host-virtual base,
           discovery area base (bits 47:5) and list size into flops.
S1         Low 32 bits of the holder address (base plus 16 times the granule)
           with its carry, and the beat's offset in the area in 32-byte beats
           (2 + 2 * ``disc_blocks`` for the weak list + index / 4)
S2         High 32 bits of the holder address, and the low 24 bits of the beat
           address (area base bits 28:5 plus the offset) with their carry
Buffer     The holder address is written into its word of the list's buffer,
           and the carry is added into bits 47:29 of the beat address
=========  ==================================================================

``entry_ready_o`` selects one flop by the entry's slot and list
(``busy_q``), so no path runs from the memory unit or the stages to it. A
list is busy from the cycle in which the last entry of a beat (index bits
1:0 equal to 3) is taken until its full beat has been handed to the memory
unit. A busy list therefore never has an entry of its next beat in the
stages, and its buffer stays still while its write waits. An entry of a busy
list waits, and entries of the other three lists are taken. The first entry
of a list's next beat waits for the three stages of the beat's last entry as
well as for the memory unit's handshake. Where the filter keeps its entries
in one queue, a waiting entry also holds back the entries behind it there,
for as long as the memory unit takes to accept the beat. An entry of a slot
that is loading or aborting is taken and dropped.

3 Beat buffers
==============

Each of the four buffers holds the fields below. The data and the address
are data flops with no reset, and the flags are reset.

=========  =====  ============================================================
Field      Bits   Meaning
=========  =====  ============================================================
data       256    Four 64-bit holder addresses, word ``i`` at bytes 8i to 8i+7
address    43     Beat address, bits 47:5
fill       4      Words written, which are also the write's 8-byte strobes
pending    1      The beat is due for writing
busy       1      The list takes no entry (section 2)
=========  =====  ============================================================

A beat becomes pending when its last word is written, and then it has full
strobes. At the flush it becomes pending with the words it holds. A buffer is
emptied in the cycle its write is handed to the memory unit.

4 Write port
============

The four buffers and the two slots' header blocks request the write port,
and a round-robin arbiter picks one. The pick is held in a one-hot flop
(``present_q``) until the memory unit's handshake, and the request is read
from the buffer it names. A new pick can be made in the cycle of the
handshake, so writes can follow each other at the rate of the memory unit.
The writes are listed below.

================  ======  ==================================  ===============================
Write             Size    Address                             Strobes
================  ======  ==================================  ===============================
Full beat         32 B    List base + 8 * index, bits 4:0     All 32 bytes
                          clear
Partial beat      32 B    As for a full beat                  The 8 bytes of each word held
Header block      64 B    ``disc_base``                       All 64 bytes
================  ======  ==================================  ===============================

The soft list starts at ``disc_base + 64`` and the weak list at
``disc_base + 64 + 64 * disc_blocks``. Every write carries range class
``RngDisc`` and its slot, so the memory unit's range guard checks it against
the slot's discovery area.

The header block is built from ``count_i`` of the written slot and the job
tag. Words 0 and 1 are the soft and weak entry counts, words 2 and 3 the soft
and weak overflow counts zero-extended from 32 bits, word 4 holds the tag in
bits 7:0, and every other byte is zero. The filter's counts do not change
after DONE, so the header is not copied into flops. It is driven by a
select on the slot while the write waits.

5 Flush, abort and load
=======================

``flush_i[s]`` of a discovering job sets the slot's flushing flag. An entry
taken just before DONE can still be in the stages, so the slot's partial
beats close only once S0 to S2 hold no entry of the slot. A full beat that
was already pending is written as it stands. Once every buffer of the slot
is empty the header block is requested, and in the cycle after its
handshake ``flush_done_o[s]`` rises. The memory unit counts a write as the
slot's from its handshake until its response, so the job unit's drain
condition waits for the header's response. For a job that does not discover,
``flush_done_o[s]`` rises in the cycle after ``flush_i[s]`` and nothing is
written. ``flush_done_o[s]`` stays high until the slot's next load.

``job_abort_i[s]`` and ``job_load_i[s]`` clear slot s only. Its entries in
the stages are dropped, its buffers are emptied, its busy flags, flushing
flag and header request are cleared, and a write of the slot that waits for
the handshake is withdrawn. The memory unit takes a request of an aborting
slot and drops it, and it sends a line write's upper beat with no strobes
when the client has withdrawn it, so withdrawing is safe in every state of
the handshake. Writes already taken by the memory unit drain there. No
header block is written for an aborted job. A load also clears
``flush_done_o[s]``.

6 Timing and area
=================

The figures below come from
``make -f tools/synth.mk build/synth/units/reflist/summary.txt`` at the slow
corner with the synthesis wire estimate and clock gating.

=========================  =============
Figure                     Value
=========================  =============
Cells                      4,107
Registers                  1,670
Clock gates                106
Slack at 1,739 ps          +22 ps
Budget                     5,500 cells
=========================  =============

The four buffers hold 1,024 data flops and 172 address flops, and the stages
about 400 flops. Every 64-bit and 48-bit add is split over two stages as in
section 2. The latest path of the unit runs from the slot bit of ``entry_i``
through the busy select to ``entry_ready_o``. In the instance that input
comes from a flop of the filter. Synthesis finds the top bit of
``s1_offset_q`` constant, because the offset of a beat in the area never
reaches 2^18.

7 Verification
==============

The proofs in ``formal/reflist`` run the unit with both slots and a
symbolic watched entry (slot, list and index), all chosen freely and fixed
for the run. Each list starts at a free beat-aligned index below its size,
which stands for the entries written before it, and hands out consecutive
indices below ``8 * disc_blocks``. Flushes, aborts, the write handshake and
the holders are free, a slot flushes or aborts at most once, and no entry
of a slot comes after its flush. The proofs compare addresses in beats,
using the area layout of the interface specification, section 5.9. The list
sizes are kept below 16 blocks, and in the bounded proofs the bases are fixed
at values that make both halves of each add carry (``FIXED_BASES`` in the
harness). Each property is also written as a concurrent assertion at the end
of the module.

The proofs are listed below. The depth of a bounded proof is counted in
cycles from reset.

==========  ====================================================  ================
Task        Property                                              Depth
==========  ====================================================  ================
datapath    In S2 the holder address equals the heap base plus    Unbounded
            16 times the granule, and the beat address equals     (induction, 5)
            the area layout for the entry's slot, list and
            index, with free bases and list sizes
once        A write that strobes the watched entry comes only     12 cycles
            after the entry was taken, carries the holder's
            address with full strobes on that word, and comes
            once and before the slot's flush done
area        Every beat write is a beat of one of its slot's       14 cycles
            lists that lies inside the list, the header block
            is at the area base, and no write of an aborted
            slot is offered
header      The header block is written only at the flush of a    24 cycles
            discovering slot that did not abort, with the
            counts and the tag, and flush done follows only
            such a flush
cover       The watched entry in a full beat (step 9) and in a    Cover, 12
            partial beat (step 7), both slots' headers (step
            6), a flush done with the watched entry written
            beside an aborted slot (step 11), and an abort
            while the watched entry's full beat waits (step 8)
==========  ====================================================  ================

The datapath proof checks the stages against a shadow of the entries taken,
so the arithmetic holds for every base, size and index. It holds from any
state, so the once and area proofs take it as an assumption, which keeps the
solver off the adders there. The bounded proofs reach the first flush done
of a slot with entries at step 11, but not a second beat of one list, which
needs about 15 cycles. That case and longer sequences are left to the
testbench.

The testbench ``dv/unit/reflist/tb_reflist.sv`` runs the full unit with a
filter model that holds each entry until it is taken and a memory model with
random handshake delay that keeps every written byte. At each flush done it
checks every entry against the holder's address, the header block against
the counts and tag, and that no other byte of the area was written. It also
checks that a waiting request does not change, that no write of an aborting
slot is taken, and that every write lies in its slot's area. The cases below
run in order.

* Both slots discover, with partial and exactly filled beats, an area that
  crosses a 2^29 boundary and a heap base that carries out of its low half.
* A zero-size list in one slot and a job that does not discover in the
  other, whose flush done must follow the flush in one cycle.
* Heavy write backpressure, with an area that ends at 2^48 and a heap at the
  top of the 64-bit space.
* An abort of slot 1 while its full weak beat waits for the memory unit,
  with slot 0 running to its flush, then a new job in slot 1.
* Six rounds of random jobs in both slots, with list sizes from 0 to 12
  blocks and random aborts.
