.. ============================================================================
.. term.rst : termination detector microarchitecture
.. ============================================================================

=====================
Termination detector
=====================

1 Design
========

The termination detector (``sbg_term``) keeps the instance's work count,
decides when the instance is passive, and runs the job's ring protocol: the
START barrier, the counting token, DONE and ABORT. Every control message it
receives is taken into a register at once, so a control message never waits
in the ring port's buffer. It sends fully formed messages through one output
register (``ctl_out_*``), which the ring port treats as own traffic. The ring
port takes each message into a register of its own whenever that register is
empty, so ``ctl_out_ready_i`` comes from a flop and no ready path crosses
between the two units.

The work counter is a separate module (``sbg_term_work``).

1.1 Ports
---------

The ports are those of ``u_term`` in ``sbg_top``. The table below lists them
by group.

========================  ===  ========================================================
Port                      Dir  Description
========================  ===  ========================================================
job_load_i, ctx_i         in   Job load pulse, job tag in ``ctx_i.tag``
job_active_i              in   Level from load until the completion record
job_abort_i               in   Level from the start of an abort until the next load
abort_req_i               in   Local abort cause, taken on its rising edge
ctl_out_*                 out  Control message to the ring port, registered ready
ctl_in_*                  in   Control message from the ring port, always taken
ref_sent_i, ref_recv_i    in   REF entered the egress queue, REF delivered here
egress_empty_i            in   No own REF queued
egress_quiet_i            in   No control message held in the ring port, and egress
                               credits back or the egress link down
ingest_idle_i             in   Roots read and SATB ring closed and drained
mem_rd_idle_i             in   No read tag in use
\*_inc_i, \*_dec_i        in   Work events of the units, 0 to 3 per cycle each
ref_go_o                  out  Own REFs may leave (second START pass seen)
done_o, declare_o         out  Pulse on termination (instance 0) or on DONE (others),
                               once per job
remote_abort_o            out  Pulse when an ABORT for the current job arrives, or
                               when a tag recorded as aborted is loaded
abort_drained_o           out  Own ABORT sent or dropped and egress quiet, in abort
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
1       The seven event inputs
2       Net delta, increments minus decrements, 5-bit signed (-12 to 9)
3       Count, ``Cfg.WorkWidth`` (36) bits
4       Zero flag
======  ==============================================================

The count never goes below zero, because every unit counts a child before its
parent retires, and an assertion checks this. A job load clears every stage.

The instance is passive when the zero flag is set and these terms have all
been high for the last five cycles, one more than the counter's latency: job
active and not aborting, second START pass seen, ``egress_empty_i``,
``ingest_idle_i`` and ``mem_rd_idle_i``. The extra cycle matters when a unit
reports its last event in the same cycle as a term rises (for example the last
root handed to the filter while ``ingest_idle_i`` rises). The zero flag then
already holds that event when the hold ends. A REF delivered to the instance
needs no hold, because it blackens the instance.

3 START barrier
===============

Instance 0 loads START (tag, first pass) into its START register at job load.
Every other instance takes START into its START register and sends it on once
it has loaded the same tag and is running. When the first pass returns,
instance 0 sets ``ref_go_o`` and sends START again with the flag set. Another
instance sets ``ref_go_o`` when it sends the second pass on. When the second
pass returns, instance 0 may start the first token round. Local marking starts
at load, and own REFs wait in the egress queue until ``ref_go_o``.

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
received. The count is kept modulo 2^36 (``Cfg.WorkWidth`` bits). The sum of a
white token equals the REFs in flight at the cut it describes, far fewer than
2^35, so a zero test modulo 2^36 is exact. The token carries the count
sign-extended into body bits 47:0.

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

6 ABORT
=======

A rising ``abort_req_i`` queues ABORT (``ctx_i.tag``) with this instance as
originator. When no job is active (a failed or rejected descriptor), the tag
is also recorded, so that a later START for it turns into ABORT here. An ABORT
from another originator is always queued to be sent on, and the originator
removes its own when it returns. When its tag is the running job's,
``remote_abort_o`` pulses. When its tag is newer than both the loaded and the
recorded tag, it becomes the recorded tag, and ``remote_abort_o`` pulses when
that tag is loaded. An older ABORT is only forwarded, which keeps a stale
ABORT from erasing a recorded newer one.

ABORTs wait in a queue of two tags per originator, older first, and a tag
already waiting is not queued again. The output register takes, in this
order: an ABORT, a DONE, a START ready to go, a token ready to go. An ABORT
therefore waits behind at most the message already in the output register,
which the ring port sends from there, and never behind a held START or
token. An assertion fires if a third tag from one originator arrives
while two wait.

``abort_drained_o`` is high during ``job_abort_i`` once no own ABORT is
requested, queued or in the output register, and ``egress_quiet_i`` is high,
which also means that the ring port holds no control message.
During an abort the ring port drops control messages that face a down egress
link, so an own ABORT that cannot be sent is dropped.

The egress credits come back only as the next instance takes the messages
already in its buffer. While that instance is still marking, it takes its own
REFs only as fast as its mark-bit unit accepts them, and the ABORT needs two
free slots there and then waits behind up to six messages. A neighbour stalled
on slow reads can therefore hold ``abort_drained_o`` low for longer than the
256-cycle record bound of the interface specification (section 8.4), although
every response of this instance has arrived.

7 Job load
==========

The job unit writes the next job's tag into ``ctx_i.tag`` when it starts the
descriptor fetch, before the load, while ``job_abort_i`` of an aborted job is
still high. The detector therefore keeps the loaded tag in its own register
(``loaded_tag_q``) and compares every message with it. It reads
``ctx_i.tag`` directly only in the load cycle and when a local abort request
arrives, which for a failed descriptor names a job that is never loaded. A
START for the next job that arrives during the fetch is newer than the loaded
tag and is held until the load, and an ABORT for it is recorded.

``job_abort_i`` may still be high in the cycle of the next ``job_load_i``. The
detector treats that cycle as belonging to the new job: a START or ABORT for
the new tag arriving in it is handled as for a running job, and the old
job's abort does not drop or convert it.

8 Ring protocol model
=====================

The ring protocol was checked with a Murphi model (``model/ring.m``) before
the RTL. It has three instances, two-slot buffers, credits, link-up and
sender-up levels, an egress queue of two REFs, START in two passes, the
counting token with colors, DONE, ABORT with queues per originator, two job
tags, and abstract work (one root at instance 0, two REFs per job, work
retiring at any time). A message that a state does not expect is an error. It
also allows one disturbance per run: a descriptor fault or a fault during
marking at any instance, or one reset of any instance during the first job,
after which the host aborts the others and starts the second job once every
link is up.

The properties are listed below.

===============================  ==============================================================
Property                         Form
===============================  ==============================================================
Credit loop                      Invariant: credits, returns in flight and buffered messages add
                                 up to the depth on an up link, a down link is empty
REF counts                       Invariant: with no fault or reset, the sum of sent minus
                                 received equals the REFs queued or on a link
Order                            Assertion at delivery: per source and destination a sequence bit
                                 matches, so no REF is lost, doubled or reordered, except after
                                 a REF of the job was dropped while passing an instance that
                                 had aborted it
Termination safety               Assertion at the declaration: no work, queued REF or REF on a
                                 link for the job
Termination bound                Assertion: once all is idle, at most two token rounds come back
                                 without a declaration
Progress                         No deadlock, and from every state both jobs can finish on every
                                 instance (liveness), which covers aborts completing
===============================  ==============================================================

A REF passing an instance whose job is aborted and not yet followed by a load
is dropped, as in the ring port. ``make model`` explores 2.7 million states in
about 100 s on 8 threads. To stay
under five minutes the model leaves out local work items, gives roots only to
instance 0, and returns credits in the same step as the slot is freed, except
the full depth returned when a link comes up. The ``rumur`` command is
``rumur --output build/<dir>/ring.c model/ring.m``, compiled with
``cc -O2 -mcx16 ... -lpthread``.

8.1 Findings
------------

Every rule below was decided because the model (or, where named, the
testbench) produced a counterexample. The testbench repeats each case.

===  ==============================================================  =============================================
No.  Counterexample                                                  Rule
===  ==============================================================  =============================================
1    A START held at an instance that never loads its tag blocks     A newer START replaces a held one, a load
     the next job's START                                            drops an older one
2    An instance records a newer aborted tag, then its own abort     The own aborted job is kept as a flag, not in
     of the current job overwrites the record                        the recorded tag
3    A stale ABORT overwrites a recorded newer tag                   Only a newer tag is recorded
4    A START arrives after the instance aborted that tag             It turns into ABORT, it is not held
5    ABORTs of two jobs from one originator wait at one instance     Two tags per originator, sent older first
6    A descriptor fault ABORT is dropped on a link that is down      Control messages wait for the link except
     after a reset, and the next job hangs                           during an abort, and the host starts the
                                                                     next job only once every link is up
7    START sent right after reset before the links are up is lost    As rule 6 (found by the testbench)
     (testbench, first cycle after reset)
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
===  ==============================================================  =============================================

The model does not show the need for the two-credit rule, because two REFs
per job cannot fill every buffer of the ring. It does not show the need for
the second START pass either, because only instance 0 has roots in it. It
also lets a reset instance come back at any time, so it does not check that
an abort completes while a neighbour stays in reset. The testbench covers
that case.

9 Verification
==============

The proofs and the testbench are listed below.

===============================  ===============================================================
Check                            Scope
===============================  ===============================================================
``formal/term/term.sby`` safe    Two detectors on one-slot control links that may stall, abstract
                                 work (one root each, items that retire, create a local child or
                                 a REF to the other node, two creations in all). Termination is
                                 never declared, and no DONE is taken, while any item, root,
                                 queued REF or REF in flight exists. Bounded, depth 32,
                                 past the earliest termination (cycle 24).
``formal/term/term.sby`` live    Same, links never stall. Once both nodes are past the second
                                 START pass and all work is gone, termination is declared within
                                 45 cycles. Bounded, depth 62.
``dv/unit/ring``                 Four ring ports and detectors on a ring, with a work stub per
                                 node and the true work known to the testbench
Assertions in ``sbg_term``       Stable output handshake, one token per instance, ABORT queue
                                 overflow, one DONE at a time, token only after go, no
                                 declaration during an abort, context tag unchanged while
                                 running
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
* No instance sends a START for a tag after it has sent its own ABORT for it.

* The first job loads in the first cycle after reset.
* 12 jobs with random work, REF share and credit delay, and a job with no work.
* For each instance, a job whose only work is one object that sends a REF to
  another owner and retires.
* An abort raised at each instance in turn, and at two at once.
* A descriptor failure at instance 2, with the ABORT passing the others
  before and after they load the tag.
* Instance 2 reset in mid-traffic, the other three aborted by the host while
  it is still in reset, then a clean job on all four.
* Instance 0 aborting while its START still waits behind a forwarded ABORT
  (instance 1 held in reset, so the egress link is down, and a descriptor
  failure at instance 3 for a later tag), then a clean job.
* Instance 1 reset alone and released, then a clean job.
