.. ============================================================================
.. ring.rst : forward ring port microarchitecture
.. ============================================================================

=================
Forward ring port
=================

1 Design
========

The forward ring port (``sbg_ring``) joins an instance to its two neighbours.
It receives one 72-bit message per cycle from the previous instance and sends
one per cycle to the next, over credited links (section 7 of the interface
specification). A received message is handed to one of three places: a REF for
this instance goes to the mark-bit unit, a REF for another instance is passed
on, and every control message (START, TOKEN, DONE, ABORT) goes to the
termination detector. The port sends three kinds of traffic, in this order of
priority: messages passing through, control messages from the termination
detector, and REFs from its own egress queue.

The receiver side is a separate module (``sbg_ring_ingress``) holding the
buffer and the credit return. The rest sits in ``sbg_ring``.

1.1 Ports
---------

The ports are those of ``u_ring`` in ``sbg_top``. The table below lists them
by group.

=====================  ===  ===========================================================
Port                   Dir  Description
=====================  ===  ===========================================================
ring_in_*              in   Link from the previous instance (credit and link-up out)
ring_out_*             out  Link to the next instance (credit and link-up in)
ref_*                  in   Remote REFs from the filter, to the egress queue
local_*                out  REFs for this instance, from the buffer head to the mark-bit unit
ctl_out_*              in   Control messages from the termination detector, registered ready
ctl_in_*               out  Every received control message, one-cycle pulse
ref_sent_o             out  Pulse when a REF enters the egress queue
ref_recv_o             out  Pulse when a REF is delivered to the mark-bit unit
egress_empty_o         out  No own REF queued
egress_quiet_o         out  No control message waiting, and all egress credits back or
                            the egress link down
work_inc_o             out  One work item per delivered REF
=====================  ===  ===========================================================

2 Link
======

Every flop that drives a link output (valid, message, credit, link-up and
sender-up) is reset by ``rst_link_ni``, which is asserted two cycles after the
instance reset. The logic behind those flops is already in reset by then, so
the last message ends cleanly and a neighbour never samples a half-cleared
message. Every other flop is reset by ``rst_ni``.

The receiver raises ``ring_in_link_up_o`` one cycle after both it and the
sender (``ring_in_up_i``) are up, and drops it as soon as either goes down.
While link-up is low the buffer is cleared and every slot counts as owed. When
link-up rises the owed credits go back one pulse per cycle, so the sender gets
the full depth of 8 back after any reset of either side, including a reset of
the sender alone. A freed slot adds one owed credit. The sender counts credit
pulses only while the link is up and clears its count while it is down.

The link arrives from the sender's output flop, so a message is written into
the buffer in the cycle it arrives, without an input register. The credit
loop is five cycles long, as listed below, so a buffer of 8 slots
(``Cfg.RingDepth``) keeps a link busy every cycle.

======  ============================================================
Cycle   Step
======  ============================================================
0       Send decision, credit taken
1       Message in the sender's output flop, written into the buffer
2       Message at the buffer head, popped
3       Credit in the receiver's credit flop
4       Credit counted by the sender
======  ============================================================

3 Ingress
=========

The head of the buffer is decoded and leaves it in the cycle its destination
takes it. The table below gives what happens to each message.

=============================  ===========================================================
Head                           Action
=============================  ===========================================================
REF for this instance          Offered to the mark-bit unit, or dropped when its tag is not
                               the job's, no job is active or the job is aborting
REF for another instance       Sent on when the egress holds a credit, dropped when the
                               egress link is down or the job is aborting
START, TOKEN, DONE, ABORT      Handed to the termination detector, which always takes it
=============================  ===========================================================

REFs for this instance never wait on the egress link, and control messages
never wait at all, so the ring cannot deadlock through the ingress. A REF for
this instance is offered straight from the buffer head. The mark-bit unit
takes it into its own input register, whose ready is a flop, and never waits
on the ring. A REF waiting at the head is lost when the ingress link goes
down and clears the buffer, which happens only when a neighbour is reset and
the job is aborted anyway.

A REF that faces a down egress link is dropped because the job is already
lost once a neighbour is in reset, and a waiting REF would hold the upstream
sender's credits. That sender could then never finish its abort, because the
abort waits for all egress credits.

4 Egress
========

One message leaves per cycle. The priority order is listed below.

========  ======================  =========================================
Priority  Source                  Needs
========  ======================  =========================================
1         Pass-through REF        One credit
2         Control message         Two credits, no pass-through waiting
3         Own REF queue           Two credits, ``ref_go_i``, no abort
========  ======================  =========================================

Own traffic needs two credits so that the ring always keeps a free slot for
traffic already on it. Messages on the ring are removed only at their
destination, and a ring can deadlock only when every buffer is full. Each
injection leaves at least one free slot in the next buffer, so every buffer
can never be full at once.

The own REF queue holds ``Cfg.EgressDepth`` (4) entries of destination and
granule. A REF counts as sent (``ref_sent_o``) when it enters this queue, so
the token always sees it. The message is built on the way out with this
instance as source and ``ctx_i.tag`` as tag.

A control message is sent straight from the termination detector's output
register, which holds it until ``ctl_out_ready_o``. The ready comes from a
flop (``ctl_taken_q``) that is high in the cycle after the message was sent or
dropped, so the credit count and the ingress head do not reach the detector.
The detector loads its next message one cycle after the send. A control
message takes two cycles per transfer this way, which is far above the rate
at which the detector sends them.

A control message waits while the egress link is down, except during an
abort, when it is dropped. A START sent right after reset would otherwise be
lost before the links come up, and an aborting instance would otherwise wait
on a neighbour held in reset. ``egress_quiet_o`` stays low while a control
message waits to be sent, so an abort does not end with its own ABORT still
in the detector's output register.

5 Job load and abort
====================

While ``job_abort_i`` is high, the egress queue is held empty,
``ref_ready_o`` is held high so the filter drains, and REFs for this instance
are dropped. The filter may also withdraw a REF that was waiting for
``ref_ready_o`` when the abort starts, so the handshake assertion on
``ref_*`` accepts a dropped or changed REF once ``job_abort_i`` is high.
REFs passing through are dropped as well, so the ingress keeps moving and the
upstream sender gets its credits back. A passing REF that waited for a credit
would otherwise take each credit as it came back one at a time from a
neighbour that is still marking, and the ABORT, which needs two credits, would
wait behind the whole REF stream.
``egress_quiet_o`` tells the job unit when no control message waits and
every egress credit is back or the link is down. The port has no job state of
its own, so a job load needs no action.

6 Timing and area
=================

The figures below come from
``make -f tools/synth.mk build/synth/units/ring/summary.txt`` at the slow
corner with the synthesis wire estimate. The first column is the port before
the changes listed in this section and the second the port now.

=========  ===========  ===========
Figure     Before       Now
=========  ===========  ===========
Cells      5,443        3,112
Registers  1,514        831
Slack      +2 ps        +155 ps
=========  ===========  ===========

Three registers of 72 bits were removed, each of which held a message that
another flop already holds. The input register of the receiver sat behind
the sender's output flop, the local queue behind the buffer head and in
front of the mark-bit unit's own input register, and the control register
behind the termination detector's output register. The message output flop
also loads every cycle without an enable. The flops that remain are listed
below.

==========================  =====  ==================================================
Array                       Bits   Holds
==========================  =====  ==================================================
Ingress buffer              576    8 messages of 72 bits
Own REF queue               152    ``Cfg.EgressDepth`` (4) entries of 38 bits
Output register             72     One message
==========================  =====  ==================================================

Each of these bits costs about three cells once its write enable and its read
multiplexer are counted. The ingress buffer is fixed by the 8 credits of the
link. The own REF queue covers no latency, because its ready is a flop and a
queue of two entries already passes one REF per cycle. Its entries only
absorb bursts while pass-through traffic or the START barrier holds own REFs
back, and a full queue stalls the filter without loss, so the queue is kept at
4 entries. With 16 entries ``make synth-units`` gave 4,740 cells (1,293
registers), and ``make perf`` (perf_bench4m) 69.8 objects per 1,000 cycles
against 69.7 at 4 entries.

7 Verification
==============

The ring protocol was model-checked before the RTL (section 8 of the
termination detector document). The proof and the testbench are listed below.

=================================  ===============================================================
Check                              Scope
=================================  ===============================================================
``formal/ring/ring_order.sby``     One port between an abstract sender that obeys credits and an
                                   abstract receiver, 3-slot buffers. REFs for this port, REFs
                                   passing through, received control messages, own REFs and own
                                   control messages are each numbered. Each stream arrives in order
                                   and once, no message is sent without a credit, credits stay
                                   within the depth, and within 13 cycles of the last injection
                                   everything has arrived and every credit is back. Bounded, depth
                                   30, injection within the first 8 cycles.
``dv/unit/ring``                   Four ports and termination detectors on a ring with abstract
                                   work, random credit delay and random backpressure (section 9 of
                                   the termination detector document). Every node keeps its last
                                   work item until an abort is in, so each abort case meets a job
                                   in progress, which the testbench checks at the abort.
Assertions in ``sbg_ring``         Credits within the depth, never a send without a credit, own
                                   traffic only with two credits, one message per cycle, known
                                   message types, stable handshakes (a waiting REF may be dropped
                                   once an abort starts, and a local REF once the job ends or the
                                   ingress link goes down), a control message acknowledged only
                                   after it has left and sent once, nothing delivered and the own
                                   REF queue empty during an abort.
=================================  ===============================================================

The proof covers one port with the link up from reset and no abort. Resets in
traffic, link-down drops and aborts are covered by the testbench only.
