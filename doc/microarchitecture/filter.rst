.. ============================================================================
.. filter.rst : reference filter microarchitecture
.. ============================================================================

================
Reference filter
================

1 Design
========

The reference filter (``sbg_filter``) takes one reference per cycle from the
ingest unit (roots and SATB entries) or from the scanner (slots), decodes it
by the rules of the interface specification (section 6.1) and hands it on.
A reference to one of this instance's own regions goes to the mark-bit unit as
a granule index, and a reference owned by another instance goes to the ring
egress with its destination. Nulls, bad references and references at or above
TAMS are dropped. A bad reference is also reported to the job unit with the
value as it was read. In a job that discovers weak and soft references, a
referent tagged by the scanner can instead list its holder in a discovery
list (section 3), and the filter keeps the list counts of each slot.

Every reference carries the job slot it belongs to, on ``ingest_slot_i`` or
``scan_slot_i``, and leaves with it on ``local_slot_o``, ``remote_slot_o`` or
``bad_slot_o``. The two inputs take turns while both wait, and otherwise the
waiting input is served. The decode runs in a four-stage pipeline that never
stalls, followed by an output queue of six granules, both shared by the two
slots. No stage holds more than one 32-bit add,
because a 32-bit add takes about 1.1 ns of the 1.74 ns cycle at the slow
corner. The stages are listed below.

=====  ===================================================================
Stage  Work
=====  ===================================================================
1      Input register with the slot's heap base and mode, null test, the
       four 16-bit chunks of ``ref - heap_va_base``, each without the
       borrow of the chunk below
2      Borrows applied between the chunks, offset, alignment check, the
       slot's heap limit and TAMS picked into the stage 3 registers
3      Test of difference bits 63:40, offset against the heap limit and
       TAMS, each compare split at bit 21
4      Combine the compare halves, classify, decide on a tagged candidate,
       push a kept reference or a list entry into the output queue
=====  ===================================================================

1.1 Slot context
----------------

The context of each slot comes from ``ctx_i[slot]``. The filter picks the
fields it needs by the reference's slot into registers of their own, so no
slot multiplexer sits in front of the 64-bit subtraction or the 41-bit
compares. The table below lists the registers that take a slot's field.

===================  ============  ====================  =====================
Register             Bits          Field                 Picked by
===================  ============  ====================  =====================
``s1_base_q``        64            ``heap_va_base``      input slot
``s1_compressed_q``  1             ``compressed``        input slot
``s2_compressed_q``  1             from stage 1          (carried)
``s3_limit_q``       41            ``heap_limit``        ``s2_slot_q``
``s3_tams_q``        41            ``tams``              ``s2_slot_q``
``u_list.tagged_q``  1             ``discover``          ``scan_slot_i``
``u_list.full_q``    4             ``disc_blocks``       every slot
===================  ============  ====================  =====================

The mask of the upper half in compressed mode is a 2:1 choice of one bit by
the input slot in front of the stage 1 registers. The release 1.0 filter
held a copy of the whole context loaded every cycle. That copy is gone, so the
second slot costs the slot bits of the stages and the queue and the
multiplexers above, and no more context registers than one slot needed.

In compressed mode the reference is masked to its low 32 bits at the input and
the offset is ``ref[31:0] << 3``, so no range error is raised. In 64-bit mode a
borrow out of bit 63, or any of bits 63:40 of the difference set, marks the
reference bad. The borrow out of bit 63 is the high half's own borrow, or the
low borrow into a high half of zero. Stage 2 registers it with bits 63:41 of
the difference, and stage 3 tests them together with offset bit 40, so the
range test never follows a subtraction in one cycle. The owner is offset bits 21:20 and
the granule is offset bits 39:4.

2 Flow control
==============

The output queue holds kept references, as 36-bit granules, and list
entries. The owner is granule bits 17:16, so the head of a reference goes to
the mark-bit unit when they equal ``instance_id_i`` and to the ring egress
otherwise, with ``remote_dst_o`` taken from the same bits. A list entry at the
head goes to the list writer. Nulls, bad references and references above TAMS
leave from stage 4 and never enter the queue, so they can pass references
and entries that wait in it.

A reference is admitted only while the queue has a slot for it and for every
reference already in the stages. A counter of references admitted and not yet
retired (``pending_q``) is kept, and the registered ``room_q`` is set while it
is below six. Both input readys are therefore flops (``room_q`` and the turn
flop ``scan_turn_q``), and ``local_ready_i``, ``remote_ready_i`` and
``list_ready_i`` reach only the queue pointers and the counter. A list entry
takes the queue place of its referent, so admission does not depend on the
tag. The turn passes to the other input when it
is valid and the current input has just been served or is idle. A reference
takes five cycles from acceptance to the head of the queue, so six slots keep
one reference per cycle at full rate with both outputs ready.

The readys are set in the first cycle after reset.

2.1 Load and abort of one slot
------------------------------

``job_load_i[s]`` and ``job_abort_i[s]`` kill the references of slot ``s``
only. Each stage and each queue entry holds a valid bit and a live bit. A
kill clears the live bits of the slot's references where they are, and the
references of the other slot are untouched. A killed reference keeps its
place. It leaves stage 4 without a work event when it is not kept, and at the
head of the queue it is removed in one cycle without an output and without
waiting for either ready. ``pending_q`` counts killed references until they
leave, so it still moves by at most one a cycle for each source. A slot's
references are also withdrawn from the outputs, from the bad report and from
the work events in the cycle of the kill.

While ``job_abort_i[s]`` is high an input that presents a reference of slot
``s`` is ready, and the reference is taken and discarded with no work event.
This ready is the only one that depends on the input's slot.

3 Discovery lists
=================

The scanner presents a tag with each slot it sends (``scan_tag_i``, a
``referent_tag_t``). A valid tag marks the value as the referent of a soft or
weak reference object, and carries the list and the holder's granule. The
tag is taken only on the scanner's turn and only while the slot's context has
``discover`` set, so a job that does not discover ignores it. The tag then
follows the reference through the four stages in ``sbg_filter_list``. The
ports added for discovery are listed below.

====================  ===  ================  ===============================================
Port                  Dir  Type              Meaning
====================  ===  ================  ===============================================
``scan_tag_i``        in   referent_tag_t    Tag of the scanner's value, with ``scan_valid_i``
``list_valid_o``      out  logic             A list entry is at the head of the queue
``list_entry_o``      out  list_entry_t      Slot, list, index and holder granule
``list_ready_i``      in   logic             The list writer takes the entry
``list_count_o``      out  disc_count_t [2]  Entries and overflows of each list, per slot
====================  ===  ================  ===============================================

3.1 Decision
------------

A tagged referent is decoded like any other reference, so a null, a bad
reference or one at or above TAMS leaves stage 4 as before and nothing is
listed. A bad one is still reported on ``bad_valid_o``. Any other tagged
referent is a candidate and is decided in stage 4 from the full flag of its
slot and list. A candidate whose list has room enters the queue as a list
entry with the holder's granule and the list's next index, and its referent
is neither marked nor forwarded. A candidate whose list is full enters the
queue as an ordinary reference, local or remote by its owner, and counts one
overflow. The referent's owner plays no part in listing.

Stage 4 decides one reference per cycle, in acceptance order, so the entries
of one list take consecutive indices. The queue keeps that order and the list
writer receives the entries of each list in index order. Each queue place
holds the entry flag, the list and the 19-bit index beside the granule and
slot.

3.2 Counts
----------

The counts of each slot and list are registers of ``sbg_filter_list``. They
are listed below.

===================  =======  =========================================================
Register             Bits     Contents
===================  =======  =========================================================
``entries_q``        4 x 19   Entries given, which is also the next index
``overflows_q``      4 x 32   Candidates that found the list full, held at 0xFFFFFFFF
``full_q``           4 x 1    Entries equal ``8 * disc_blocks``
===================  =======  =========================================================

``list_count_o`` shows ``entries_q`` and ``overflows_q`` directly. A slot's
load clears its counts, and they change only when stage 4 decides on one of
its candidates, so they are stable once the slot's work count has reached
zero. The entries never exceed ``8 * disc_blocks`` (at most 524,280), which
fits ``list_index_t``.

The full flag is registered. It is worked out again in every cycle, from
``entries_q + 1`` when the slot and list take an entry and from ``entries_q``
otherwise, both compared with the size from ``ctx_i`` on flops. The decision
therefore only selects a flag, and a list size that settles after the load
is still followed. A DISC_SIZE of zero leaves the flag set, so every
candidate overflows.

3.3 Load and abort
------------------

A load or abort kills a slot's entries where they are, like its references.
A killed entry is removed at the head without an output, so the entries of
an aborted job are dropped. An abort leaves the counts alone, and the next
load clears them. A candidate killed before stage 4 is never counted.

4 Work events
=============

The work events are listed below.

==================  ==========================================================
Output              Event
==================  ==========================================================
``work_inc_o[s]``   A reference of slot ``s`` accepted from either input, at
                    most one a cycle
``work_dec_o[s]``   A live null, bad or above-TAMS reference of slot ``s``
                    leaving stage 4, plus a remote reference of slot ``s``
                    taken by the ring egress or a list entry of slot ``s``
                    taken by the list writer, so up to two a cycle
==================  ==========================================================

A local reference leaves without an event, because the mark-bit unit counts
it from then on. A killed reference causes no event, because the slot's
counter is cleared with the kill. A tagged referent stays one work item from
acceptance until it is dropped, leaves as a reference, or its entry is taken,
so the slot's count cannot reach zero while an entry waits for the list
writer. Only one of the remote and list outputs is valid at a time, because
both come from the queue head.

5 Timing and area
=================

The paths fixed in this unit are listed below. Slack is from synthesis at the
slow corner with the synthesis wire estimate. The first row is from
``make synth`` before and after, and the second from ``make synth`` before and
``make -f tools/synth.mk build/synth/units/filter/summary.txt`` after, where
the latest path of the unit follows the change.

=======  ===================  ===================  ========  =========
Unit     Start                Endpoint             Before    After
=======  ===================  ===================  ========  =========
filter   ``s2_borrow_q``      ``s3_wild_q``        -271 ps   -15 ps
filter   ``s2_ref_q``         ``s3_out_low_q``     -15 ps    +55 ps
=======  ===================  ===================  ========  =========

The first fix moved the test of bits 63:40 into stage 3. The instance then
missed the clock by 15 ps in the high subtraction with its borrow in, so the
second fix moved that subtraction into stage 1 and left stage 2 a decrement.
The latest path of the unit now runs through the low subtraction of stage 1
into ``s2_borrow_q``. The ready paths from ``local_ready_i`` and
``remote_ready_i`` to both input readys and to every stage enable are gone.
The release 1.0 unit measured 2,144 cells, of which 817 were registers,
against a budget of 2,500 (``make synth-units``). With two slots
``make -f tools/synth.mk build/synth/units/filter/summary.txt`` gives 2,346
cells, of which 837 are registers, with the clock met by 7 ps, against the
two-slot budget of 2,580. Its latest path runs from the turn flop
``scan_turn_q`` through the input slot choice to ``work_inc_o[0]``. The stage registers carry no reset and no
enable. The three copies of the raw reference in stages 2 to 4 (192 flops)
exist only for ``bad_ref_o``.

The discovery lists add the tag stages (152 flops), the entry flag, list and
index of each queue place (126 flops) and the counts (208 flops). The unit
alone, synthesized by the target above, is listed below against the same
target on the design without them.

=========================  ========  =========  ======  ========================
Design                     Cells     Registers  Gates   Clock (1,739 ps)
=========================  ========  =========  ======  ========================
Without discovery          2,175     837        18      Met by 18 ps
With discovery             3,986     1,323      40      Met by 26 ps
=========================  ========  =========  ======  ========================

``make synth-units`` gave the same figures for the unit. The change costs
1,811 cells against its budget of 2,000. The latest path
now runs from the queue head pointer (``out_head_q``) through the head's
entry flag and owner to ``work_dec_o``. The 32-bit overflow increment and the
19-bit index increment each take one stage, and no 48-bit or 64-bit add or
compare was added.

In the release 1.0 instance, synthesis merged the stage 1 valid
(``s1_valid_q``) with the termination detector's event register for the
filter's increment, because both held the previous cycle's ``work_inc_o``.
With two slots the increment is split by slot, and the merge has not been
checked in a synthesis of the whole instance.

6 Verification
==============

6.1 Proof
---------

``formal/filter/filter.sby`` proves the filter with k-induction (depth 8).
The harness ``fv_filter`` holds its own decode, written from the marking rules
with a plain 64-bit subtraction and 64-bit compares, and checks the
following:

* every reference leaving stage 4 is classified as the decode says with the
  context of its own slot (null, bad, above TAMS, local or remote), with the
  right granule, owner, bad value and slot;
* each stage holds the reference and slot accepted as many cycles earlier,
  with the live bit that the aborts since then leave it, so the stages keep
  order and lose nothing;
* the slot's base, mode, limit and TAMS registers hold the fields of the
  stage's own slot;
* a kept reference chosen by the solver stays in its queue place until it
  reaches the head, and leaves on the output its decode names, with the
  right granule, destination and slot, unless its slot aborts;
* for each slot, accepted equals retired plus its live references in the
  stages and the queue, and the stages and the queue never hold more than
  six, with ``pending_q`` and ``room_q`` in agreement;
* an aborting or loading slot shows no output, no bad report and no work
  decrement;
* the tag of each stage is the one accepted with its reference, and stage 4
  lists a tagged candidate exactly while the harness's own entry count of
  its slot and list is below ``8 * disc_blocks``, with that count as the
  index, and counts an overflow otherwise, only with the list full;
* the entries and overflows on ``list_count_o`` equal the harness's counts,
  which a load clears, and the entries never exceed the room;
* while the slot has not aborted since its load, its entries equal those
  taken by the list writer plus those waiting in the queue, the waiting
  entries of each list hold consecutive indices from the next one to be
  taken, and the list writer receives each index once, in order from 0;
* every list entry on ``list_entry_o`` has an index below the room, a watched
  candidate with room leaves only on the list output with its slot, list,
  index and holder, and no list entry reaches the local or remote output.

The partial results of stages 2 and 3, the queue pointers and the full flags
are checked too, which makes the properties inductive. Both contexts are held
constant, and ``job_load_i``, ``job_abort_i``, the tag and ``list_ready_i``
are free inputs. The harness's overflow count saturates at 0xFFFFFFFF as
the rule says, so the induction covers the saturated count, which no run
from reset reaches. Arbitration fairness is left to the testbench. The same
properties are written as concurrent assertions at the end of ``sbg_filter``
and ``sbg_filter_list``.

6.2 Testbench
-------------

``dv/unit/filter/tb_filter.sv`` drives both inputs with random valid patterns
and random backpressure on both outputs, and compares every retirement with
a model in the testbench. Dropped references and queued references are each
checked in their own order, because a drop can pass a queued reference.
References are drawn at the boundaries that matter: below the base (a
borrow), 2^40 above and below the base, ``limit - 16``, the limit, TAMS plus
and minus 16, a 1 TiB limit, a heap at the top of the host-virtual space,
misaligned offsets, nulls and random values, in both modes. It also checks one reference per cycle at full rate, an abort in
mid-traffic, a reset in mid-traffic with a transfer in the first cycle after
it, and the work count of each slot against its references in flight after
every cycle. These cases run first in slot 0 alone. The boundary heaps are
then loaded in pairs, one in each slot with different bases, limits, TAMS
and modes, and the two inputs draw the slot of each reference at random, so
references of the two slots are interleaved in every stage. Last, each slot
is aborted in mid-traffic while the other slot's references go on being
checked, and the aborted slot must show no output or work event.

The scanner input carries a tag on part of its values in every case. In the
cases above no job discovers, so the tag must be ignored. The model decides
each tagged candidate in the order kept references leave the queue, which is
the order of the filter's decisions, and checks the outcome, the list, index
and holder of each entry and the counts after every drain. The discovery
cases are listed below.

=========================================  ==========================================================
Case                                       Check
=========================================  ==========================================================
Every outcome, both slots and lists        A tagged null, each kind of bad reference, one at and one
                                           above TAMS, then ten candidates of every owner in a list
                                           of 8. The counts must be 8 entries and 2 overflows
Compressed references                      The same with the bad kinds of that mode, 9 candidates
Exact fill                                 16 candidates in a list of 16, then 24 in a list of 24
Zero-size list                             Every candidate overflows
Back to back at the last place             Candidates around the last entry with no other value
                                           between them
List writer backpressure                   With the ready low, six entries wait, the head holds
                                           and the scanner input is not ready, then all 20 leave
                                           in order
Abort and load                             An abort with entries waiting drops them and leaves the
                                           other slot's counts, and the next load clears the counts
Full rate                                  Both slots discover with tags on half of the scanner's
                                           values, and 200 values are taken in 200 cycles
Random                                     Small lists in both slots with random backpressure, so
                                           lists fill and overflow under traffic
=========================================  ==========================================================

Every outcome of a tagged referent must be seen in each slot and list. The
saturation of the overflow count is not reached in simulation.

The commands are listed below.

=================================================================  ===================
Command                                                            Result
=================================================================  ===================
``sby -f formal/filter/filter.sby``                                PASS (8-induction)
Simulator, ``dv/unit/filter/tb.f``, top ``tb_filter``, seeds 1-3   TEST PASSED
Verilator 5.052 ``--binary --timing --assert``, same file list,    TEST PASSED
seeds 1-3
=================================================================  ===================

The proof took 616 s on a machine loaded four to eight times over, of which
229 s were CPU time. Before the discovery lists it took 68 s.
