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
specification). Each link carries two channels, one per job slot. A message
travels in the channel of its slot (message bit 55, ``ring_msg_fields_t.slot``),
and each channel has its own ingress buffer, credit count, credit return
pulse and kept ABORT credit. The valid, message, sender-up and link-up levels
are shared by both channels. A slot's ABORT, tokens and REFs therefore never
wait behind the other slot's messages or for its credits.

A received message is handed to one of three places: a REF for this instance
goes to the mark-bit unit, a REF for another instance is passed on in its own
channel, and every control message (START, TOKEN, DONE, ABORT) goes to the
termination detector of its slot. An ABORT is also reported as it enters its
channel's buffer, so the slot's job aborts without waiting for the messages
ahead of it. Both buffer heads are served in the same cycle.

The receiver side of one channel is a separate module (``sbg_ring_ingress``),
instantiated once per slot, holding the buffer, the ABORT entry report and the
credit return. The shared link-up flop, the dispatch of both heads, the own
REF queues, the credits and the link arbitration sit in ``sbg_ring``.

1.1 Ports
---------

The ports are those of ``u_ring`` in ``sbg_top``. Ports marked per slot are
vectors indexed by slot. The table below lists them by group.

=====================  ===  ========  ====================================================
Port                   Dir  Per slot  Description
=====================  ===  ========  ====================================================
ring_in_valid/msg/up   in             Link from the previous instance
ring_in_credit_o       out  yes       Credit pulse of each channel
ring_in_link_up_o      out            Link-up, shared by both channels
ring_out_valid/msg/up  out            Link to the next instance
ring_out_credit_i      in   yes       Credit pulse of each channel
ring_out_link_up_i     in             Link-up of the next instance
ctx_i, job_active_i,   in   yes       Job tag, job running, job aborting
job_abort_i
ref_go_i               in   yes       Own REFs of the slot may leave
ref_*                  in             Remote REFs from the filter with their slot, to the
                                      slot's egress queue (the destination is taken from
                                      granule bits 17:16)
local_*                out            REFs for this instance with their slot, from both
                                      buffer heads in turn to the mark-bit unit
ctl_out_*              in   yes       START, TOKEN and DONE from the detector, registered
                                      ready
abort_out_*            in   yes       ABORT from the detector (originator and tag),
                                      registered ready
ctl_in_*               out  yes       Every received control message, one-cycle pulse
abort_entry_*          out  yes       Pulse and tag, one cycle after an ABORT entered the
                                      channel's buffer
abort_held_o           out  yes       At least one ABORT in the channel's buffer
links_up_o             out            Ingress and egress links both up
ref_sent_o             out  yes       Pulse when a REF enters the slot's egress queue
ref_recv_o             out  yes       Pulse when a REF of the slot is delivered
egress_empty_o         out  yes       No own REF of the slot queued
egress_quiet_o         out  yes       No control message or ABORT of the slot waiting, and
                                      the channel's credits back or the egress link down
work_inc_o             out  yes       One work item per delivered REF
=====================  ===  ========  ====================================================

2 Link and channel depth
========================

The port has one reset, ``rst_ni``, the output of the instance's reset
synchronizer, which changes only just after a rising edge (microarchitecture
document, section 1). It clears the credit counts, queues and buffers through
their asynchronous clear, together with the rest of the instance, so a reset
that clears the core always takes both links down. The message flop
(``out_msg_q``) has no reset and loads the send multiplexer every cycle, which
gives zero when nothing is sent.

The five flops that drive the neighbours have a synchronous reset instead,
like the interrupt and activity flops of ``sbg_top`` (microarchitecture
document, section 1). They are listed below, and each loads its reset value at
the first rising edge that samples ``rst_ni`` low.

===============  ======================  ==========================================
Flop             Module                  Output
===============  ======================  ==========================================
``out_valid_q``  ``sbg_ring``            ``ring_out_valid_o``
``out_up_q``     ``sbg_ring``            ``ring_out_up_o``
``link_up_q``    ``sbg_ring``            ``ring_in_link_up_o``
``credit_q``     ``sbg_ring_ingress``    ``ring_in_credit_o``, one bit per channel
===============  ======================  ==========================================

The neighbours are not reset with the instance and sample these levels at every
edge, so a level must settle within the output delay in a reset as well. The
reset tree takes about 530 ps at the slow corner, and a path through it and a
clear pin to a link port misses the output delay there. A synchronous reset is
an ordinary timed path from the synchronizer to the D pins, which the layout
repairs like any other. The layout check of the verification document
(section 9.2) fails if any path through a clear pin reaches a ring link port.

The core is cleared just after the second edge after the instance's
``rst_ni`` falls, and the link flops take their reset at the third. At the
third edge a neighbour therefore samples the link levels decided at the
second, that is, the last message whole with its valid or no valid, and the
last credit pulses. A message chosen at the third edge, from the cleared core,
never leaves with a valid. The buffers are held clear from just after the
second edge, so a message that arrives at the third is dropped. From the
fourth edge the neighbour samples every link output low, so its link goes down
there, which clears its input buffer and its credit counts, the credit of a
dropped message included.

The sender-up flop (``ring_out_up_o``) loads a constant one, so it rises in
the first cycle after the reset ends. The receiver raises
``ring_in_link_up_o`` one cycle after both its own sender-up and the
sender's (``ring_in_up_i``) are high, and drops it as soon as either goes
down, so a reset on either side takes the link down for both channels.

While link-up is low both buffers are cleared and every entry counts as owed.
When link-up rises each channel's owed credits go back one pulse per cycle on
its own credit line, so the sender gets the full depth of each channel back
after any reset of either side. A freed entry adds one owed credit. The sender
counts each channel's pulses only while the link is up and clears both counts
while it is down.

The link arrives from the sender's output flop, so a message is written into
its channel's buffer in the cycle it arrives, without an input register. The
credit loop of a channel is five cycles long, as listed below, so a credit
taken in cycle 0 can be used again in cycle 5.

======  ============================================================
Cycle   Step
======  ============================================================
0       Send decision, credit of the channel taken
1       Message in the sender's output flop, written into the buffer
2       Message at the buffer head, popped
3       Credit in the receiver's credit flop of the channel
4       Credit counted by the sender
======  ============================================================

A channel that sends every cycle therefore holds four credits in the loop at
each send decision. Each channel holds ``Cfg.RingDepth`` (6) entries, and the
depth is chosen against that loop and the credit rules of section 4 as
follows.

* The credit rules need at least three entries, one kept for ABORT and one
  for the traffic already on the ring.
* A passing REF needs two free credits. With 6 entries, 6 less the 4 in the
  loop leaves 2, so passing traffic of one channel can use the link every
  cycle.
* Own REFs and control messages need three free credits. A lone channel then
  sends them in 3 of every 4 cycles. When both channels are busy they share
  the link in turn, each channel holds at most two credits in the loop, and
  the link is busy every cycle with any mix of traffic.
* A lone channel's own traffic at the full link rate would need 7 entries.
  At the target rate an instance sends about 0.045 REFs per cycle (a quarter
  of its 0.18 references), and a REF crosses two links on average, so a link
  carries about 0.1 REFs per cycle. Six entries leave a wide margin and save
  two messages of 72 bits per channel against the 8 of release 1.0.

3 Ingress
=========

Each buffer entry is 52 bits: the type, source, destination, flag, tag and
body bits 35:0 of a message. The slot is implied by the channel, and no field
of a compliant body is wider than a REF granule, because a TOKEN body is the
sign extension of a 7-bit count. At the head a TOKEN body is sign-extended
again from bit 35 and every other body is zero-extended. A REF that breaks
the message format with any of body bits 54:36 set is therefore forwarded
with them cleared, rather than refused.

The head of each channel's buffer is decoded and leaves the buffer in the
cycle its destination takes it. Both heads are served in the same cycle,
independently. The table below gives what happens to each message.

=============================  ===========================================================
Head                           Action
=============================  ===========================================================
REF for this instance          Offered to the mark-bit unit, or dropped when its tag is not
                               its slot's job, the slot has no active job or the slot's job
                               is aborting
REF for another instance       Sent on in its channel when that channel holds a credit,
                               dropped when the egress link is down or the slot's job is
                               aborting
START, TOKEN, DONE, ABORT      Handed to the slot's detector, which always takes it
=============================  ===========================================================

REFs for this instance from both heads share the mark-bit unit's ring input
(``local_*``). They are offered in turn: after a transfer the other channel
goes first. A REF that was offered and not taken stays offered until the
mark-bit unit takes it or it is dropped, so the turn never changes the offered
REF under a waiting handshake. The mark-bit unit takes it into its own input
register, whose ready is a flop. REFs for this instance never wait on the
egress link, and control messages never wait at all, so neither channel can
deadlock through the ingress. A REF waiting at a head is lost when the
ingress link goes down and clears the buffers, which happens only when a
neighbour is reset and the jobs of both slots are aborted anyway.

A REF that faces a down egress link is dropped because the jobs are already
lost once a neighbour is in reset, and a waiting REF would hold the upstream
sender's credits. That sender could then never finish its abort, because the
abort waits for the egress credits of its slot's channel.

An ABORT is decoded as it is written into its channel's buffer. Its tag goes
to the slot's detector through a register (``abort_entry_*``), and the job
unit raises ``job_abort_i`` of that slot two cycles later, three cycles after
the message arrived on the link. From then on every REF at that channel's
head is dropped and every control message is taken, so the messages ahead of
the ABORT leave at one a cycle whatever the mark-bit unit or the other
channel takes. A count of the ABORTs in each buffer (``abort_held_o``) keeps
the slot's abort open until the last of them has been handed to the
detector. The count is cleared with the buffer when the link goes down.

4 Egress
========

One message leaves per cycle. An ABORT of either slot goes first (slot 0
ahead of slot 1, since an ABORT is sent once per tag). Otherwise the two
channels take the link in turn, and a channel with nothing it may send passes
its turn to the other. Within a channel the priority order and the credits
each kind needs are those of release 1.0, counted in the channel's own
credits, as listed below.

========  ======================  ====================================================
Priority  Source                  Needs, in the message's own channel
========  ======================  ====================================================
1         ABORT (either slot)     One credit
2         Pass-through REF        Two credits, no abort of the slot
3         START, TOKEN, DONE      Three credits, no pass-through REF waiting
4         Own REF queue           Three credits, no control message waiting,
                                  ``ref_go_i``, no abort of the slot
========  ======================  ====================================================

The last credit of each channel is kept for ABORT, so an ABORT never waits
behind REFs of its own slot, and never behind the other slot, whose traffic
uses other credits. Messages on the ring are removed only at their
destination, and a channel can deadlock only when every buffer of that
channel is full. A passing REF leaves at least one entry of the next buffer
free and a new message at least two, so the traffic already on a channel
always moves and an ABORT always finds an entry once the messages ahead of it
move.

Each slot has its own REF queue of ``Cfg.EgressDepth`` (4) granules. The
filter's REF goes into the queue of its slot (``ref_slot_i``), and
``ref_ready_o`` is that queue's ready, or high while that slot aborts. The
destination is not stored, because the filter takes it from granule bits
17:16. A REF counts as sent (``ref_sent_o``) when it enters the queue, so the
token always sees it. The message is built on the way out with this instance
as source, the slot's job tag and the slot.

A START, TOKEN or DONE is sent straight from the slot's detector output
register, which holds it until ``ctl_out_ready_o``. The ready comes from a
flop (``ctl_taken_q``) that is high in the cycle after the message was sent
or dropped. An ABORT is taken from the detector's ABORT queue in the same way
(``abort_taken_q``), and the message is built here from its originator, tag
and slot. The detector takes the go (``ref_go_i``) as it loads the go START
into its output register, and own REFs wait while a control message is
pending, so the go START leaves on the link ahead of the first own REF of the
job, and no own REF reaches the next instance ahead of the sender's go START.

An ABORT that faces a down egress link is dropped and counts as sent. Another
control message waits while the egress link is down, except during an abort
of its slot, when it is dropped. A START of the aborting job is dropped as
well, because the slot's ABORT has already gone ahead of it, and a START
would otherwise follow the ABORT of its own tag. ``egress_quiet_o`` stays low
while a control message or an ABORT of the slot waits, so an abort does not
end with its own ABORT still in the detector.

5 Job load and abort
====================

While ``job_abort_i`` of a slot is high, that slot's egress queue is held
empty, ``ref_ready_o`` is high for REFs of that slot so the filter drains,
and the slot's REFs for this instance or passing through are dropped. The
other slot's queue, channel and credits are untouched. The filter may
withdraw a REF that was waiting for ``ref_ready_o`` when an abort starts, so
the handshake assertion on ``ref_*`` accepts a dropped or changed REF while
an abort is in progress. The port has no job state of its own, so a job load
needs no action. A link that goes down clears both channels, and the job unit
aborts the jobs of both slots.

6 Timing and area
=================

The figures below come from
``make -f tools/synth.mk build/synth/units/ring/summary.txt`` at the slow
corner with the synthesis wire estimate. The two-slot budget of the port is
5,090 cells and the clock 1,739 ps.

=========  ===========  ==========  ================
Figure     Release 1.0  Two slots   52-bit entries
=========  ===========  ==========  ================
Cells      3,090        5,008       4,257
Registers  836          1,305       1,065
Slack      +143 ps      +6 ps       0 ps
=========  ===========  ==========  ================

The latest path runs from a buffer's head pointer through the destination
decode and the choice between the two heads to ``ref_recv_o``. The flops are
listed below.

==========================  =====  ==================================================
Array                       Bits   Holds
==========================  =====  ==================================================
Ingress buffers             624    2 channels of 6 entries of 52 bits
Own REF queues              288    2 slots of ``Cfg.EgressDepth`` (4) granules
Output register             72     One message
==========================  =====  ==================================================

7 Verification
==============

The ring protocol was model-checked before the RTL (section 8 of the
termination detector document). The proofs and the testbench are listed
below.

===================================  ===============================================================
Check                                Scope
===================================  ===============================================================
``formal/ring/ring_order.sby``       One two-channel port between an abstract sender that obeys the
order                                credits of each channel and an abstract receiver, 3-entry
                                     buffers per channel. REFs for this port, REFs passing through,
                                     received control messages, own REFs and own control messages
                                     of each slot are each numbered. Each stream of each channel
                                     arrives in order and once, credits stay within the depth, every
                                     message leaves with the credits of its kind in its own channel,
                                     and within 24 cycles of the last injection everything has
                                     arrived and every credit is back. Bounded, depth 37, injection
                                     within the first 8 cycles.
``formal/ring/ring_order.sby``       Same port, with one ABORT per slot from upstream and one of its
abort                                own per slot, a mark-bit unit that may never take a REF, and a
                                     job stand-in per slot that registers the entry report twice as
                                     the detector and the job unit do. A slot's job is aborting by
                                     the third cycle after its ABORT arrives, the ABORT reaches the
                                     slot's detector within 6 cycles of its arrival, nothing of the
                                     slot is delivered during its abort, and every message leaves
                                     with the credits of its kind. Bounded, depth 24.
``dv/unit/ring``                     Four ring ports and the detectors of both slots on a ring with
                                     abstract work per slot, random credit delay and random
                                     backpressure (section 9 of the termination detector document).
``formal/ring/ring_order.sby``       Two ports driving each other, with free resets after the first
reset                                cycle and TOKENs of both slots. A port holds every link output
                                     low at each edge after one that sampled its reset low, a message
                                     leaves only from a send decided out of reset, the next port's
                                     link-up falls and the previous port's credit counts clear one
                                     edge after the link outputs, and 12 cycles
                                     after the last reset and the end of traffic both links are up
                                     with full credits in every channel. Bounded, depth 30.
Assertions in ``sbg_ring``           Per channel: credits within the depth, never a send without a
                                     credit, the credits of every message kind, no message other
                                     than ABORT on the last credit, one candidate per channel, known
                                     types, messages buffered and sent in their own slot's channel,
                                     stable handshakes, a message acknowledged only after it has
                                     left, own REFs only after go, nothing of an aborting slot
                                     delivered and its own REF queue empty. For the link: one
                                     message per cycle, ABORT first whenever its channel has a
                                     credit, the channels in turn, a stable local REF, the REF
                                     destination equal to the granule's owner, every link output
                                     low at each edge after one that sampled the reset low.
Assertions in ``sbg_ring_ingress``   No overflow, credits and buffer within the depth, buffer empty
                                     while the link is down, ABORT count within the buffer fill and
                                     set while an ABORT is at the head.
===================================  ===============================================================

The order and abort proofs cover one port with the link up from reset. The
reset proof covers resets in any cycle, without REFs or ABORTs. Resets in
traffic and link-down drops are covered by the model and the testbench, which
also resets a node by a pulse that no rising edge sees and by one of a
single cycle, both idle and with jobs running in both slots, and drops the
reset of a node between two edges while it sends messages and returns
credits.
