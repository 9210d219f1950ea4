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
value as it was read.

The two inputs take turns while both wait, and otherwise the waiting input is
served. The decode runs in a four-stage pipeline that never stalls, followed
by an output queue of six granules. No stage holds more than one 32-bit add,
because a 32-bit add takes about 1.1 ns of the 1.74 ns cycle at the slow
corner. The stages are listed below.

=====  ===================================================================
Stage  Work
=====  ===================================================================
1      Input register, null test, both 32-bit halves of
       ``ref - heap_va_base``, the high half without the low borrow
2      Low borrow applied to the high half as a decrement, offset,
       alignment check
3      Test of difference bits 63:40, offset against the heap limit and
       TAMS, each compare split at bit 21
4      Combine the compare halves, classify, push a kept reference into
       the output queue
=====  ===================================================================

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

The output queue holds kept references only, as 36-bit granules. The owner is
granule bits 17:16, so the head goes to the mark-bit unit when they equal
``instance_id_i`` and to the ring egress otherwise, with ``remote_dst_o``
taken from the same bits. Nulls, bad references and references above TAMS
leave from stage 4 and never enter the queue, so they can pass references
that wait in it.

A reference is admitted only while the queue has a slot for it and for every
reference already in the stages. A counter of references admitted and not yet
retired (``pending_q``) is kept, and the registered ``room_q`` is set while it
is below six. Both input readys are therefore flops (``room_q`` and the turn
flop ``scan_turn_q``), and ``local_ready_i`` and ``remote_ready_i`` reach only
the queue pointers and the counter. The turn passes to the other input when it
is valid and the current input has just been served or is idle. A reference
takes five cycles from acceptance to the head of the queue, so six slots keep
one reference per cycle at full rate with both outputs ready.

The readys are set in the first cycle after reset. ``job_load_i`` and
``job_abort_i`` clear every valid bit, the queue and the counter. While
``job_abort_i`` is high both inputs are ready, and references taken are
discarded with no work event. The outputs are also held low during an abort,
so the head of the queue is withdrawn without a transfer.

3 Work events
=============

The work events are listed below.

==============  ==============================================================
Output          Event
==============  ==============================================================
``work_inc_o``  A reference accepted from either input, at most one a cycle
``work_dec_o``  A null, bad or above-TAMS reference leaving stage 4, plus a
                remote reference taken by the ring egress, so up to two a
                cycle
==============  ==============================================================

A local reference leaves without an event, because the mark-bit unit counts
it from then on.

4 Timing and area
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
The unit measures 2,144 cells, of which 817 are registers, against a budget
of 2,500 (``make synth-units``). The stage registers carry no reset and no
enable. The three copies of the raw reference in stages 2 to 4 (192 flops)
exist only for ``bad_ref_o``.

In the instance, synthesis merges the stage 1 valid (``s1_valid_q``) with the
termination detector's event register for the filter's increment, because
both hold the previous cycle's ``work_inc_o``. The filter keeps its flop,
which starts its own pipeline. The copy is the detector's, and it can go only
if the detector takes an increment that is already registered.

5 Verification
==============

5.1 Proof
---------

``formal/filter/filter.sby`` proves the filter with k-induction (depth 8).
The harness ``fv_filter`` holds its own decode, written from the marking rules
with a plain 64-bit subtraction and 64-bit compares, and checks the
following:

* every reference leaving stage 4 is classified as the decode says (null,
  bad, above TAMS, local or remote), with the right granule, owner and bad
  value;
* each stage holds the reference accepted as many cycles earlier, so the
  stages keep order and lose nothing;
* a kept reference chosen by the solver stays in its queue slot until it
  reaches the head, and leaves on the output its decode names, with the
  right granule and destination;
* accepted equals retired plus the references in the stages and the queue,
  this never exceeds six, ``pending_q`` and ``room_q`` agree with it, and the
  queue is never pushed when full.

The partial results of stages 2 and 3 and the queue pointers are checked too,
which makes the properties inductive. The context is held constant and
``job_load_i`` and ``job_abort_i`` are tied low in the proof. Arbitration
fairness is left to the testbench.

5.2 Testbench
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
it, and the work count against the references in flight after every cycle.

The commands are listed below.

================================================================  ============
Command                                                           Result
================================================================  ============
``sby -f formal/filter/filter.sby``                               PASS
Simulator, ``dv/unit/filter/tb.f``, top ``tb_filter``, seed 1     TEST PASSED
Verilator 5.052 ``--binary --timing --assert``, same file list    TEST PASSED
================================================================  ============
