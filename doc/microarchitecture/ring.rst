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
termination detector. An ABORT is also reported as it enters the buffer, so the
job aborts without waiting for the messages ahead of it. The port sends four
kinds of traffic, in this order of priority: ABORTs from the termination
detector, REFs passing through, START, TOKEN and DONE from the termination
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
ref_*                  in   Remote REFs from the filter, to the egress queue (the
                            destination is taken from granule bits 17:16)
local_*                out  REFs for this instance, from the buffer head to the mark-bit unit
ctl_out_*              in   START, TOKEN and DONE from the termination detector, registered
                            ready
abort_out_*            in   ABORT from the termination detector (originator and tag),
                            registered ready
ctl_in_*               out  Every received control message, one-cycle pulse
abort_entry_*          out  Pulse and tag, one cycle after an ABORT entered the buffer
abort_held_o           out  At least one ABORT in the buffer
links_up_o             out  Ingress and egress links both up
ref_sent_o             out  Pulse when a REF enters the egress queue
ref_recv_o             out  Pulse when a REF is delivered to the mark-bit unit
egress_empty_o         out  No own REF queued
egress_quiet_o         out  No control message or ABORT waiting, and all egress credits
                            back or the egress link down
work_inc_o             out  One work item per delivered REF
=====================  ===  ===========================================================

2 Link
======

Every flop that drives a link output (valid, message, credit, link-up and
sender-up) is reset by ``rst_link_ni``, which is asserted two cycles after the
instance reset. The logic behind those flops is already in reset by then, so
the last message ends cleanly and a neighbour never samples a half-cleared
message. Every other flop is reset by ``rst_ni``.

The sender-up flop (``ring_out_up_o``) loads a constant one, so it rises in
the first cycle after the link reset ends. The receiver raises
``ring_in_link_up_o`` one cycle after both its own sender-up and the
sender's (``ring_in_up_i``) are high, and drops it as soon as either goes
down, so a reset on either side takes the link down.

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

An ABORT is decoded as it is written into the buffer. Its tag goes to the
termination detector through a register (``abort_entry_*``), and the job
unit raises ``job_abort_i`` for the running job two cycles later, three cycles
after the message arrived on the link. From
then on every REF at the head is dropped and every control message is taken,
so the messages ahead of the ABORT leave at one a cycle whatever the mark-bit
unit takes. A count of the ABORTs in the buffer (``abort_held_o``) keeps the
abort open until the last of them has been handed to the detector. The count
is cleared with the buffer when the link goes down.

4 Egress
========

One message leaves per cycle. The priority order and the credits each kind
needs are listed below.

========  ======================  ====================================================
Priority  Source                  Needs
========  ======================  ====================================================
1         ABORT                   One credit
2         Pass-through REF        Two credits, no abort in this instance
3         START, TOKEN, DONE      Three credits, no pass-through REF waiting
4         Own REF queue           Three credits, no control message waiting,
                                  ``ref_go_i``, no abort
========  ======================  ====================================================

The last credit of a link is kept for ABORT, so an ABORT never waits behind
REFs. Messages on the ring are removed only at their destination, and a ring
can deadlock only when every buffer is full. A passing REF leaves at least one
slot of the next buffer free and a new message at least two, so the traffic
already on the ring always moves and an ABORT always finds a slot once the
messages ahead of it move. With 8 slots and a five-cycle credit loop, three
credits still let own traffic leave every cycle.

The own REF queue holds ``Cfg.EgressDepth`` (4) granules. The destination is
not stored, because the filter takes it from granule bits 17:16 (an assertion
checks ``ref_dst_i`` against them). A REF counts as sent (``ref_sent_o``) when
it enters this queue, so the token always sees it. The message is built on
the way out with this instance as source and ``ctx_i.tag`` as tag.

A START, TOKEN or DONE is sent straight from the termination detector's
output register, which holds it until ``ctl_out_ready_o``. The ready comes
from a flop (``ctl_taken_q``) that is high in the cycle after the message was
sent or dropped, so the credit count and the ingress head do not reach the
detector. An ABORT is taken from the detector's ABORT queue in the same way
(``abort_taken_q``), and the message is built here from its originator and
tag. Each channel takes two cycles per transfer, far above the rate at which
the detector sends.

An ABORT that faces a down egress link is dropped and counts as sent. Another
control message waits while the egress link is down, except during an abort,
when it is dropped. A START sent right after reset would otherwise be lost
before the links come up, and an aborting instance would otherwise wait on a
neighbour held in reset. ``egress_quiet_o`` stays low while a control message
or an ABORT waits to be sent, so an abort does not end with its own ABORT
still in the detector.

5 Job load and abort
====================

While ``job_abort_i`` is high, the egress queue is held empty,
``ref_ready_o`` is held high so the filter drains, and REFs for this instance
are dropped. The filter may also withdraw a REF that was waiting for
``ref_ready_o`` when the abort starts, so the handshake assertion on
``ref_*`` accepts a dropped or changed REF once ``job_abort_i`` is high.
REFs passing through are dropped as well, so the ingress keeps moving and the
upstream sender gets its credits back. ``egress_quiet_o`` tells the detector
when no control message or ABORT waits and every egress credit is back or the
link is down. The port has no job state of its own, so a job load needs no
action.

6 Timing and area
=================

The figures below come from
``make -f tools/synth.mk build/synth/units/ring/summary.txt`` (row ``ring``
of ``make synth-units``) at the slow corner with the synthesis wire estimate.
The budget of the port is 3,500 cells and the clock 1,739 ps. The first
column is the port with one credit class, the second the port now.

=========  ==============  ===========
Figure     One class       Now
=========  ==============  ===========
Cells      3,112           3,090
Registers  831             836
Slack      +155 ps         +143 ps
=========  ==============  ===========

The ABORT channel, the entry report and the count of ABORTs in the buffer add
14 registers. The destination field of the own REF queue (8 bits) and the
out-of-reset flop (a copy of a flop in the memory unit) were removed. The
message is forced to zero when nothing is sent, so the output flop never
loads the unwritten queue storage. The latest path runs from the buffer's head
pointer through the destination decode to ``work_inc_o``. The flops that
remain are listed below.

==========================  =====  ==================================================
Array                       Bits   Holds
==========================  =====  ==================================================
Ingress buffer              576    8 messages of 72 bits
Own REF queue               144    ``Cfg.EgressDepth`` (4) granules of 36 bits
Output register             72     One message
==========================  =====  ==================================================

Each of these bits costs about three cells once its write enable and its read
multiplexer are counted. The ingress buffer is fixed by the 8 credits of the
link. The own REF queue covers no latency, because its ready is a flop and a
queue of two entries already passes one REF per cycle. Its entries only
absorb bursts while pass-through traffic or the START barrier holds own REFs
back, and a full queue stalls the filter without loss, so the queue is kept at
4 entries.

7 Verification
==============

The ring protocol was model-checked before the RTL (section 8 of the
termination detector document). The proofs and the testbench are listed
below.

===================================  ===============================================================
Check                                Scope
===================================  ===============================================================
``formal/ring/ring_order.sby``       One port between an abstract sender that obeys credits and an
order                                abstract receiver, 3-slot buffers. REFs for this port, REFs
                                     passing through, received control messages, own REFs and own
                                     control messages are each numbered. Each stream arrives in order
                                     and once, credits stay within the depth, every message leaves
                                     with the credits of its kind, and within 20 cycles of the last
                                     injection everything has arrived and every credit is back.
                                     Bounded, depth 33, injection within the first 8 cycles.
``formal/ring/ring_order.sby``       Same port, with one ABORT from upstream and one of its own, a
abort                                mark-bit unit that may never take a REF, and a job stand-in
                                     that registers the entry report twice as the detector and the
                                     job unit do. The job is aborting by the third cycle after the
                                     ABORT arrives, the ABORT reaches the detector within 6 cycles
                                     of its arrival, nothing is delivered during the abort, and every
                                     message leaves with the credits of its kind. Bounded, depth 24.
``dv/unit/ring``                     Four ring ports and detectors on a ring with abstract work,
                                     random credit delay and random backpressure (section 9 of the
                                     termination detector document), including saturated REF
                                     traffic with aborts and a reset in mid-job.
Assertions in ``sbg_ring``           Credits within the depth, never a send without a credit, the
                                     credits of every message kind, ABORT first when a credit is
                                     free, one message per cycle, known message types, only START,
                                     TOKEN and DONE on the control channel, stable handshakes (a
                                     waiting REF may be dropped once an abort starts, and a local
                                     REF once the job ends or the ingress link goes down), a
                                     message acknowledged only after it has left, the REF
                                     destination equal to the granule's owner, nothing delivered
                                     and the own REF queue empty during an abort.
Assertions in ``sbg_ring_ingress``   No overflow, credits and buffer within the depth, buffer empty
                                     while the link is down, ABORT count within the buffer fill and
                                     set while an ABORT is at the head.
===================================  ===============================================================

The proofs cover one port with the link up from reset. Resets in traffic and
link-down drops are covered by the testbench only.
