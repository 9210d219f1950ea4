.. ============================================================================
.. term.rst : termination detector microarchitecture
.. ============================================================================

=====================
Termination detector
=====================

1 Design
========

The termination detector (``sbg_term``) keeps, for each job slot, the slot's
work count, decides when the instance is passive for that slot, and runs the
slot's ring protocol: the START barrier, the counting token, DONE and ABORT.
The state of one slot sits in ``sbg_term_slot``, instantiated once per slot,
and the two share nothing but the instance number and the link-up level
(``links_up_i``), so a link that goes down ends passive in both slots at once
and the job unit aborts both jobs. Every control message at the head of a
channel of the ring port is taken at once by its slot's detector, so a
control message never waits there. START, TOKEN and DONE of a slot leave
through one output register (``ctl_out_*``), and ABORT through a channel of
its own (``abort_out_*``), so the ring port can send an ABORT ahead of a
START or token that waits for credits. Both readies come from flops in the
ring port, so no ready path crosses between the two units. Every message
that a slot's detector builds carries the slot in bit 55.

The work counter is a separate module (``sbg_term_work``), one per slot.

1.1 Ports
---------

The ports are those of ``u_term`` in ``sbg_top``. Every port except
``instance_id_i`` and ``links_up_i`` is a vector indexed by slot (work deltas
``work_delta_t [NumSlots-1:0]``), and its description below holds for each
slot. The table lists them by group.

========================  ===  ========================================================
Port                      Dir  Description
========================  ===  ========================================================
job_load_i, ctx_i         in   Job load pulse, job tag in ``ctx_i.tag``
job_active_i              in   Level from load until the completion record
job_abort_i               in   Level from the start of an abort until the next load
abort_req_i               in   Local abort cause, taken on its rising edge
ctl_out_*                 out  START, TOKEN or DONE to the ring port, registered ready
abort_out_*               out  ABORT to the ring port (originator and tag), registered
                               ready
ctl_in_*                  in   Control message from the ring port, always taken
abort_entry_*             in   An ABORT entered the ring port's buffer (pulse and tag)
abort_held_i              in   An ABORT is still in the ring port's buffer
links_up_i                in   Ingress and egress links both up
ref_sent_i, ref_recv_i    in   REF entered the egress queue, REF delivered here
egress_empty_i            in   No own REF queued
egress_quiet_i            in   No control message or ABORT waiting in the ring port, and
                               egress credits back or the egress link down
ingest_idle_i             in   Roots read and SATB ring closed and drained
mem_rd_idle_i             in   No read tag in use
\*_inc_i, \*_dec_i        in   Work events of the units, 0 to 3 per cycle each
ref_go_o                  out  Own REFs may leave (second START pass seen)
done_o, declare_o         out  Pulse on termination (instance 0) or on DONE (others),
                               once per job
remote_abort_o            out  Pulse when an ABORT for the current job enters the ring
                               buffer or reaches its head, or when a tag recorded as
                               aborted is loaded
abort_drained_o           out  No ABORT waiting or in the ring buffer, and egress quiet,
                               in abort or with no job active
work_idle_o               out  Registered zero flag of the work count
========================  ===  ========================================================

2 Work counter and passive
==========================

The work counter adds the seven event inputs in four registered steps, so
every event reaches the zero flag exactly four cycles after the cycle it is
reported in. The table below lists the steps.

======  ==============================================================
Stage   Register
======  ==============================================================
1       Sum of the increments (3 bits, 0 to 5) and of the decrements
        (4 bits, 0 to 10)
2       Net delta, increments minus decrements, 5-bit signed
3       Count, ``Cfg.WorkWidth`` (36) bits
4       Zero flag
======  ==============================================================

The first stage holds sums rather than the raw events. A register of the
filter's increment alone would copy the filter's own first-stage valid flop,
and the upper bits of the filter, ring and mark-bit events are always zero,
which an assertion checks.

The count never goes below zero, because every unit counts a child before its
parent retires, and an assertion checks this. A job load clears every stage,
and so does every cycle of ``job_abort_i``, because an abort discards the
slot's stack and queued traffic without counting them down. The zero flag is
therefore set from the cycle after an abort starts until the next load.

The instance is passive when the zero flag is set and these terms have all
been high for the last five cycles, one more than the counter's latency: job
active and not aborting, second START pass seen, ``egress_empty_i``,
``ingest_idle_i``, ``mem_rd_idle_i`` and ``links_up_i``. The extra cycle matters when a unit
reports its last event in the same cycle as a term rises (for example the last
root handed to the filter while ``ingest_idle_i`` rises). The zero flag then
already holds that event when the hold ends. A REF delivered to the instance
needs no hold, because it blackens the instance.

The link term ends passive in the cycle after a neighbour's reset takes a link
down, before the token can reach this instance from the reset one. Without it
a token that had passed a neighbour which then lost REFs in a reset could pass
here white in the cycles before the link-down abort, and come back to
instance 0 white with a zero sum.

3 START barrier
===============

Instance 0 loads START (tag, first pass) into its START register at job load.
Every other instance takes START into its START register and sends it on once
it has loaded the same tag and is running. When the first pass returns,
instance 0 sends START again with the flag set. Every instance, instance 0
included, sets ``ref_go_o`` as it loads the second pass into its output
register. The ring port holds own REFs while a control message of the slot
is pending, so the go START leaves before the first own REF of the job, and
with links in order no own REF reaches the next instance ahead of the sender's
go START. When the second pass returns, instance 0 may start the first token
round. The slot's ingest starts at ``ref_go_o``, so no work of a slot enters
the shared units before its REFs may be sent.

A START is compared with the loaded tag and with the recorded aborted tag
(section 6) modulo 256, where a tag 1 to 127 ahead counts as newer. A START
that is older than either is dropped. A START for the recorded tag, or for
the loaded tag once that job has aborted, is turned into an ABORT sent by this
instance. A newer START replaces a held one, which only happens after a reset.
A job load drops a held START of an older tag, and an abort drops one of the
aborted tag.

4 Counting token
================

Every instance counts REFs sent (entering its egress queue) minus REFs
received (delivered to its mark-bit unit) and turns black on each REF
received. The count and the token's sum are kept modulo 128 (7 bits). The sum of a
white token equals the slot's REFs in flight at the cut it describes. These
are at most an egress queue, a link register and a channel buffer per
instance, 4 x (4 + 1 + 6) = 44, below half the modulus, so a zero test
modulo 128 is exact. The width follows from ``Cfg.NumInstances``,
``Cfg.EgressDepth`` and ``Cfg.RingDepth``, and it is never wider than
``Cfg.WorkWidth``. The token carries the count sign-extended into the body.
The termination proofs run with a work width of 6, so the 7-bit counts are
checked in simulation only.

The token register goes through the states below.

==========  =============================================================
State       Meaning
==========  =============================================================
TokIdle     No token here
TokHeld     Token taken from the ring, waiting for passive
TokCheck    Instance 0 only, sum and color registered for the decision
TokReady    Token waiting for the output register
==========  =============================================================

When a held token meets a passive instance, the count and color are taken in
the same cycle. Another instance adds its count, blackens the token if it is
black, turns white and sends it on. Instance 0 adds its own count and color
instead, and in the next cycle declares termination when the token and
instance 0 were white and the sum is zero. Otherwise it sends a new white
token with a zero count. Instance 0 starts the first round when it is passive
after the second START pass has returned, and only instance 0 accepts a token
while a round is out. A token of another tag, or one arriving while no job
runs, is dropped. A job load or an abort clears the token, color, count and
``ref_go_o``.

Termination ends the job for the detector, although ``job_active_i`` stays
high until the completion record is written. From the declaration (instance
0) or the DONE (other instances) the instance no longer counts as running, so
instance 0 starts no further round and termination is reported once per job.

4.1 Latency
-----------

A token hop takes five cycles on a free ring: snapshot, output register, the
ring port's output flop, the next port's buffer, and the detector's register.
A round of four hops with the decision at instance 0 takes 21 cycles. After
the last work item retires, the instance holding the token is passive within
five cycles, the round in progress may come back black, and the next one may
still meet an instance that turned black after passing the token on. The
third round is white, so termination is declared within 5 + 3 x 21 = 68
cycles of the last retire, plus any cycles a read tag stays in use after it.
``unit_ring`` measured at most 67 cycles over seeds 1 to 30, against the
target of 200.

5 DONE
======

On termination instance 0 pulses ``declare_o`` and ``done_o`` and sends DONE
with itself as originator. Another instance pulses both outputs when a DONE
for its running job arrives, and sends every DONE on. Instance 0 removes its
own DONE when it returns.

The pulse is registered, so it reaches the job unit one cycle after the DONE
was taken. An abort cause that reaches the job unit in the cycle the DONE is
taken raises ``job_abort_i`` together with the pulse. The job unit is then
already aborting and ignores the pulse, so the abort decides the status, as
the interface specification, section 9, requires.

6 ABORT
=======

A rising ``abort_req_i`` queues ABORT (``ctx_i.tag``) with this instance as
originator. When no job is active (a failed or rejected descriptor), the tag
is also recorded, so that a later START for it turns into ABORT here, and it
becomes the loaded tag of an aborted job. Otherwise 128 failed descriptors in
a row would leave the loaded tag 128 behind the next job, whose START would
then be dropped as old. An ABORT from another originator is queued to be sent
on. When its tag is newer than both the loaded and the recorded tag, it
becomes the recorded tag, and
``remote_abort_o`` pulses when that tag is loaded. An older ABORT is only
forwarded, which keeps a stale ABORT from erasing a recorded newer one.

A record covers one job, and the slot's next load ends it. A load of the
recorded tag aborts with ``remote_abort_o`` and sets the loaded job's aborted
flag in the same cycle, so a START for the tag that arrives before the job
unit raises ``job_abort_i`` still turns into ABORT. A load of any other tag
runs normally.

The ring port reports every ABORT in the cycle after it enters its buffer
(``abort_entry_*``). When the tag is the running job's, ``remote_abort_o``
pulses in the next cycle, and the job unit raises ``job_abort_i`` one cycle
later. The job is therefore aborting three cycles after the message arrives on
the link. The ABORT is still handed over again when it reaches the head. That
second report also aborts a job that was loaded while the ABORT waited in the
buffer.

The instance sends at most one ABORT per tag and job. ABORTs wait in a queue
of two, and a tag is not queued when it already waits or is kept as sent
(sent or dropped on a down link, as below). So the originator removes its own ABORT when
it returns, and when two instances abort one job at once each ABORT stops at
the other. A START for a recorded or aborted tag is turned into ABORT by the
same path, and is therefore dropped when the ABORT for that tag has already
left. An assertion fires if a third tag arrives while two wait.

Tags return every 256 jobs, so a sent tag covers one job as well. A load or a
failed descriptor of tag t clears every sent entry except t - 1, and t itself
when t is recorded. An ABORT of the job before may still be on the ring when
the next job loads, and the kept t - 1 stops it at its second pass here. A
recorded t was sent for the job being loaded. Any other tag names a job at
least 256 sequence indexes back. The entries are cleared in the cycle of the
load or failure, so an ABORT that arrives in that cycle is checked against the
kept tags only. A sent tag is written to entry 0, and the old entry 0 moves to
entry 1 only when it is valid. Shifting a free entry 0 would push out a kept
t - 1 in entry 1, and its ABORT would be forwarded twice.

``abort_drained_o`` is high during ``job_abort_i``, or while no job is active,
once no own ABORT is requested, no ABORT waits in the queue, no ABORT is left
in the ring port's buffer (``abort_held_i``), and ``egress_quiet_i`` is high.
The buffer term keeps the abort open until the ABORT that ended the job has
been forwarded, so the next job's START cannot overtake it on the egress link.
The job unit holds the record of a failed descriptor until the level is high.
Otherwise the host could ring the next job before the ABORT left, and a third
failure in a row would find two ABORTs queued.

While the job aborts the ring port drops every REF at its buffer head, so the
buffer empties at one message a cycle and returns its credits. The aborting
instance's own egress credits come back as soon as the next instance has
aborted too, which happens three cycles after this instance's ABORT reaches
it, because an ABORT needs only the credit that every other message leaves
free. Over seeds 1 to 3, ``unit_ring`` measured at most 21 cycles from the
start of an abort to ``abort_drained_o`` with the mark-bit units taking a REF
in 2% to 5% of cycles, and at most 11 cycles from an ABORT's arrival to its
forwarding.

7 Job load
==========

The job unit writes the next job's tag into ``ctx_i.tag`` when it starts the
descriptor fetch, before the load, while ``job_abort_i`` of an aborted job is
still high. The detector therefore keeps the loaded tag in its own register
(``loaded_tag_q``) and compares every message with it. It reads
``ctx_i.tag`` directly only in the load cycle and when a local abort request
arrives, which for a failed descriptor names a job that is never loaded and
becomes the loaded tag when the request is queued. A
START for the next job that arrives during the fetch is newer than the loaded
tag and is held until the load, and an ABORT for it is recorded.

``job_abort_i`` may still be high in the cycle of the next ``job_load_i``. The
detector treats that cycle as belonging to the new job: a START or ABORT for
the new tag arriving in it is handled as for a running job, and the old
job's abort does not drop or convert it.

8 Ring protocol model
=====================

The ring protocol was checked with a Murphi model (``model/ring.m``) before
the RTL. The model of the two-slot ring has three instances with two slots
each, and every link carries two channels with three-entry buffers, their own
credits and credit returns, and one link-up level. Each slot has its own job
tag, an egress queue of one REF, START in two passes, the counting token with
colors, DONE, and ABORT with one queue entry and one sent flag per tag, and
abstract work (one root at instance 0, one REF per job, work retiring at any
time). Messages need the credits of the interface specification in their own
channel (ABORT one, a passing REF two, every other message three). The link
takes an ABORT of either slot whenever its channel has a credit, ahead of
every other message, and the two buffer heads are served independently. An
ABORT for a slot's running job aborts that slot at the receiver as it enters
the buffer, and a passing REF of an aborted slot is dropped. A message that a
state does not expect is an error.

Slot 0 may take one fault per run, a descriptor fault or a fault during
marking at any instance, while slot 1 runs clean, so an abort of one slot
meets the other slot's REF at its channel's credit limit. Instead of the
fault, instance 1 may be reset once while every instance runs both jobs. The
reset takes both its links down, instances 0 and 2 lose passive in both slots
at once and later abort both jobs with LINK_DOWN, and instance 1 comes out of
reset once every job has ended, after which both channels of both links
rebuild their credits.

The properties are listed below.

===============================  ==============================================================
Property                         Form
===============================  ==============================================================
Credit loop                      Invariant per channel: credits, returns in flight and buffered
                                 messages add up to the depth on an up link, a down link is empty
Last entry                       Invariant per channel: messages other than ABORT never fill the
                                 buffer
REF counts                       Invariant per slot: with no fault or reset, the sum of sent minus
                                 received equals the REFs queued or on a link
Channel                          Assertion at the head: a message is in its own slot's channel
Order                            Assertion at delivery: per slot, source and destination a
                                 sequence bit matches, so no REF is lost, doubled or reordered
Termination safety               Assertion at the declaration: no work, queued REF or REF on a
                                 link for the slot's job, and no work of the job lost in a reset
Termination bound                Assertion per slot: once all is idle, at most two token rounds
                                 come back without a declaration
Progress                         No deadlock (rumur's stuttering check)
Covers                           An ABORT waiting while the other channel is credit-limited, an
                                 ABORT in one channel beside a REF in the other, both slots
                                 aborting at one instance; a cover that is not hit fails the run
===============================  ==============================================================

Built as the row ``model_ring`` of ``make model`` builds it, but with
``rumur --threads 2``, the model explored 1,561,986 states in 141 s on a
shared machine. Three cuts keep it within five minutes. Each slot runs one
job, so back-to-back jobs in one slot (an ABORT of one job still in a buffer
when the next job's START passes) are not in this model. The reset comes only
at instance 1 and only while every instance runs both jobs, and the reset
instance stays down until every job has ended, so a late load after a reset,
the host aborting it, and an abort that completes while the neighbour comes
back are left out. The liveness property that every job ends was dropped,
because its pass over this state space did not end within five minutes, so a
livelock that still fires rules is caught only by the token bound. As in
release 1.0 the model has one REF per job, an own REF queue of one REF, roots
only at instance 0 and credits returned in the step that frees the entry. The
release 1.0 model of one channel with two jobs, faults and resets (1,080,079
states) checked those cases before, and the slot logic of each channel is
unchanged from it. The testbench covers back-to-back jobs, late loads and
resets in both slots.

8.1 Findings
------------

Every rule below was decided because the model (or, where named, the
testbench) produced a counterexample. ``unit_ring`` repeats cases 1 to 6, 8
to 11 and 13. Case 7 no longer arises, because a job loaded while a link is
down aborts at once. Case 12 has no directed test, because the ABORT must wait
in the buffer for two cycles or more while the job loads.

===  ==============================================================  =============================================
No.  Counterexample                                                  Rule
===  ==============================================================  =============================================
1    A START held at an instance that never loads its tag blocks     A newer START replaces a held one, a load
     the next job's START                                            drops an older one
2    An instance records a newer aborted tag, then its own abort     The own aborted job is kept as a flag, not in
     of the current job overwrites the record                        the recorded tag
3    A stale ABORT overwrites a recorded newer tag                   Only a newer tag is recorded
4    A START arrives after the instance aborted that tag             It turns into ABORT, it is not held
5    ABORTs of two jobs from one originator wait at one instance     Two tags queued, sent older first, and one
                                                                     ABORT per tag
6    A descriptor fault ABORT is dropped on a link that is down      The host starts the next job only once every
     after a reset, and the next job hangs                           link is up
7    START sent right after reset before the links are up is lost    START waits for the link (found by the
                                                                     testbench)
8    A START or ABORT in the load cycle is judged against the old    The load cycle belongs to the new job
     job's abort (testbench)                                         (section 7)
9    A REF counted only when it leaves the egress queue lets the     A REF counts when it enters the queue
     token pass it (model run with that change)
10   After an aborted job, the next job's START arrives while the    The detector keeps the loaded tag and does
     descriptor is still being fetched. Compared with the context    not compare with ``ctx_i.tag`` outside the
     tag, it looks like a START of the aborted job and is turned     load cycle (section 7)
     into ABORT, and the other instances never see the START
     (four-instance testbench)
11   Instance 0 keeps starting token rounds during the flush and     The job stops running at termination
     declares termination again (four-instance testbench)            (section 4)
12   An ABORT enters the buffer of an instance that has not loaded   An ABORT at the buffer head also aborts the
     its job, the instance loads the job while the ABORT waits, and  running job (section 6)
     the ABORT reaches the head of a running job
13   An instance aborted at buffer entry ends its abort and loads    The abort ends only once no ABORT is left in
     the next job before it forwards the ABORT. The next job's       the ring port's buffer (section 6)
     START overtakes the ABORT and meets an instance that still
     holds the aborted job's START
===  ==============================================================  =============================================

The findings above came from the release 1.0 model of one channel. The
model of two channels found no new fault. It does not show the need for the
credit rules, because one REF per job cannot fill every buffer of the ring.
It does not show the need for the second START pass either, because only
instance 0 has roots in it.

9 Verification
==============

The proofs and the testbench are listed below.

===============================  ===============================================================
Check                            Scope
===============================  ===============================================================
``formal/term/term.sby`` safe    Two nodes with the detectors of both slots on one-entry control
                                 links per slot that may stall, abstract work per slot (one root
                                 each, items that retire, create a local child or a REF to the
                                 other node, two creations per slot). A slot's termination is
                                 never declared, and no DONE is taken, while any item, root,
                                 queued REF or REF in flight of that slot exists, whatever the
                                 other slot does. Each node's links may go down at any time,
                                 which aborts both slots' jobs with LINK_DOWN as in the job unit.
                                 Bounded, depth 32, past the earliest termination (cycle 24).
                                 The same task (and safe_idle) also runs one detector of a
                                 non-leader slot with free control messages, local requests,
                                 loads of any tag, aborts and work events. A record never
                                 outlives the next load, a load or failure of tag t keeps as
                                 sent only t - 1, a recorded t and a tag sent in that cycle, a
                                 failed descriptor becomes the loaded and aborted job, a send
                                 into a free entry 0 leaves entry 1 in place, the work count
                                 reads zero from the cycle after an abort starts, and no DONE
                                 pulse follows the first cycle of an abort.
``formal/term/term.sby`` live    Same, links never stall. Once both nodes are past a slot's
                                 second START pass and all its work is gone, that slot's
                                 termination is declared within 45 cycles. Links stay up.
                                 Bounded, depth 62.
``dv/unit/ring``                 Four ring ports and detectors on a ring, with a work stub per
                                 node and the true work known to the testbench
Assertions in ``sbg_term``       Stable output handshake, one token per instance, one ABORT per
                                 tag, an ABORT entering the buffer for the running job pulses
                                 ``remote_abort_o`` in the next cycle, ABORT queue
                                 overflow, one DONE at a time, token only after go, no DONE
                                 pulse after the first cycle of an abort, context tag
                                 unchanged while running, a record ends at the next load, the
                                 sent tags kept at a load or failure, the loaded tag of a
                                 failed descriptor, no shift from a free entry 0, work count
                                 zero in an abort
Assertions in ``sbg_term_work``  Count never below zero
===============================  ===============================================================

The testbench runs the cases below with the simulator's seed. Every job is
checked to end exactly once, by termination or by abort as intended, and a
termination is checked against the testbench's own count of items, roots,
queued REFs and REFs in flight. REFs carry a source and sequence number and
are checked in order at delivery.

The job unit stand-in moves the context tag to the next job 0 to 40 cycles
before each load, as the descriptor fetch does, keeps an aborted job's abort
high until that load, pulses the abort request for one cycle, and holds the
job active for 5 to 150 cycles after DONE, as the flush does. Every cycle it
also checks the following.

* The work count reads zero from the end of a reset to the first load.
* Each instance reports termination at most once per job.
* No instance sends a START for a tag after it has sent its own ABORT for it,
  or an ABORT for a tag after a START of a later one.
* Every message left with the credits its kind needs, and no instance sent two
  ABORTs for one job. At a load or failed descriptor of tag t, an instance's
  sent ABORTs stop counting except for t - 1, and for t if it left since the
  previous load or failure.
* A job that an ABORT reaches is aborting three cycles after the ABORT arrived
  on the link, and the ABORT leaves the instance within 24 cycles of its
  arrival unless the instance had already sent one for that tag.

* The first job loads in the first cycle that every link is up.
* 12 jobs with random work, REF share and credit delay, and a job with no work.
* For each instance, a job whose only work is one object that sends a REF to
  another owner and retires.
* An abort raised at each instance in turn, and at two at once.
* A descriptor failure at instance 2, with the ABORT passing the others
  before and after they load the tag.
* Instance 2 reset in mid-traffic, the other three aborted by the host while
  it is still in reset, then a clean job on all four.
* Instance 1 held in reset, so instance 0's egress link is down. A descriptor
  failure at instance 3 for a later tag sends an ABORT that instance 0 drops,
  and a job that instance 0 then loads aborts at once with the link down.
* Saturated REF traffic (every new REF remote, mark-bit units taking a REF in
  5% of cycles), with an abort raised at each instance in turn, two aborts at
  once, and instance 3 reset in mid-job with no host abort, after which the
  other three must abort by themselves.
* Instance 1 aborting under the same load while instance 0 is still marking,
  and instance 0 loading the next job in the cycle after its abort ends, four
  times. No ABORT may follow a START of a later job on a link.
* Instance 1 reset alone and released, then a clean job.
* A job without work run once with all four instances loaded in one cycle, to
  find the cycle at which instance 1 (then 2) takes DONE, and again with a
  CTRL abort at that instance from 6 cycles before to 10 cycles after it.
  Every instance must end each job.
* A CTRL abort at an instance whose work count is not zero, at each instance
  in turn. Every work count must read zero 2,000 cycles after the job ended.
* A job loaded at instances 0, 2 and 3 and aborted by instance 0, and loaded
  at instance 1 only after the ABORT has passed it, so instance 1 records the
  tag and aborts at the load. The 128 jobs after it must end cleanly, the last
  with the recorded tag plus 128.
* A job aborted by instance 2, 255 clean jobs, and the job with the same tag
  aborted by instance 2 again. Every instance must end it by abort.
* The same with the repeated tag loaded at instances 0, 2 and 3, aborted by
  instance 0, and loaded at instance 1 300 cycles later. Instance 1 must
  forward the ABORT and end the job by abort.
* 127 failed descriptors in a row at instance 3, each loaded and aborted at
  the others, then a clean job that instance 3 loads 100 cycles after the
  others, so that its START waits there.

Every case above runs in slot 0 with slot 1 idle. The cases below run both
slots, with every check above kept per slot and the credits checked in each
message's own channel. The testbench also checks that no own REF of a slot
leaves an instance before that slot's go START, and counts the cycles in
which both channels of a link are below three credits while own REFs wait
(a cover point, which must be hit).

* Both channels saturated: clean jobs in both slots at once, every new REF
  remote, mark-bit units taking a REF in 5% of cycles, three times.
* An abort in slot 0 at each instance in turn while slot 1's REFs fill its
  channel. Slot 1 must be declared once and never abort.
* Slot 0 aborted and then run clean to its end while slot 1 keeps running.
* Both slots aborting at once, at one instance and at two.
* Instance 2 reset with both slots marking, after which both slots must abort
  at every other instance, then clean jobs in both slots at once.
* The reset of a node dropped between two edges while it sends messages and
  returns credits in both slots.

10 Timing and area
==================

The figures below come from
``make -f tools/synth.mk build/synth/units/term/summary.txt`` at the slow
corner with the synthesis wire estimate, against the clock of 1,739 ps. The
two-slot budget of the detector is 2,200 cells.

=========  ===========  ==========
Figure     Release 1.0  Two slots
=========  ===========  ==========
Cells      1,397        2,794
Registers  278          556
Slack      +8 ps        +5 ps
=========  ===========  ==========

The two slots cost exactly twice the release 1.0 detector, because each keeps
its own 36-bit work count, REF count and token count. With the REF and token
counts cut to 7 bits the detector synthesizes to 2,067 cells and 382
registers with 24 ps to spare, 133 cells below its budget. Its latest path
then runs through a slot's work count. Before the cut it ran from a slot's
REF count through the token add to the token count.
