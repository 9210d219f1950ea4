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

The two inputs are served round-robin (``sbg_rr_arb``). The decode runs in a
four-stage pipeline, because the 64-bit subtraction and the 41-bit compares do
not fit one 1.74 ns cycle. The stages are listed below.

=====  ===================================================================
Stage  Work
=====  ===================================================================
1      Input register, null test, low 32 bits of ``ref - heap_va_base``
2      High 32 bits with the borrow, offset, range and alignment checks
3      Offset against the heap limit and TAMS, each split at bit 21
4      Combine the compare halves, classify, select the owner, hand off
=====  ===================================================================

In compressed mode the reference is masked to its low 32 bits at the input and
the offset is ``ref[31:0] << 3``, so stage 2 raises no range error. In 64-bit
mode a borrow out of bit 63, or any of bits 63:40 of the difference set, marks
the reference bad before the limit compare. The owner is offset bits 21:20 and
the granule is offset bits 39:4.

2 Flow control
==============

Every stage has its own valid bit and moves when the stage after it is empty
or moving. Stage 4 moves when its reference is dropped, or when the output it
needs is ready, so one blocked output stalls the pipeline but a bubble never
holds it. At full rate with both outputs ready the filter accepts one
reference every cycle.

The ready outputs depend combinationally on ``local_ready_i`` and
``remote_ready_i`` through the four-stage stall chain and the arbiter.

``job_load_i`` and ``job_abort_i`` clear every valid bit. While
``job_abort_i`` is high both inputs are ready, and references taken are
discarded with no work event. The outputs are also held low during an abort,
so a reference waiting in stage 4 is withdrawn without a transfer.

3 Work events
=============

The work events are listed below. At most one of each occurs in a cycle.

==============  ==============================================================
Output          Event
==============  ==============================================================
``work_inc_o``  A reference accepted from either input
``work_dec_o``  A null, bad or above-TAMS reference leaving stage 4, or a
                remote reference taken by the ring egress
==============  ==============================================================

A local reference leaves without an event, because the mark-bit unit counts
it from then on.

4 Verification
==============

4.1 Proof
---------

``formal/filter/filter.sby`` proves the filter with k-induction (depth 8) in
about a minute. The harness ``fv_filter`` holds its own decode, written from
the marking rules with a plain 64-bit subtraction and 64-bit compares, and
checks the following:

* every reference leaving stage 4 is classified as the decode says (null,
  bad, above TAMS, local or remote), with the right granule, owner and bad
  value;
* a reference chosen by the solver at any acceptance is still in flight at
  the position its age gives, so references leave in order, once each;
* accepted equals retired plus the references held in the stages, at most
  four are held, and each cycle has at most one increment and one decrement.

The partial results of stages 2 and 3 are checked against the same decode,
which makes the properties inductive. The context is held constant and
``job_load_i`` and ``job_abort_i`` are tied low in the proof. Arbitration
fairness is left to the testbench.

4.2 Testbench
-------------

``dv/unit/filter/tb_filter.sv`` drives both inputs with random valid patterns
and random backpressure on both outputs, and compares every retirement with
a model in the testbench. References are drawn at the boundaries that matter:
below the base (a borrow), 2^40 above and below the base, ``limit - 16``, the
limit, TAMS plus and minus 16, a 1 TiB limit, a heap at the top of the
host-virtual space, misaligned offsets, nulls and random values, in both
modes. It also checks one reference per cycle at full rate, an abort in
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
