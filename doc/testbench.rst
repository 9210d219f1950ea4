.. ============================================================================
.. testbench.rst : four-instance top-level testbench
.. ============================================================================

==========================
Shannonbridge-GC testbench
==========================

1 Structure
===========

The top-level testbench ``tb_top`` runs four ``sbg_top`` instances on the
ring, each with its instance strap, its own reset, an AXI4 memory model and an
AXI4-Lite register driver. The four memory models share one sparse memory, so
the instances see one device memory, as on the chip. Two host models, one per
job slot, program their slot's window and rings, run the jobs of their part of
a test case and check every completion of their slot. They share the register
drivers, and host 0 alone drives the resets. All instances share one clock,
and the time unit is free. The run passes once both hosts have finished with
no failed check.

The files of the testbench are listed below, in compile order.

=======================  ==================================================================
File                     Contents
=======================  ==================================================================
sbg_tb_pkg.sv            Shared memory, access ranges, fault injection, case file parser
sbg_axil_master.sv       Register port driver (an interface with read and write tasks)
sbg_axi_mem.sv           AXI4 slave memory model and master protocol checks
sbg_host.sv              Host model of one slot, mutator, completion checks, directed tests,
                         measurements
sbg_cover_inst.sv        Cover points of one instance, and the range guard assertions
sbg_cover_ring.sv        Cover points of termination rounds, one instance per slot
sbg_cover_disc.sv        Cover points of discovery list and header writes, at the ports
sbg_perf_inst.sv         Read tag, MSHR, bitmap miss and stack counts of one instance
tb_top.sv                Instances, ring wiring, ring, termination, spill and descriptor
                         fetch monitors
=======================  ==================================================================

The file list ``dv/tb/tb.f`` holds only these files. The RTL list of the
simulation build is given ahead of it.

2 Running a case
================

A case is a folder made by the case generator, holding ``mem.hex`` and
``case.txt`` in the test case format for host 0, and for a case with a job in
slot 1 a subfolder ``slot1`` holding the same for host 1. A case of release 1.0
has no subfolder, so host 1 only programs its window and stays idle. Each host
loads its memory image, runs every job block of its ``case.txt`` in order, and
the testbench prints ``TEST PASSED`` when both have finished and no check
failed. Any failed check calls ``$error``, and a hang ends in a watchdog
``$fatal``, so the exit code is the verdict.

The plusargs are listed below.

===================  ========================================================================
Plusarg              Effect
===================  ========================================================================
+case=DIR            Case folder (required)
+test=NAME           Directed test of host 0 on its first job block, or a phase test (section 6)
+slot1_test=NAME     The same for host 1
+measure             Fixed 120-cycle memory without backpressure, measurements and targets
                     of slot 0
+measure=report      The same without the targets
+measure=latency     The same with the termination latency target only
+slot1_measure=...   The same for slot 1, with the same three forms
+write_cycles=N      Write response latency of the fixed mode (default 120)
+watchdog=N          Cycles a job block may run (default 2,000,000)
+interleave          Read bursts of different IDs may interleave beat by beat
+reset_inst=N        Instance reset by ``reset_mid``, ``reset_mid_cycle``, ``reset_first_cycle``,
                     ``reset_indices``, ``reset_held``, ``reset_token``,
                     ``reset_between_edges``, ``reset_short``, ``reset_pulse_access``,
                     ``reset_late_low``, ``reset_valid_axi`` and ``reset_valid_lite`` (host 0
                     only)
+reset_width=N       Clock periods that ``reset_short`` (default 1) and ``reset_pulse_access``
                     (default 0, a pulse that no edge sees) hold the reset low, and that
                     ``reset_late_low`` holds its second low (default 0, a low that ends
                     before the next rising edge)
+hold_channel=NAME   Request channel whose ready ``reset_valid_axi`` holds low: ``ar``, ``aw``
                     or ``w`` (drawn from the seed when not given)
+abort_inst=N        Instance aborted by an ``abort_busy`` test (the first of two) or by
                     ``abort_done``
+fault_inst=N        Instance whose descriptor or record write fails, that gets the CTRL
                     abort in ``abort_after_done``, or whose SATB entry comes late in
                     ``satb_after_close``
+late_cycles=N       Cycles from the close to the late SATB entry of ``satb_after_close``
                     (default 0)
+fixed_timing        Fixed 120-cycle memory without backpressure, with no measurement
+fault_skip=N        Most reads of the range passed over by a read fault test (section 3.2)
+wfault_skip=N       Most writes passed over by a write fault test of the mark phase
+rfault_inst=N       Read fault tests fault only a read of instance N, and count only its
                     reads as passed over
+rfault_first_beat   A faulted two-beat read is faulted on its first beat alone
+late_write_slot=S   Writes to slot S's memory answered 1,500 to 2,500 cycles after their
                     data, and AW and W ready always high (section 3.1)
+late_write_min=N,   Bounds of those late responses
+late_write_max=N
+read_min=N,         Read latency of the random mode drawn from N to M cycles instead
+read_max=M
+bitmap_read_min=N,  The same for reads of a bitmap range, ahead of ``+read_min``
+bitmap_read_max=M
+disc_dump=FILE      File to which the host appends the results of each discovering job
                     (section 11.2)
+trace_memory        Print every AR, AW and B transfer
+trace_ring          Print every ring message
===================  ========================================================================

Without ``+reset_inst``, ``+abort_inst`` or ``+fault_inst`` the instance is
drawn from the simulator's seed.

3 Memory model
==============

3.1 Timing
----------

Each instance has its own slave model (``sbg_axi_mem``) on the shared memory.
Read data is taken from memory when its beat is presented. A write lands in
memory when its B response is taken, so a read issued too early would miss it.
The model resets with its instance and drops every request it holds. From the
fall of the reset it drives ``rvalid`` and ``bvalid`` low and draws its AR, AW
and W readies at random at every edge, which AXI allows in reset, so the
instance also meets a ready high against a valid that its port holds low. It
takes no transfer at an edge with the reset low.

The two timing modes are listed below.

===================  ============================================  ==================
Item                 Random mode (default)                         Fixed mode
===================  ============================================  ==================
AR, AW, W ready      High three cycles in four, plus a stall of    Always high
                     8 to 40 cycles with probability 1/64
Read latency         6 to 150 cycles, and 160 to 400 for one       120 cycles from AR
                     read in 20                                    to the first beat
R and B gaps         Beat or response withheld one cycle in four   None
Write response       1 to 40 cycles, and 60 to 200 for one         120 cycles, or
                     write in 16                                   ``+write_cycles``
Read order           Random among the reads that are due, in       Oldest first
                     order within an ID
===================  ============================================  ==================

A two-beat read is sent without other beats between its two, unless
``+interleave`` is given. The latency plusargs of section 2 replace the read
latency of the random mode, for bitmap reads or for all reads, and answer the
writes of one slot late. Write responses stay in order, so a write of the
other slot waits behind a late one. The ``abort_busy`` and ``reset_held`` tests slow the
reads of one instance to 1,200 to 1,240 cycles for the disturbed job, whatever
the mode.

3.2 Faults
----------

A read beat returns SLVERR, DECERR or poison when its 32-byte address is in
the injection table. The table holds the ``inject`` lines of the current job
block, and it is cleared after the block. The heap fault tests instead fault
every beat of one heap read, chosen as the first heap read after a random
count of 0 to 12 others.

The ``abort_busy`` tests with a read fault fault the next beat delivered to the
aborting instance, other than a descriptor beat, once the test asks for it.

The read fault tests fault one read of a chosen range, the first one after a
random count of other reads of that range, on whichever instance makes it, or
on the instance given by ``+rfault_inst``. Only that instance's read is
faulted, because another instance may read the same live-byte or heap line. A two-beat read is faulted on its first beat, its
second or both, and SLVERR or DECERR is drawn from the seed. Poison sets
``ruser`` with an OKAY response. The ranges and the counts, which
``+fault_skip`` can change, are listed below.

===============  ===============  =====================
Range            Test suffix      Reads passed over
===============  ===============  =====================
Root array       ``root``         0 to 3
SATB ring        ``satb_ring``    0 to 3
SATB buffers     ``satb``         0 to 40
Bitmap           ``bitmap``       0 to 60
Spill area       ``spill``        0 to 40
Live-byte table  ``live``         0 to 60
===============  ===============  =====================

The write fault tests answer chosen writes with SLVERR or DECERR (drawn from
the seed). The memory model picks a write when its address is taken: the first
writes of one range, after a random count of others, on one instance or on
whichever instance writes that range first. A test can ask for writes made
before or after DONE reached the instance, as seen on its ``obs_term_o``. A
failed write does not land in memory, and its strobed bytes are left out of the
memory comparison of that block.

3.3 Checks on the master
------------------------

The memory model checks the following on every request of its instance.

* Valid is held until ready, and the payload is stable while it waits.
* ``arlen`` and ``awlen`` are 0 or 1, the size is 5, the burst is INCR, and
  the address is aligned to the transfer size.
* ``awid`` is 0, the cache field is 0011 and the protection field is 000.
* ``wlast`` is set on exactly the last beat of each write.
* Request fields, strobes and ``wlast`` carry no X or Z.
* No more than 8 writes are outstanding, counted from the AW transfer to the B
  transfer.
* No read is accepted while a write to the same 64-byte line is outstanding.
* The port carries no slot, so every access is given to the slot whose memory
  it hits (section 8.1). The whole access lies in that slot's window as the
  host programmed it on the instance.
* Every read touches one of the read ranges of that slot's job, and every
  strobed byte of a write lies in one of its write ranges (table below). A
  descriptor of one host that points into the other host's memory therefore
  fails on its first access, unless the block rejects it first.
* The completion record of a slot is written with no read or write of that
  slot outstanding at the instance. The other slot's accesses may go on.
* Before the START of a slot's job with the second-pass flag has reached the
  instance on its ingress link (for instance 0, before the first pass is back),
  the instance reads nothing of that slot but its descriptor, because a slot's
  work starts at its go.
* Once DONE of a slot's job has reached the instance (its ``obs_term_o``
  pulse), it reads no SATB ring entry and no SATB buffer of that slot, because
  the ring is drained before the instance can be passive.
* After the AW of a slot's completion record, the instance makes no other read
  or write of that slot until the host prepares the slot's next job. A late
  write-back of the slot's lines would otherwise land in the bitmap of the
  host's next job.
* No valid, ``rready`` or ``bready`` is high at a rising edge from the third
  after the reset falls for as long as it stays low, and ``rready`` and
  ``bready`` are high at every rising edge from the sixth after the reset
  rises. The model is in reset from the fall and takes nothing that the
  instance drives then. The valids and readies are also checked at every edge
  with the reset low by the reset valid check (section 5).

A read may cover bytes beside its range because it is aligned to its size, so
a read passes when it overlaps a range. The ranges of an instance are set by
the host from the descriptor it wrote, as listed below.

===============  ===========================================  ======  =====
Range            Extent                                       Read    Write
===============  ===========================================  ======  =====
Job ring         16 slots of 64 bytes                         yes     no
Completion ring  16 slots of 32 bytes                         no      yes
SATB ring        256 slots of 16 bytes                        yes     no
Heap             Device base, heap limit bytes                yes     no
Bitmap           ``ceil(limit / 8192) * 64`` bytes            yes     yes
Live-byte table  ``ceil(limit / 2^20) * 4`` rounded up to 64  yes     yes
Spill area       Spill blocks times 64 bytes                  yes     yes
Root array       Root count times the reference size          yes     no
SATB window      As programmed                                yes     no
===============  ===========================================  ======  =====

An instance whose descriptor is expected to be rejected or to fault gets only
the three ring ranges, because it must make no other access. One expected to
fail the window check gets its job ring and completion ring only when both
lie in the window, and no range otherwise.

4 Host model
============

4.1 Start-up
------------

Host 0 holds all four resets for eight cycles and releases them one by one
in a random order, a few cycles apart. Each host then programs each instance
in its own page: it checks ID and INSTANCE in its page and in the management
page, writes its slot's window in the management page and reads it back, and
writes the ring bases and sizes of its memory map, the SATB window,
IRQ_ENABLE, CPL_CONS, JOB_CONS and JOB_PROD, and reads back JOB_CONS and
JOB_BASE_LO. The window's low words are written with bits 11:0 set, which
must read back as zero. Host 0 also checks that a write and a read of page 3,
of an unlisted offset of the management page and of one of its own page get
SLVERR. Before each block a host reads back its ring bases, which the other
host's writes to its own page must have left alone.

The two synchronizer flops of the reset synchronizer have no reset, so the
internal reset of each instance is unknown until the second rising edge with
its reset low, and the assertions of the RTL would fire at the first edges.
``tb_top`` therefore turns assertions off at time 0 and on again after three
rising edges with every reset low, once the first reset has taken effect in
every instance.

The register driver (``sbg_axil_master``) starts the address and data of a
write each after a random delay of 0 to 2 cycles, so either may come first,
and delays ``bready`` and ``rready`` the same way. The protection fields carry
random values, which the block ignores. The driver gives up an access that a
reset of its instance cuts short, and fails the run if a ready or response
valid of the port is high at a rising edge from the third after the reset
falls for as long as it stays low. Its valids fall with the reset, also
between edges, and its ``bready`` and ``rready`` are drawn at random at the
fall and at every edge in reset and are low again from the first edge after
it. A test can hold both readies low until the next reset. Both hosts share
the driver of each port, one access of each direction at a time, and each
access first drives every valid of its direction low, and its ready too when
the reset is high, because a host process disabled in the middle of an access
leaves its levels behind (a ``bready`` left high let the next write's
one-cycle response pass unseen). A host disables its processes only between
its accesses.

4.2 Job block
-------------

A job block runs in the steps below, for all four instances in step.

1. Wait for the block's start point in the other slot (section 8.2), then
   apply the ``zero`` and ``poke`` lines and the ``inject`` lines, and write
   the slot's window on every instance if the block changes it.
2. Write each descriptor into its job ring slot (sequence index mod 16), and
   set the instance's access ranges.
3. Write SATB_CTRL to 0 and SATB_PROD to 0, and the SATB window if it changed.
4. Ring the four doorbells together (JOB_PROD = sequence index + 1), or only
   those the block names (section 8.2).
5. Hand over each instance's SATB buffers after random delays of up to 120
   cycles, by writing the ring entry and then SATB_PROD, while the instance's
   mutator thread runs its program (section 4.5). The host waits on SATB_CONS
   when the ring is full. Once both are done it sets SATB_CTRL.closed, after a
   random delay of up to 80 cycles or during a spill.
6. Wait for each interrupt of the slot, read and check the record, clear
   IRQ_STATUS and advance CPL_CONS. When the slot's completion ring lies
   outside its window, no record may be written: the host reads LAST_STATUS,
   STATUS, the counters and FAULT instead, checks that CPL_PROD stayed and
   JOB_CONS advanced, and leaves CPL_CONS.
7. Check the expected outcome and compare memory with each check file.

Step 5 runs alongside step 6. The host keeps the sequence index and
completion consumer index of each instance itself, so ring wrap is exercised
by any case with more than 16 blocks.

A block may give its sequence index (``seq``). The host then writes JOB_CONS
before JOB_PROD with the doorbells, as a host may between jobs, and the later
blocks count on from that index. The cases jump forward by fewer than 128
tags at a time, so each new tag lies ahead of the one last loaded. A block may
also be run several times in a row (``repeat``), so a case can reach a tag
again after 256 jobs.

4.3 Completion checks
---------------------

The checks made on each completion are listed below.

==========================  ==================================================================
Item                        Check
==========================  ==================================================================
Interrupt                   Rises only after the B response of the record's write
Record status               One of the allowed statuses
Bitmap valid                Set exactly when the status is OK
Tag                         Bits 7:0 of the job's sequence index
Objects and bytes           Equal to the expected values (status OK, or a rejected descriptor)
Bad references              Within the expected range (status OK)
Fault address               One of the listed values, else 0, and 0 exactly when the
                            bad-reference count is 0 (status OK)
Spill count                 Not checked against the case, equal to CNT_SPILLS
Registers                   CNT_*, FAULT, LAST_STATUS equal the record, STATUS shows no job,
                            no abort and the record's tag, CPL_PROD and JOB_CONS have advanced
Work count                  ``obs_work_idle_o`` of the slot high within 8 cycles of the
                            interrupt's rise, whatever the status
Interrupt clear             Low two cycles after the IRQ_STATUS write response
Abort bound                 Record issued within 256 cycles (section 4.4)
Memory                      Every word of each check file, bit for bit
==========================  ==================================================================

4.4 Abort bound
---------------

For every record whose status is not OK, the bound is measured at the ports of
the instance. It starts at the latest of the three events below and ends at the
first cycle in which the record's AW is valid, so a stall of the memory model's
``awready`` does not count. The difference must be at most 256 cycles.

==================  ==========================================================================
Event               Cycle
==================  ==========================================================================
Last response       The last R beat or B response of the instance before the record
Completion ring     The CPL_CONS write that left the ring with room, when it had been full
Cause of the abort  HOST_ABORT: the CTRL write. REMOTE_ABORT: the ABORT's arrival on the
                    ingress link. LINK_DOWN: the fall of ``ring_in_up`` or
                    ``ring_out_link_up``. Other statuses have no cause at the ports.
==================  ==========================================================================

A register write is timed from the cycle in which both of its channels have
been taken. A response after the cause was outstanding at the abort, and the
cause stands in for the last response when none was outstanding. Each check
prints its figure, and the run prints the largest as ``MEASURE abort_latency``.

4.5 Mutator
-----------

Each instance has a mutator thread in the host, which runs a program written by
the case generator into ``case.txt``. The generator plans the program on the
snapshot heap, so it knows the old value of every store and the SATB log that
the stores leave. The reference model then marks the snapshot from the roots,
the case's SATB buffers and that log. A thread stores only null, a reference to
an object marked in the snapshot, or a reference to an object that it has
allocated itself above TAMS, and each slot below TAMS is written by one thread
only, so the log does not depend on timing.

A store is a barrier store. The thread reads the slot from memory and fails
the run when the value differs from the planned old value. It writes a
non-null old value into the next entry of its log buffer, and then writes the
new value. A full log buffer is handed over on the instance's own SATB ring,
through the same path as the case's buffers, so both share the ring and its
wrap. The commands of a thread are listed below. Numbers are hexadecimal, and
addresses are device addresses.

===========================================  ==================================================
Command                                      Action
===========================================  ==================================================
``mut <i> wait_marks <n>``                   Wait until ``obs_mark_o`` has pulsed n times over
                                             the four instances since the doorbells
``mut <i> wait_cycles <n>``                  Wait n cycles
``mut <i> wait_idle <n>``                    Wait until ``obs_work_idle_o`` of every instance
                                             has been high for n cycles in a row
``mut <i> wait_read <addr>``                 Wait until any instance has read the 64-byte line
                                             of addr, and log the cycle of that read
``mut <i> alloc <addr> <w0> <w1>``           Write a new object's header and length words
``mut <i> store <addr> <size> <old> <new>``  Barrier store of a 4- or 8-byte slot, with the old
``<log>``                                    value logged at log (0 when the old value is null)
``mut <i> hand <addr> <count>``              Hand over a log buffer on the instance's ring
``mut <i> close <when>``                     Close the ring in a spill (1) instead of after a
                                             random delay (0)
``mut <i> get <addr> <size> <value> <log>``  The program gets a referent: the thread reads the
                                             slot, fails on a value other than the planned one,
                                             and writes it into the log entry at log
``mut <i> stamp <addr> <old> <new>``         An aligned 8-byte store of a timestamp, checked
                                             against the planned old value and not logged
===========================================  ==================================================

A close in a spill waits until at least two spill writes of the instance await
their B response, or one after 2,000 cycles, and then writes SATB_CTRL with no
random delay. The host samples the count of outstanding spill writes in the
cycle that the write is accepted on both channels and logs it, and the run
fails when it is zero. The count is kept by a monitor in ``tb_top`` from the AW
and B transfers of the instance, because its writes return in order. Each
thread logs its stores, its logged values, the buffers handed over and the
passes round the ring.

The generator takes the program from the ``mutate`` field of the case's last
job block. Its parameters are listed below.

===============  ===================================================================
Parameter        Meaning
===============  ===================================================================
seed             Seed of the plan
threads          Instances that run a mutator (default all four)
stores           Stores spread over the threads
weights          Share of the stores per thread
targets          Weights of null, snapshot and new-object values
new_objects      New objects per thread, reference arrays of four slots
new_stores       Share of a thread's stores that go into its new objects
buffer           Entries per log buffer
gap              Lowest and highest cycles between two stores
start_marks      Marks seen before the first store
scan_stores      Stores into the longest reference array, from the read of its header
                 line, followed by a wait on the line of its last element
close            Instance whose ring is closed in a spill, once a number of marks has
                 been seen, or once every instance has been idle for a number of cycles
===============  ===================================================================

The bad-reference bounds are relaxed for mutated slots as the specification's
marking rules under mutation give, and objects, bytes, the bitmap and the
live-byte table are compared exactly.

5 Ring and termination monitors
===============================

The monitors of ``tb_top`` watch the four links, the activity outputs and the
timing of every output. The checks are listed below.

===========================  ====================================================================
Check                        Rule
===========================  ====================================================================
Credits                      Counted per channel, the channel being the message's slot bit. A
                             message is sent only with a credit of its channel counted from the
                             receiver's pulses on that channel's line since link-up rose, and no
                             more than 6 are returned on a channel
Last credit                  The sender holds at least 1 credit of the channel for ABORT, 2 for a
                             REF passing through and 3 for any other message. A pulse in the
                             cycle of the message counts.
Full credits                 Every sender holds 6 credits of the slot's channel before the
                             doorbells of the slot's block, within 256 cycles of the call, also
                             while the other slot runs a job
Pass-through order           A REF that an instance forwards came in on its ingress link, and
                             REFs of one source and channel leave in the order in which they came
                             in. A REF may be dropped on the way.
One ABORT per tag            No instance sends a second ABORT for one tag on one channel until it
                             is reset or the host starts the tag's next job
Link down                    No message two cycles or more after link-up fell
Unknown bits                 No X or Z in a message
Message type                 Only REF, START, TOKEN, DONE and ABORT
REF routing                  A REF never passes its destination or returns to its source
REF after the barrier        An instance sends its own REF of a slot only after START of that
                             slot with the second-pass flag has reached it (instance 0: after
                             the first pass is back)
Reset                        From the fourth rising edge after the reset falls for as long as it
                             stays low: the ring outputs and both credit lines low, both
                             ``irq_o`` bits low, and the activity outputs at their reset values
                             (``obs_work_idle_o`` high, the others low)
Reset valid                  The ten handshakes of the AXI4 and register ports are 0, not X, at
                             every rising edge with the reset low, from time 0 on and so also at
                             power-up, and at the first four rising edges after the reset rises.
                             A pulse that no edge sees is followed by the same four edges (the
                             reset valid check). They are the valids ``m_axi_arvalid_o``,
                             ``m_axi_awvalid_o``, ``m_axi_wvalid_o``, ``s_axil_bvalid_o`` and
                             ``s_axil_rvalid_o``, and the readies ``s_axil_awready_o``,
                             ``s_axil_wready_o``, ``s_axil_arready_o``, ``m_axi_bready_o`` and
                             ``m_axi_rready_o``.
Output edges                 From the first reset on, every output of every instance changes only
                             in the time step of a rising edge of the clock (the edge check). The
                             ten handshakes of the reset valid check may also fall to 0 in the
                             time step in which the reset of their instance falls.
Termination                  Per slot, at the first pulse of the slot's bit of ``obs_term_o`` at
                             instance 0: the slot's ``obs_work_idle_o`` bit high at every
                             instance, every REF of the slot's job delivered to its owner's link,
                             every SATB ring of the slot closed, and no read of the slot
                             outstanding at any instance
After termination            No pulse of the slot's ``obs_mark_o`` bit until its block ends
===========================  ====================================================================

6 Directed tests
================

A directed test disturbs the first job block of the case. After a test that
aborts that block, the memory is restored to its state before the block, and
every block of the case then runs normally with its expected outcome, so each
such test also covers a job after an aborted one. The tests are listed below.

======================  ================================================================================
Test                    Stimulus and expected outcome
======================  ================================================================================
backpressure            Random timing on every channel. This is the default.
reset_mid               Once a third of the expected objects are marked, one instance is reset. Both
                        neighbours must see a link fall within 32 cycles. After 64 more cycles the
                        other three must show no job or an aborting one in STATUS, and then get a CTRL
                        abort, which must change no status. The neighbours complete with LINK_DOWN and
                        the third with REMOTE_ABORT (section 6.3), fault 0, within the abort bound.
                        After the reset the host programs the instance, waits 64 cycles and checks
                        all links up with 6 credits on its channel idle. For the next job it writes
                        the descriptor, JOB_CONS and then JOB_PROD.
reset_mid_cycle         As reset_mid, with ``rst_ni`` of the instance falling late in a cycle in which
                        it sends a message on its egress link, shortly before the next rising edge.
                        The outcomes are those of reset_mid, and no output of the instance may
                        change before that edge (section 5).
reset_valid_axi         As reset_mid, with the memory model holding one request ready of the instance
                        low once a third of the objects are marked: AR, AW, or W from the second beat
                        of a burst, as ``+hold_channel`` selects. After the instance has presented the
                        valid against it at 1 to 6 rising edges, ``rst_ni`` falls 0.6 of a period
                        after the last of them. The run fails unless the valid is still high and its
                        ready low at the fall. The test runs on ``random_regions_64``, whose instances
                        write bitmap lines back as two-beat bursts while they mark.
reset_valid_lite        As reset_mid, with the register driver's ``bready`` and ``rready`` held low and
                        three writes (IRQ_ENABLE and CPL_CONS with their values) and three reads (ID,
                        INSTANCE and STATUS) started on the instance 2 to 5 cycles before ``rst_ni``
                        falls, 0.6 of a period after an edge. The driver carries one access of each
                        direction at a time, so the first write and read reach the port and the others
                        wait in the driver. The run fails unless ``s_axil_bvalid_o`` or
                        ``s_axil_rvalid_o`` is high at the fall. Every access ends without a
                        response.
abort_spill             At the first spill write of any instance, a CTRL abort to that instance. It
                        completes with HOST_ABORT and the others with REMOTE_ABORT.
slverr_desc             SLVERR on both beats of one instance's descriptor. It completes with DESC_FAULT,
                        the descriptor address as fault and zero counts. The others complete with
                        REMOTE_ABORT.
poison_desc             As slverr_desc, with poisoned data.
bad_desc                One instance's descriptor breaks one rule (a reserved bit, a zero limit, TAMS
                        above the limit or a misaligned bitmap base). It completes with BAD_DESC and
                        the others with REMOTE_ABORT.
slverr_heap             SLVERR on one heap read. That instance completes with AXI_ERROR and the address
                        of a faulted beat, the others with REMOTE_ABORT.
poison_heap             As slverr_heap, with poisoned data and status POISON.
reset_first_cycle       One instance is reset before the first block. In the first cycle after its
                        reset rises, the host starts a read of ID and a write of JOB_CONS on it and the
                        doorbells of the other three. It then programs the instance and rings its
                        doorbell. The block must complete as the case expects.
rfault_<range>          SLVERR or DECERR on one read of the range (section 3.2). That instance
                        completes with AXI_ERROR and the address of the read or of a faulted beat as
                        fault. Its ABORT reaches every other instance, which completes with
                        REMOTE_ABORT.
rpoison_<range>         As rfault_<range>, with poisoned data and status POISON.
wfault_bitmap_mark      A write error on a bitmap line write-back made before DONE. That instance
                        completes with AXI_ERROR and the write's address as fault. Each other instance
                        completes with REMOTE_ABORT, or with OK and its expected counts when DONE
                        reached it before the ABORT. When the failed response arrives before DONE
                        reaches that instance, its ABORT must reach every other instance, and when it
                        arrives after DONE, no ABORT may cross any link and the instance must report
                        the counts of the case. Within 4 cycles of DONE either is accepted.
wfault_live_mark        As wfault_bitmap_mark, on a live-byte write-back.
wfault_spill            As wfault_bitmap_mark, on a spill block write.
wfault_bitmap_flush     A write error on the first two bitmap writes of one instance after DONE. It
                        completes with AXI_ERROR, the first one's address as fault and the counts of
                        the case, because its mark was complete. The others complete with OK, no
                        ABORT crosses any link, and memory matches the check file except the failed
                        writes, so every other write of the flush landed.
wfault_live_flush       As wfault_bitmap_flush, on live-byte writes.
wfault_record           A write error on one instance's completion record. The interrupt rises after
                        its response, LAST_STATUS reads AXI_ERROR with bitmap valid clear, FAULT holds
                        the record address, CPL_PROD and JOB_CONS advance, and CNT_OBJECTS and
                        CNT_BYTES hold the expected counts. The others complete with OK, and no ABORT
                        crosses any link.
abort_after_done        A CTRL abort to one instance a few cycles after DONE reached it. Every
                        instance completes with OK and no ABORT crosses any link.
abort_done              The block runs once with every doorbell and SATB close written in one
                        cycle under fixed timing, which gives the cycle at which the instance
                        named by ``+abort_inst`` (1 to 3) sees DONE. It then runs 17 times more
                        with a CTRL abort to that instance taken from 6 cycles before to 10
                        cycles after that cycle. Taken more than 4 cycles before DONE, the abort
                        gives HOST_ABORT. Taken more than 4 cycles after it, every instance
                        completes with OK and no ABORT crosses a link. In between either is
                        accepted, and the others follow the rule below for DONE and ABORT.
satb_after_close        The instance named by ``+fault_inst`` hands over its buffers, waits until
                        SATB_CONS has caught up and every instance has been idle for 64 cycles,
                        and closes its ring. ``+late_cycles`` later it hands over its last buffer
                        again as a new entry. Its references are marked anyway, so every
                        instance completes with the case's outcome whether the entry is read or
                        not, and the next block must run as the case expects. A read of the
                        entry after the record fails the checks of section 3.3.
abort_msg_after_done    A CTRL abort to instance 3 as instance 0 declares termination. When its ABORT
                        is sent, it must be forwarded round the ring, and an instance that held DONE
                        before the ABORT arrived completes with OK. The run fails when no instance
                        received the ABORT after DONE.
reset_indices           The first block runs, then one instance is reset and programmed. Before the
                        second block's doorbells the host writes its descriptor, JOB_CONS and then
                        JOB_PROD, both to the block's sequence index. The instance must read no job
                        ring slot but that one, and the block must complete as the case expects.
reset_between_edges     The first block runs, then ``rst_ni`` of one instance falls an eighth of a
                        period after a falling clock edge and rises an eighth later, so no rising
                        edge sees it low. Both links of the instance must go down at one end or the
                        other within 32 cycles (``ring_out_up`` or ``ring_out_link_up`` low at a
                        rising edge). The host then programs the instance as in reset_indices,
                        checks every link up with 6 credits on its channel after 64 cycles, and the
                        second block must complete as the case expects on all four instances.
reset_short             As reset_between_edges, with the reset held low for ``+reset_width`` clock
                        periods, so exactly that many rising edges see it.
reset_pulse_access      As reset_between_edges, with the reset held low for ``+reset_width`` clock
                        periods (default 0, a pulse that no edge sees). At the first rising edge
                        after the reset rises, as an interconnect that shares the reset would, the
                        host starts a write of SOFT_CLOCK_LO and a read of ID on the instance, and
                        right behind them a write of SOFT_CLOCK_HI and a read of INSTANCE in the
                        management page. Once both writes are answered, it reads both soft clock
                        words back. The written values are random and nonzero. Every access must be
                        answered OKAY with the expected data within 32 cycles of its start, or the
                        run ends with a fatal error that names the access. A port that takes the
                        first write and read before the internal reset is asserted never answers
                        them. The run also fails unless the valids of the first write and read are
                        high at the second edge after the rise. The log gives the edges after the
                        rise of the first AW, W and AR transfers and of each response.
reset_late_low          As reset_mid, with ``rst_ni`` of the instance held low for 3 to 6 rising edges
                        and raised between edges. It falls again 0.2 to 0.6 of a period after the
                        third rising edge after the rise and is held low for ``+reset_width``
                        periods, so the internal reset is released for one cycle while the
                        neighbours run their jobs. The run ends with a fatal error unless
                        the rising edges seen between the changes of ``rst_ni`` confirm this placing
                        and a neighbour has not yet started its record at the third edge after the
                        second fall. The ring outputs of the instance must be at their reset values
                        at every rising edge from the first rise to the fifth after the second rise,
                        except that third edge. The reset valid check must be armed at every rising
                        edge from the second fall to the fourth after the second rise. The next
                        instance's ``ring_in_link_up`` must be low at a rising edge after that third
                        edge and before both links are up again at both ends, which must happen
                        within 64 edges of the second rise and last four edges. The other three
                        complete as in reset_mid, and the instance is then programmed as in
                        reset_mid. The log gives the levels of both links at every rising edge from
                        the first rise until four edges after both are up.
======================  ================================================================================

The read and write fault tests also check that an aborted instance issues no
new read or write more than 16 cycles after its abort started, apart from its
completion record and descriptor reads. The abort starts with the faulted beat
or the failed write response of that instance, or, at another instance, when it
passes the job's ABORT on. The arrival of the ABORT is not used, because it
can wait in the ingress buffer behind REF messages for other instances. A
request counts from the first cycle of its valid. The interface
specification gives no figure for this delay, and the 16 cycles allow for
requests already on their way through the memory unit.

The outcome of an instance that sees both DONE and the job's ABORT is decided
by their order on its ingress link. For instance 0, which declares termination
itself, the two may be up to 4 cycles apart in either order and either outcome
is accepted.

6.1 Aborts named by the case
----------------------------

A block with an ``abort`` line has one instance aborted by CTRL. When every
doorbell is rung, the write is taken once the second START pass has reached
every instance, the block's delay has passed and the instance's
``obs_work_idle_o`` is low, so the job is aborted with work in hand. When the
block also has a ``ring`` line, the named instance is aborted 32 cycles after
the last descriptor beat of the rung instances. The others are rung once the
ABORT has reached each of them and the delay since the CTRL write has run
out, so they load a tag that they recorded from an ABORT.

The named instance completes with HOST_ABORT and every other with
REMOTE_ABORT, and its ABORT must reach every other instance. 2,000 cycles
after the last record, STATUS must show neither a job nor an abort at every
instance, and ``obs_work_idle_o`` of the slot must be high. The memory is then
restored for the next block.

6.2 Aborts in each job phase
----------------------------

The phase tests disturb every even job block of the case, and the odd blocks
run as the case expects, so each aborted job is followed by a normal one. Block
``2k`` gets a CTRL abort on instance ``k mod 4``. The write is started at a
delay after an event that the host sees at the ports, and the delay changes
from block to block. A monitor in ``tb_top`` takes the AR of the descriptor,
its last R beat and the first other read of the job from the instance's memory
port. The tests are listed below.

====================  =============================================  =============  ==================================
Test                  Event                                          Delay          Expected outcome
====================  =============================================  =============  ==================================
``abort_fetch``       Response to the instance's doorbell write      0 to 2 cycles  HOST_ABORT, or the case's outcome
                                                                                    when CTRL was taken before the
                                                                                    descriptor AR
``abort_fetch_data``  AR of the descriptor                           0 to 20        HOST_ABORT
                                                                     cycles
``abort_check``       Last beat of the descriptor                    0 to 5 cycles  HOST_ABORT
``abort_flush``       DONE at the instance                           0 to 15        The case's outcome
                                                                     cycles
``abort_record``      No response for 300 cycles after DONE, with    0 to 2 cycles  The case's outcome
                      the completion ring full (blocks 0, 4, 8),
                      or AW of the record (blocks 2, 6, 10)
====================  =============================================  =============  ==================================

The completion ring is held full by writing CPL_CONS back by the ring size
before the doorbells, as a host would leave it after 16 records not yet taken.
The host frees it again 8 times the delay after the CTRL write. An abort taken
within 4 cycles after DONE may give either outcome. When the instance
completes with HOST_ABORT, its ABORT must reach the next instance, and the
others follow the rule above for DONE and ABORT. When it completes with its
own outcome, no ABORT may cross any link. The host prints the cycle at which
both channels of the CTRL write were taken, with the events above, the DONE
and the record's AW.

6.3 Aborts and resets against a busy ring
-----------------------------------------

These tests run on the ``next_fan`` case, whose instances each send 640
references to the next one, except ``reset_token``. The instance after an
aborting or reset one gets slow reads, so its mark-bit unit waits and its
ingress buffer fills. The test waits until the sender has held at most two
credits for 40 cycles in a row, with its last 6 messages being REFs of its own,
so the buffer is as full as the sender's own REFs can make it, and then applies
the disturbance. The tests are listed below.

=========================  ==================================================================
Test                       Disturbance and expected outcome
=========================  ==================================================================
``abort_busy_ctrl``        CTRL abort of the instance. It completes with HOST_ABORT and the
                           others with REMOTE_ABORT.
``abort_busy_rfault``      SLVERR or DECERR on the next beat of the instance. It completes
                           with AXI_ERROR and the beat's or the read's address as fault.
``abort_busy_dual``        CTRL aborts of the instance and of the one two places on, each in
                           front of a busy instance. Each originator completes with
                           HOST_ABORT, or REMOTE_ABORT when the other's ABORT came first.
``abort_busy_dual_mixed``  A read fault on the second originator, and the CTRL abort of the
                           first written as the faulted beat is presented
``abort_reload_ctrl``,     As ``abort_busy_ctrl`` and ``abort_busy_rfault`` in one slot, with
``abort_reload_rfault``    every read of the other slot slowed to 1,200 to 1,240 cycles on
                           every instance for 200 to 600 cycles before the abort, so its
                           items hold the shared queues with this slot's items behind them.
                           The next job block of this slot follows at once, and the other
                           slot's reads run at the usual latency again 100 to 1,500 cycles
                           after that job has passed its go on every instance.
``abort_spill_both``       CTRL aborts of both slots written in one cycle, each to an
                           instance with spill writes of its slot in flight. Both complete
                           with HOST_ABORT there and REMOTE_ABORT elsewhere.
``reset_held``             Reset of the instance while the next one's buffer holds its REFs
``reset_token``            On ``hop_chain``: reset of the instance in the falling edge after a
                           REF to it came in on its ingress link, once the job's TOKEN has
                           left it
=========================  ==================================================================

After an ``abort_busy`` test, the instance after each originator must show an
aborting job, or none, in a STATUS read taken 5 cycles or more after the ABORT
arrived on its ingress link. Every ABORT must reach every other instance, and
each instance must stop issuing requests as for the read fault tests.

After a reset, the expected status of an instance is that of the first cause
seen at its ports, as below, and any cause within 4 cycles of the first is also
accepted. No instance may complete with OK unless it held DONE before the
reset.

=========================  ==================================================================
Cause                      Status
=========================  ==================================================================
A link falls (neighbours)  LINK_DOWN
The job's ABORT arrives    REMOTE_ABORT
CTRL write taken           HOST_ABORT
DONE before the reset      The case's outcome
=========================  ==================================================================

The host then programs the reset instance and checks every link up with 8
credits, and the block runs again normally on all four instances, compared
bit for bit with the check file.

7 Measurements
==============

With ``+measure`` the memory answers in a fixed 120 cycles with no
backpressure, and each job block prints the lines below.

=====================================  ===========================================================
Line                                   Meaning
=====================================  ===========================================================
``MEASURE throughput <i> <rate>``      ``obs_mark_o`` pulses of instance i per 1,000 cycles in the
                                       middle 80% of the job
``MEASURE throughput min <rate>``      Lowest of the four rates
``MEASURE cycles <cycles>``            Length of the job, from the last doorbell to the last record
``MEASURE term_latency <cycles>``      Cycles from the last rise of any ``obs_work_idle_o`` to the
                                       termination pulse of instance 0
=====================================  ===========================================================

Each instance's monitor (``sbg_perf_inst.sv``) prints the lines below over
the same middle 80% of the job, with its edges rounded to 128 cycles. It reads
internal signals by hierarchical reference and changes nothing in the design.

============================================  ==================================================
Line                                          Meaning
============================================  ==================================================
``MEASURE window <i> <cycles> <objects>``     Length of the window and objects marked in it
``MEASURE read_tags <i> <n>``                 Average read tags in use
``MEASURE read_tags_all_busy_pct <i> <p>``    Share of cycles with all 32 tags in use
``MEASURE scan_ingest_tags <i> <n>``          Average tags held by the scanner and ingest
``MEASURE mshrs_busy <i> <n>``                Average MSHRs in use
``MEASURE mshrs_all_busy_pct <i> <p>``        Share of cycles with all 8 MSHRs in use
``MEASURE mark_requests_per_object <i> <n>``  Test-and-set requests per object marked
``MEASURE bitmap_misses_per_object <i> <n>``  Bitmap cache misses per object marked
``MEASURE stack_spills <i> <n>``              Spill blocks written
``MEASURE stack_fills <i> <n>``               Fill blocks read
``MEASURE local_stall_pct <i> <p>``           Share of cycles with a filter request waiting at
                                              the mark-bit unit
``MEASURE ring_stall_pct <i> <p>``            Share of cycles with a ring REF waiting at the
                                              mark-bit unit
``MEASURE pop_wait_pct <i> <p>``              Share of cycles in which the scanner is ready
                                              for an entry and the stack has none
============================================  ==================================================

Every run with a record that is not OK also prints ``MEASURE abort_latency
<cycles>``, the largest figure of the abort bound (section 4.4) in the run,
whatever the timing mode. Every line of slot 1's host carries ``slot1`` after
``MEASURE``, and the counts of both hosts are per slot. The monitors of
``sbg_perf_inst.sv`` count both slots together.

The performance rows of two hosts are listed below. Their cases are not built
by the per-landing runs.

============================  =====================================================================
Row                           Measurement
============================  =====================================================================
perf_slot1_bench4m            A lone job in slot 1 on the 4 MiB benchmark heap, with the targets
perf_bench4m_go_never         Slot 0's benchmark job with the targets, while slot 1 holds a loaded
                              job whose go never comes
perf_bench4m_held_record      Slot 0's benchmark job with the targets, started once slot 1's job
                              has terminated, while slot 1's records wait on full completion rings
perf_two_bench4m              Two benchmark heaps at once, each job reported, no target
perf_term_slot0,              Termination latency target of a random job in one slot while a
perf_term_slot1               benchmark job runs in the other
perf_abort_slot0,             Abort latency of ``abort_spill`` in one slot while a benchmark job
perf_abort_slot1              runs in the other
============================  =====================================================================

The job runs from the last doorbell to the last completion record response,
and the middle 80% is the span between its 10% and 90% points. A rate below
60 or a termination latency above 200 cycles fails the run, unless
``+measure=report`` is given, as for a heap that has no target.
``+measure=latency`` keeps only the latency target, for a small heap whose
rate means nothing.

8 Two job slots
===============

8.1 Memory map and windows
--------------------------

Host 1 keeps host 0's memory map at its own device bases. Its heap, bitmap,
live-byte table, spill areas, root arrays and SATB buffers lie 0xF100_0000_0000
above host 0's, and its job, completion and SATB rings lie 0x0F00_0000_0000
above host 0's rings. Host-virtual bases are not moved, so one case spec gives
the same heap image to both slots at different device bases. The default
windows are listed below, and a case may set another for any job block.

======  ====================  ====================  ======================================
Slot    Window base           Window limit          Holds
======  ====================  ====================  ======================================
0       0x0010_0000_0000      0xF000_0100_0000      Host 0's data and rings
1       0xF110_0000_0000      0xFF00_0100_0000      Host 1's data and rings
======  ====================  ====================  ======================================

Every device address at or above 0xF100_0000_0000 belongs to host 1 and every
address below it to host 0. The memory checks of section 3.3 use this split to
name the slot of an access, because the AXI port carries none. A host saves and
restores only its own memory around a disturbed block, because the other job
runs on.

8.2 Start points, doorbells and held records
--------------------------------------------

A job block may wait for a point in the other slot's job before its host
prepares it, as listed below. A start point that the other host passes by
finishing first fails the run.

=======================  ========================================================================
Start point              Waits until the other slot
=======================  ========================================================================
``active N``             Has a job block running, then N more cycles
``marks N``              Has marked N granules in its current job
``blocks N``             Has finished N job blocks
``done``                 Has had termination declared
``go N``                 Has had the second START pass reach every instance, then N more cycles
``lines N``              Has made N bitmap reads on one instance. With N above the cache's 128
                         lines, some set of that cache has all four ways filled with the slot's
                         lines.
``full N``               Has written a spill block and made N bitmap reads on one instance, so its
                         stack passed the watermark and, with N above 128, some set has all four
                         ways filled
``cycles N``             N cycles, whatever the other slot does
=======================  ========================================================================

A block may ring only some doorbells. Its job then never reaches its second
START pass and starts no work. Once the other host has finished, the host
writes CTRL abort to each instance it rang and then rings the rest. The rung
instances must complete with HOST_ABORT or REMOTE_ABORT, and the others, which
load a job whose tag they recorded as aborted, with REMOTE_ABORT. Before that
the rung instances must raise no interrupt.

A block may hold its records. The host then moves CPL_CONS of every instance a
full ring behind CPL_PROD before the doorbells and restores it once the other
host has finished, so the records wait on a full completion ring.

8.3 Directed tests of two hosts
-------------------------------

Every directed test of section 6 runs in either slot, with the other host
running its own blocks meanwhile, except the resets, which host 0 drives. The
three tests below exist for two hosts.

======================  ================================================================================
Test                    Stimulus and expected outcome
======================  ================================================================================
reset_follow            For host 1 while host 0 runs ``reset_mid``. Every instance but the reset one
                        completes the slot's job as ``reset_mid`` gives (LINK_DOWN at the neighbours,
                        REMOTE_ABORT or an earlier cause elsewhere). The reset instance writes no
                        record. Once it is out of reset, host 1 programs its window and rings, checks
                        every link up with 6 credits on its channel, and the next block of the slot
                        must run as the case expects.
abort_other_writes      Every block of the slot gets a CTRL abort on ``+abort_inst`` once that instance
                        has marked for the slot, holds 7 writes of the other slot outstanding and none
                        of this slot, after a further 0 to 20 cycles on even blocks and 200 to 400 on
                        odd ones. The instance completes with HOST_ABORT and the others with
                        REMOTE_ABORT, or OK when DONE came first, and each record must meet the
                        abort bound (section 4.4). The run fails when the condition never holds
                        before the job's record.
abort_other_go          A CTRL abort to every instance of the slot a random 20 to 400 cycles after the
                        other slot's second START pass reached every instance. Every instance
                        completes with HOST_ABORT or REMOTE_ABORT, and the next block, on the same
                        bitmap, must match the check file. With the other slot started once this one
                        has filled the cache, the other slot's misses evict this slot's dirty lines
                        just before the abort.
======================  ================================================================================

8.4 Cases of two hosts
----------------------

The rows of the test list whose names start with ``top_two_`` or
``top_slot1_`` run the cases below, on fixed seeds in the random timing mode
of section 3.1. The other slot's job of each case must complete with OK and
match its check file bit for bit, and every record that is not OK must meet the
abort bound of section 4.4.

========================================  ============================================================
Case                                      Content
========================================  ============================================================
``two_random_mixed``                      Random jobs at once, 64-bit references in slot 0 and
                                          compressed ones in slot 1
``two_random_64``, ``two_random_32``      Random jobs at once in the same mode
``two_same_layout``                       One heap layout in both slots at different device bases
``two_late_start``                        Slot 1 starts once slot 0 has spilled and filled every way
``two_first_ends``                        A small job in slot 0 ends while slot 1's job runs on, also
                                          used for the faults of slot 0
``two_back_to_back``                      Three jobs back to back in slot 0 while slot 1's job runs
``slot1_<case>``                          A lone job in slot 1 (``small_64``, ``random_1``, ``satb``)
``two_busy_<heap>``                       A release 1.0 heap in slot 1 and random jobs in slot 0,
                                          for each fault and abort test of section 6 in slot 1, and
                                          the cases with a bad SATB buffer and a full spill area
``two_small_pair``, ``two_spill``         Both slots faulting or aborting at once
``two_wb_abort``                          ``abort_other_go`` in slot 0 after slot 1 starts once slot 0
                                          fills its cache, then a retry on the same bitmap
``two_wb_done``                           Slot 1 starts after 1,200 of slot 0's 1,500 marks, so its
                                          misses evict slot 0's lines just before slot 0's DONE
``two_window``                            Each host's descriptor pointing into the other's memory
                                          while the other job runs (WINDOW), ranges and rings on the
                                          window's edges, a completion ring outside the window (no
                                          record) and an empty window
``two_go_never``                          Slot 1's host rings three doorbells while slot 0's job
                                          completes
``two_reset``                             ``reset_mid`` with ``reset_follow``, then a clean job in
                                          each slot
``two_long_array``, ``two_cycles``        Corner cases of the requirements with both slots busy,
                                          together with ``two_spill``, ``two_satb_wrap`` and
                                          ``two_satb_close_spill``
``two_abort_reload``,                      ``abort_reload_ctrl`` and ``abort_reload_rfault`` on the
``two_abort_reload_s0``                   ``next_fan`` heap beside a long random job, in slot 1 at
                                          each instance (in slot 0 at instances 1 and 2 for the
                                          second case), then the same job again on the same heap
                                          and bitmap
``two_abort_reload_heap``                 The same, with the second job on another heap 4 GiB
                                          above the first, with the same bitmap and live-byte
                                          table bases
``two_touch_windows``                     Slot 0's window ends at the end of its last SATB ring,
                                          where slot 1's window and heap begin, both jobs running
``two_spill`` with ``abort_spill_both``   Both slots aborted in one cycle while both spill, then
                                          both jobs again
``two_tag_pool``                          Two random heaps over 48 regions with gaps, at a fixed
                                          120-cycle latency in the coverage list only
``two_abort_late_writes``                 Slot 0 marks 1,500 objects over 32 regions with up to
                                          8 KiB of free space after each, so its bitmap lines
                                          are evicted and read again, while slot 1 runs eight
                                          jobs on a 4 MiB heap, for
                                          ``abort_other_writes`` with slot 0's writes late
========================================  ============================================================

9 Limits
========

Read bursts interleave only with ``+interleave``. A write error is given only
by a write fault test, on one range per run, and a read fault test faults one
read per run.

The memory checks name the slot of an access by its address alone, so an
access of one slot that lands in the other slot's memory is checked against
the other slot's ranges. One that hits a range of the other slot's job that
the check allows passes the check, and only the other job's bit-for-bit
comparison can find what it changed. The window cases therefore point a
rejected descriptor at the other host's heap, which no write may touch. A
range fault (RANGE_FAULT) is never provoked, because the ranges come from the
block's own descriptor and registers.

Only the last job block of a case can carry a mutator, because the generator
plans every block on the image before the first one and would not see the
stores of an earlier block. The directed tests of section 6 do not run on
mutation cases, because they restore memory to its image before the block. A
mutator never changes headers, array lengths or descriptors below TAMS, which
the specification forbids, and two threads never write one slot below TAMS,
because their order would decide the SATB log.

10 Object scanner unit testbench
================================

The unit testbench ``tb_scanner`` (``dv/unit/scanner/tb_scanner.sv``) drives
one ``sbg_scanner`` in its default configuration. It builds the heap image of
each job itself and models the mark stack, the memory request unit and the
four sinks around the scanner. The expected outputs of every popped entry are
computed from the heap image by the object and decoding rules of the
interface specification (sections 5.2, 6.1 and 6.2). Its rows in
``dv/lists/test.list`` are ``unit_scanner`` and ``unit_scanner_more``, and
every run begins from a random state of the scanner.

10.1 Models
-----------

The models around the scanner are listed below.

===============  ===========================================================================
Model            Behaviour
===============  ===========================================================================
Heap image       Sparse 64-bit words, and an unwritten word reads as a pattern of its own
                 offset
Job context      Limit 64 MiB, or 2^40 (64-bit) and 2^35 (compressed) in the wide cases.
                 Each base is a fixed value, a random aligned value, or the value that ends
                 the heap exactly at 2^48 (device) or 2^64 (host-virtual).
Mark stack       Offers a random entry of its contents after random gaps, holds it until it
                 is popped, and adds every continuation it accepts to its contents
Memory           Accepts reads with random backpressure, completes each after a random
                 latency and delivers completed lines in random order
Sinks            Filter, mark-bit and live-byte sides and the stack's continuation input
                 take each output with a set probability per cycle. As in the live-byte
                 unit, no allocation is taken in a cycle with a live add offered.
===============  ===========================================================================

The memory model selects at most one completed line per cycle. It selects a
line only from a class whose room bit is high in that cycle and that has fewer
than two lines selected and not yet started. The first beat follows after a
delay of zero to two cycles, set per case, and the beats of a line are
presented on consecutive cycles. No class is held back except in the hold
cases. An abort or a job load drops every read, and nothing is delivered
while an abort lasts.

With ``follow`` set, a slot reference that names an object of the heap image
marks that object and pushes it on the stack model, as the filter and the
mark-bit unit would. With ``bursts`` set, each sink and the request ready also
close now and then for 20 to 400 cycles.

10.2 Heap contents
------------------

Every mixed heap holds the directed objects below, then random objects of
every kind. About two thirds of the instances get a type of their own, so a
job has 70 to 180 descriptors. They are spread at random over two areas of
2,048 slots of 16 bytes, and many share a cache index. Objects are spread over
many 1 MiB regions. Descriptor fields that a kind ignores, header bits 63:41
and length word bits 63:32 are random.

=====================  ==========================================================================
Object                 Contents
=====================  ==========================================================================
Reference arrays       0, 1, 255, 256, 257 and 3,000 to 5,000 elements, and random lengths up
                       to 1,300
Primitive arrays       Each element size, empty and short, one of 10,000 to 20,000 8-byte
                       elements and one of 0xFFFF_FFFF 8-byte elements
Bitmap instances       1 to 40 granules, sometimes 100 to 300, random bitmaps with the header
                       bits clear, two sharing the first line of the heap (the one at offset
                       0 in 64-bit mode only)
Offset-list instances  0, 1, 300, 100 to 250 and 4,095 entries, unsorted, distinct, some at or
                       past the size, some with low bits set
Limit edges            A descriptor at ``limit - 16`` (64-bit mode) or an offset list of 15
                       entries ending at the limit (compressed mode)
TAMS edge              The last object ends past TAMS (64-bit mode) or exactly at it
                       (compressed mode)
=====================  ==========================================================================

Each invalid header of the object format is placed once in every mixed heap
and again among the random objects. The cases are listed below.

====  ====================================================================================
Case  Header
====  ====================================================================================
0     Descriptor offset not a multiple of 16
1     Descriptor at the limit or up to 48 bytes past it
2     Descriptor offset 0x1FF_FFFF_FFF0
3     Code 0xC5 with one bit flipped
4     Kind 3
5     Instance of zero granules (bitmap or list)
6     Offset list not 64-byte aligned
7     Count 4,096, or within 10 of 0xFFFF_FFFF
8     Count word below the limit and entries past it
9     Offset list at the limit or past it
10    Object end past TAMS, including a reference array and an 8-byte primitive array of
      0xFFFF_FFFF elements (in a wide heap the primitive array is valid and the reference
      array is left out)
====  ====================================================================================

10.3 Checks
-----------

The checks of the testbench are listed below. A failure is reported with
``$error``, and the run ends with ``$fatal`` unless every check passed. A
failed assertion of the design also fails the run through the simulator's exit
status.

=============  =====================================================================================
Check          Rule
=============  =====================================================================================
Read request   Range class heap, address in ``[heap_pa_base, heap_pa_base + limit)`` and aligned to
               the read size, read kind 0 to 2 in id bits 5:4, a header read is the 64-byte line of
               a popped entry, the id is not in flight, and at most 22 reads are in flight (accepted
               and last beat not yet presented)
Channels       A valid output stays valid with the same payload until it is taken, except across an
               abort, a load or a reset. Control outputs are never unknown out of reset.
Scoreboard     After each job, the multisets of non-null slot references, continuations (chunk and
               granule), live allocations (region), live adds (region, size and ok, the size only
               when ok = 1), clears and bad references (in the job's format) equal the expected ones
Live add       No live add of a region is taken before an allocation of that region that has no add
Work count     Entries popped plus ``work_inc_o``, minus ``work_dec_o``, live adds, clears taken and
               continuations taken by the stack. It is never negative, it is nonzero in any cycle
               with a read in flight or a reference, continuation, clear, live add, bad reference or
               read request presented, and it is zero once the job is idle.
Abort          From the second cycle of an abort, ``pop_ready_o`` is high and no output is valid,
               and no output is valid until the next job load
Hold           While one read kind is held, no line of it is delivered, and every line of a later
               kind (fill after header, slot after fill and header) is delivered within 1,000
               cycles of its completion
Progress       A job fails when no handshake or beat happens for 10,000 cycles or it is not idle
               after 400,000 cycles. The scanner is then reset, and the next case runs.
Throughput     Objects per 1,000 cycles, from the first pop to the last live add, at least 60
=============  =====================================================================================

A continuation held by the stack model is outside the scanner, so it leaves
the work count when the stack takes it and comes back when it is popped.

Header and fill lines can stop while slots are held, once slot reads fill the
line generator, so that case checks only that the job completes after the
release.

10.4 Cases
----------

The cases run in the order below in every seed.

===================================  ==========================================================================
Case                                 Stimulus
===================================  ==========================================================================
throughput                           2,000 instances of 32 to 64 bytes with one to five references and 12
                                     types in consecutive descriptor slots, fixed 120-cycle latency, no
                                     backpressure
mixed 64-bit, compressed             Directed objects and 150 random ones, latency up to 150 and 300 cycles,
                                     50 to 70 percent ready on every side
hold header, fill, slot              Mixed heap of 250 random objects. Deliveries of one read kind are held
                                     back for 4,000 cycles from the 1,000th cycle of the job.
lists 64-bit, compressed             60 offset-list instances of 1 to 40 entries, each of a type of its own,
                                     popped back to back with 30 percent request ready and latency 100 to 300
thrash short, long latency           300 instances of 24 types whose descriptors share one cache index,
                                     latency up to 40 cycles, then 100 to 250 cycles
nested arrays 64-bit, compressed     Four reference arrays of 1,200 to 2,400 elements and 40 arrays of up to
                                     900, whose elements name each other, with ``follow`` set and 40 percent
                                     request ready
trickle                              Mixed heap of 60 random objects, an entry offered in 2 percent of the
                                     cycles, so the scanner drains between most entries
wide 64-bit, compressed              Mixed heap spread over the largest limit of the mode
bursts 64-bit, compressed            Mixed heap with ``bursts`` set
abort early, abort, abort late       Aborts of 1, 20 and 60 cycles after 40, 1,500 and 3,000 to 6,000 cycles
                                     of a mixed job, each followed by 300 quiet cycles and a mixed job
reset, after reset                   A reset 1,200 cycles into a mixed job. A new heap is loaded during the
                                     reset and its first entry is offered in the first cycle after it.
===================================  ==========================================================================

10.5 Results
------------

The results of ``make test ONLY=unit_scanner`` on seeds 1 to 6 are listed
below.

==========================================  ===============================
Measure                                     Result
==========================================  ===============================
Runs passed                                 6 of 6
Objects per 1,000 cycles (throughput case)  71 to 74 (target 60)
Reads per object (throughput case)          1.44 to 1.47
Reads in flight at most                     21 (limit 22)
Wall time per seed                          8 to 19 s
==========================================  ===============================

11 Reference discovery
======================

11.1 Registers and ranges
-------------------------

A job block with ``disc`` lines has the host write DISC_BASE, DISC_SIZE and
SOFT_CLOCK on each named instance before the doorbells, and read back the base,
the size and the upper word of the clock. Before that it clears the lists of
each area and writes its header block with a pattern (``zero`` and ``poke``
lines). A job that aborts or does not discover must leave the pattern in place,
and a list beat must not write past the list's entries. When the descriptor sets bit 49, the
instance's area (``64 * (1 + 2 * DISC_SIZE)`` bytes from DISC_BASE) is added to
its write ranges, so every strobed byte of a list beat or header write must lie
in it. The area is not a read range, because the block never reads it.

11.2 Check after the run
------------------------

The lists of a discovering job may hold any candidates that fit, so the host
does not hold their expected values. A block with a ``dump`` line instead has
its records, the bitmap, the live-byte table and every area appended to the
file named by ``+disc_dump`` when the block ends, whatever its status. A block
with a single outcome (``dump <n> 1``) is also checked by the host as any other
block. For other blocks the host checks the status and bitmap valid bit only,
and leaves the counts and fault address to the check after the run. A
discovering block without ``+disc_dump`` fails the run.

A row of the test list with ``post=dv/model/sbg_disc_check.py`` gets a dump
file of its own beside its log, so runs of one case in several simulators and
seeds do not meet. Once the simulation has passed, ``dv/run_tests.py`` runs the
script on the case folder and the dump, appends its output to the run's log, and
fails the row when the script fails or the dump is missing. The script loads the
model's job from ``disc_<n>.pkl`` and applies the list check of the
verification document, section 12.2, to each dumped block. The dump lines are
listed below.

===================================================================  ========================
Line                                                                 Content
===================================================================  ========================
``block <slot> <n> <tag>``                                           Start of job block n of
                                                                     the slot
``record <inst> <status> <objects> <bytes> <bad> <fault> <done>``    One instance's record,
                                                                     and 1 when DONE had
                                                                     reached it
``word <addr> <value>``                                              One 64-bit word of the
                                                                     bitmap, the live-byte
                                                                     table or an area
``end``                                                              End of the block
===================================================================  ========================

11.3 Fault and abort tests
--------------------------

Two write fault tests of section 6 take the discovery area as their range, and
the other directed tests run on discovery cases unchanged. The two tests are
listed below.

======================  ================================================================================
Test                    Stimulus and expected outcome
======================  ================================================================================
wfault_disc_mark        As wfault_bitmap_mark, on a list beat written before DONE.
wfault_disc_flush       A write error on the first two writes to the area of the instance given by
                        ``+fault_inst`` after DONE: its partial list beats and then its header block.
                        It completes with AXI_ERROR, the first one's address as fault and the
                        counts of the case. The others complete with OK, no ABORT crosses any link,
                        and their lists are checked against the job's single outcome.
======================  ================================================================================

11.4 Cover points
-----------------

``sbg_cover_disc`` sorts each write of an instance by the area it hits, from
the testbench's ranges, and follows its W beats. Its cover points are listed
below.

==========================  ====================================================================
Cover point                 Condition
==========================  ====================================================================
``c_list_beat_full``        A list beat with every strobe set
``c_list_beat_partial``     A list beat with some strobes clear (the last beat at the flush)
``c_header_write``          A header block write
``c_header_overflow``       A header block with a nonzero overflow count
``c_header_zero_size``      A header block of an area with zero-size lists
``c_both_slots_discover``   A list or header write while both slots run discovering jobs
==========================  ====================================================================

The outcomes of tagged referents cannot be seen at the ports. The check after
the run prints one ``COVER`` line per block and list, with the referents
listed, overflowed, null, bad, above TAMS and kept, the listed ones whose
referent lies in a later line, and the overflows in zero-size lists.
