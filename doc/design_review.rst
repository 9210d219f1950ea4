.. ============================================================================
.. design_review.rst : faults found in the plan and their fixes
.. ============================================================================

==================================
Shannonbridge-GC design review
==================================

1 Review of the plan
====================

The plan was reviewed before design work by reviewers who had taken no part in
it. Each worked concrete cases through the plan, and a second review later
added six cases. The change of the scanner to lines and of read delivery to
room per class, and later the tightened read delivery with the abort drain,
and the ring's abort path were reviewed the same way. Every finding below was checked against the plan, and the
plan was changed where the finding held. The last column names the test, proof
or run that covers the case. Tests are rows of the test lists in ``dv/lists``
and run under ``make test``, proofs under ``make formal``, models under
``make model``, measurements under ``make perf`` and timing under
``make synth``.

2 First review
==============

The findings of the first review are listed below.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - 1
     - A job leaves valid, dirty bitmap lines, live-byte entries and
       descriptors in the caches. The next job hits a stale mark and never
       scans a live object, or an aborted job's dirty lines land in the next
       job's bitmap.
     - High
     - Every job load clears the bitmap cache, descriptor cache, MSHRs, pool
       and live-byte entries. An abort drops dirty lines unwritten.
     - ``top_back_to_back`` (two jobs on one heap and bitmap),
       ``top_bad_desc``, ``top_slverr_heap_*`` and ``top_reset_mid_*``
       (aborted jobs followed by clean ones)
   * - 2
     - A fill of spill block k is outstanding when the stack reaches the high
       watermark and spills to block k. AXI does not order the write behind
       the read, so entries are lost or duplicated.
     - High
     - No spill is issued while a fill is outstanding, and a fill's eight
       slots are reserved in the occupancy when it is issued.
     - ``unit_stack`` (pushes past the high watermark with a fill
       outstanding), ``formal_stack_multiset``, ``top_spill``
   * - 3
     - One instance is held in reset mid-job. The others are aborted and wait
       forever for egress credits that the reset instance never returns.
     - High
     - The abort's credit wait ends when credits are back or the egress link
       is down, and an ABORT that cannot be sent on a down link is dropped.
     - ``unit_ring`` (one node reset in mid-traffic), ``top_reset_mid_*``
   * - 4
     - One instance's descriptor fetch fails or its descriptor is rejected. It
       cannot send ABORT because the tag is in the descriptor, and START
       waits at its ingress forever.
     - High
     - The job tag is the job's sequence index. A failed or rejected
       descriptor sends ABORT, START and TOKEN are held in registers, and a
       START for an aborted tag becomes ABORT.
     - ``top_bad_desc``, ``top_slverr_desc_*``, ``top_poison_desc_*``,
       ``top_bad_desc_*``, ``unit_job``
   * - 5
     - A 64-bit reference 2^40 above or below the host-virtual base aliases
       into the heap, and a bitmap base near the top of the address space
       wraps to low memory.
     - High
     - The filter keeps the full 64-bit difference and checks the borrow and
       bits 63:40 against a 41-bit limit. The descriptor check rejects ranges
       past 2^48 and a heap end past 2^64.
     - ``unit_filter``, ``formal_filter_filter``, ``unit_job``,
       ``formal_job_desc_check``, ``top_bad_refs``, ``top_bad_refs_32``
   * - 6
     - The last object puts a REF in the egress queue and retires. The token
       leaves first, and termination is declared with the referenced object
       unmarked.
     - High
     - A REF counts as sent when it enters the egress queue, and passive also
       requires the egress queue to be empty.
     - ``model_ring``, ``unit_ring``, ``top_last_remote``
   * - 7
     - A hit to dirty line V is between its RAM read and write when V is
       chosen as a victim. Its bit misses the write-back copy and lands in the
       way that now holds another line.
     - High
     - The victim's tag is invalidated when it is chosen, and the victim is
       read out through the same pipeline behind every older request.
     - ``model_markbit``, ``formal_markbit_no_lost_mark``, ``unit_markbit``
   * - 8
     - Requests for g, x and g reach the mark-bit pipeline in consecutive
       cycles, and forwarding from the write stage only sees x, so g is pushed
       twice.
     - High
     - Every request in the read-to-write window is compared with all older
       requests and takes the youngest match, or stalls.
     - ``model_markbit``, ``unit_markbit``, ``top_same_object``
   * - 9
     - Two misses to one line in consecutive cycles allocate two copies of
       the line, and one write-back loses the other's bit.
     - High
     - Two-stage lookup, with the first stage compared against the line
       allocating in the second.
     - ``model_markbit``, ``unit_markbit``
   * - 10
     - The last object's live-byte read holds a tag for up to 250 cycles after
       the last work item, so termination lands past 200 cycles.
     - Medium
     - The live-byte entry is allocated and read when the object is popped,
       and the object retires only once that read is back.
     - ``perf_bench4m`` (termination latency)
   * - 11
     - Bitmap misses were left out of the throughput budget, and 8 MSHRs
       cannot carry a heap much larger than the caches at the target rate.
     - Medium
     - The benchmark heap is 4 MiB, one region per instance. A 64 MiB heap is
       run and reported with no target.
     - ``perf_bench4m``, ``perf_bench64m``
   * - 12
     - The work counter and the live-byte match-select-add path take about
       2 ns against 1.74 ns.
     - Medium
     - The counter registers its delta and zero flag. The live-byte match is
       registered with the add in the next cycle and a same-entry bypass.
     - ``make synth``
   * - 13
     - The 512-entry stack is about eight times what its fill latency needs.
     - Medium
     - None. The requirements fix the stack at 512 entries.
     - None needed

3 Second review
===============

The cases of the second review are listed below.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - R1
     - A clean victim is dropped while a hit to it is between its RAM read
       and write, and a younger request that matched the victim in the first
       lookup stage writes after the victim is read out.
     - High
     - Every victim, clean or dirty, goes down the pipeline and its dirty bit
       is tested after all older writes. The first stage is compared with the
       victim being invalidated and a match is treated as a miss.
     - ``model_markbit``, ``unit_markbit``
   * - R2
     - A last SATB entry or root enters the filter, and the ingest unit looks
       idle one cycle before the registered work count shows the entry, so a
       white token with a zero sum passes.
     - High
     - Every term of passive must hold for the counter's full latency before
       it counts.
     - ``unit_ring``
   * - R3
     - Only the sender of a link is reset. Credits returned during the reset
       are lost and the sender restarts with none.
     - High
     - The link has a sender-up level. When it falls the receiver drops
       link-up and empties its buffer, and when it rises the receiver returns
       its full depth.
     - ``unit_ring``, ``top_reset_mid_*``
   * - R4
     - After one instance alone is reset, its consumer index is 0 while the
       others use the next sequence index, so the START barrier never
       completes.
     - High
     - JOB_CONS is writable while no job is active, and the host sets it to
       the next job's sequence index after a reset.
     - ``unit_job`` (JOB_CONS write rules), ``top_reset_mid_*``
   * - R5
     - An asynchronous reset of one instance clears its ring outputs at an
       arbitrary point in the cycle, and its release is not synchronized.
     - Medium
     - The internal reset is taken at clock edges through one synchronizer,
       which stretches it to two cycles, and the ring link flops have a
       synchronous reset, so the ring outputs change only at edges
       (interface specification, section 3).
     - ``unit_ring`` (reset in mid-traffic and between edges),
       ``top_reset_mid_cycle_1``, ``top_reset_mid_cycle_2``, the edge check
       of every top-level run, ``formal_rst_sync``
   * - R6
     - A slot points into the middle of a live object at a word that decodes
       as a header with an invalid descriptor. The granule stays marked in a
       bitmap reported as valid.
     - High
     - The scanner sends a clear for that granule through the mark-bit
       pipeline. The clear is a work item of its own that retires when the
       clear is done, and the object's item retires with its live-byte add.
     - ``top_bad_refs``, ``top_bad_refs_32``, ``unit_scanner``,
       ``unit_markbit``, ``unit_livebytes``

4 Review of the line scanner and read delivery
==============================================

The scanner was changed to keep a record per line read instead of a window of
objects, read data is delivered only to a class that has room, and every unit
registers its input ready. The findings of the review of that change are
listed below.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - 14
     - The last live object has its slots inside its header line and a cached
       descriptor. Its header retires when its size add is accepted, before
       those slots enter the filter, and termination is declared with
       reachable objects unmarked. Offset-list reads have the same hole.
     - High
     - The slots of the header line and every slot range, list read and
       continuation are counted when the header is dispatched, before its
       live-byte add leaves. A list read stays counted until the reads it
       causes are counted.
     - ``top_last_header_slots``, ``top_last_header_slots_32``,
       ``top_last_header_list``, ``formal_scanner_scanner``
   * - 15
     - Header reads of offset-list objects take every header id, their list
       reads take the other ids, and the list lines can only be used by
       issuing slot reads, which need the same ids.
     - High
     - Reads are ranked (header, descriptor fill or list, slot), each rank has
       its own ids and line storage, and later ranks are served first.
     - ``top_list_uncached``, ``unit_scanner`` (offset lists of uncached
       types under backpressure, with the cycle watchdog)
   * - 16
     - A long reference array holds every slot id, its continuations fill the
       scanner's line storage with header lines, the scanner stops taking
       lines and the slot lines wait in the read buffer holding their tags.
     - High
     - Room is signalled per read kind, storage is split by kind, an id is
       held until its line leaves storage, and a continuation is pushed when
       its chunk's range has left the line generator.
     - ``top_nested_arrays``, ``unit_scanner`` (one kind of storage held full
       for 4,000 cycles, nested arrays)
   * - 17
     - The header retires when its live-byte add is accepted while its
       region's count read is still outstanding behind a slow write-back, so
       termination lands late.
     - High
     - The live-byte entry is allocated and read at pop, and the object's
       item retires only when the region's count has been read.
     - ``perf_last_new_region`` (termination latency with 400-cycle write
       responses)
   * - 18
     - The cell budget did not close below 100,000 and left the scanner's
       line storage optional.
     - Medium
     - A per-unit budget summing to 94,000 cells, and the line storage fixed
       in the 1 KiB macro.
     - ``make synth``, ``make synth-units`` (the budget is missed, see the
       README's known issues)

5 Faults found during the rework
================================

The faults below were found by tests and proofs while the units were
reworked, and fixed.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - W1
     - After a reset the host writes JOB_CONS to the next sequence index and
       the instance fetches at once, before JOB_PROD is written.
     - High
     - A write to JOB_CONS starts no fetch. The next fetch waits for a write
       to JOB_PROD.
     - ``unit_job``, ``top_reset_indices_back_to_back``
   * - W2
     - A bitmap or live-byte write-back fails during the flush after DONE. The
       instance aborts, sends ABORT after DONE and leaves the rest of its
       bitmap unwritten.
     - High
     - The status is AXI_ERROR with the first failing address, no ABORT is
       sent after DONE, and the flush and the record complete.
     - ``unit_job``, ``formal_job_job_requests``,
       ``top_wfault_bitmap_flush_*``, ``top_wfault_live_flush_*``
   * - W3
     - The completion record's own write fails and the instance reports OK
       with a valid bitmap.
     - Medium
     - LAST_STATUS holds AXI_ERROR with the bitmap valid bit clear and FAULT
       holds the record's address.
     - ``unit_job``, ``top_wfault_record_*``
   * - W4
     - An invalid header's live-byte add carries its object's work item, but
       the live-byte unit retired only counted adds, so every job with an
       invalid header hung.
     - High
     - The live-byte unit retires every add once the region's count has been
       read.
     - ``top_bad_refs``, ``top_bad_refs_32``, ``unit_livebytes``,
       ``formal_livebytes_work``
   * - W5
     - A scanner read's address check overflowed for a heap ending exactly at
       2^48, and a live-byte add could overtake its own allocation under
       backpressure.
     - Medium
     - The check adds in 49 bits, and an add waits while its own allocation
       is still queued.
     - ``unit_scanner``
   * - W6
     - A live-byte read waits in the AR queue under ``arready`` backpressure
       while the eviction of another region in the same table line is
       accepted and overtakes it on AW, so the read is presented while a
       write to its line is outstanding.
     - Medium
     - A read in stage 2 is also compared with writes accepted while it
       waits, and the head write is not presented on AW while a queued read
       has its line.
     - ``top_random_large_64``, ``top_random_large_32``,
       ``top_random_regions_64``, ``top_wfault_live_mark_*``,
       ``formal_mem_responses``
   * - W7
     - An instance aborts while its upstream neighbour still sends REFs for
       other instances through it. The downstream neighbour is still marking
       and returns one credit at a time, each taken by the next passing REF,
       so the ABORT, which needs two credits, waits behind the whole REF
       stream and the record is written 1,149 cycles after the last response.
     - High
     - The ring port drops passing REFs while its job aborts, as it already
       dropped REFs for itself. An assertion checks that the ingress head
       never waits during an abort.
     - ``vl_top_wfault_live_mark_random_regions_64`` (Verilator, seed 1),
       ``unit_ring``, ``formal_ring_ring_order``
   * - W8
     - The memory unit's range table (9 classes, 4-bit class) and write
       tracker (9 entries) are indexed past their end for codes no client
       sends, which gives x in simulation and lets any value pass in the
       equivalence check.
     - Low
     - The range table holds all 16 codes, codes 9 to 15 with an empty
       range, and the tracker is decoded entry by entry. An assertion
       catches an unknown class from a client.
     - ``unit_mem``, ``formal_mem_guard``

6 Review of the tightened read delivery
=======================================

The read delivery contract was tightened to what the memory unit does: at
most one line of any class is between its start and its first beat, and the
beats follow on the next cycles. The stack, the scanner and the mark-bit unit
then sized their buffers and room flops to it. The findings of that change are
listed below.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - 19
     - Clients raised room only while two more lines than received fit, as
       the looser contract required. The scanner kept a 13-granule write
       queue and the mark-bit unit two fill lines that no delivery under the
       memory unit's real timing can fill.
     - Medium
     - Rules 1 and 2 of the contract are assertions and properties of the
       memory unit. The scanner keeps a one-beat buffer and writes the low
       granule of a beat straight into its RAM, and the mark-bit unit keeps
       one fill line and raises room again once stage 3 reads each beat
       before the next line can overwrite it.
     - ``formal_mem_responses``, ``formal_scanner_scanner``,
       ``formal_scanner_scanner_cover``, ``formal_markbit_no_lost_mark``,
       ``unit_scanner``, ``unit_markbit``, ``unit_mem``
   * - 20
     - The stack's fill room was correct only for the memory unit's timing,
       which the proofs took as fixed.
     - Medium
     - The room rule is stated against rules 1 and 2, the stack's proofs
       assume only those rules on free beats, and the stack asserts them at
       its ports.
     - ``formal_stack_multiset``, ``formal_stack_order``, ``unit_stack``
   * - 21
     - Pair-only drains were thought to leave the deque one entry short of
       its 512 entries.
     - Low
     - Every term of the stack's RAM count moves by an even number, so the
       deque fills to exactly 512. The drain test reads ``ram_used < 512``
       and the evenness is asserted.
     - ``unit_stack`` (three cases that fill the deque),
       ``formal_stack_order``, ``formal_stack_reach``
   * - 22
     - With the local REF queue of the ring port removed, a local REF waiting
       at the ingress head is lost when the ingress link goes down.
     - Low
     - None. The link goes down only when a neighbour is reset, which aborts
       the job, and the handshake assertion allows the drop then.
     - ``unit_ring`` (node reset case)
   * - 23
     - An instance aborts while the next instance is still marking with a
       full ingress buffer and a mark-bit unit stalled on slow reads. The
       ABORT waits for two credits and then behind up to six messages, so
       the record is written up to 361 cycles after the last response,
       against the 256 cycles of the interface specification (section 8.4).
     - Medium
     - The ring's abort path was changed (section 7): one credit of every
       link is kept for ABORT, and the receiver acts on an ABORT as it
       enters the buffer.
     - ``top_wfault_live_mark_random_regions_64`` and its Verilator run
       (seeds 1 to 3), ``top_abort_busy_*``
   * - 24
     - The documents gave ``job_abort_i`` two lengths: until the next load
       (termination detector) and only until the drain ends. Read as one
       level, the memory unit would drop the completion record and the next
       descriptor fetch.
     - Low
     - The memory unit takes the job unit's ``mem_abort_o``, which is high
       only in the abort state. Its document now says so.
     - ``top_abort_*`` rows (record, then the next job), ``a_mem_abort_in_abort``
   * - 25
     - Rule 3 asked every client to keep room for two lines, while the
       stack, scanner and mark-bit unit keep one, and the memory unit's
       proof and testbench model only two-line clients.
     - Low
     - Rule 3 is given per line size: one line for a class of 64-byte reads
       only, two where 32-byte reads can follow each other. The memory
       unit's response proof gives each class a free choice of one or two
       lines, fixed at reset, and its testbench runs the units' real sizes
       and random ones.
     - ``formal_mem_responses``, ``unit_mem``, client assertions in every
       ``top_`` row
   * - 26
     - The scanner keeps 10 slot lines but has 8 slot read ids, and an id is
       held until its line leaves storage, so two slot lines are never used
       while header lines are the kind that is withheld.
     - Low
     - The line RAM is split 6 header, 2 list and 8 slot lines. List and slot
       lines equal their read ids, and header lines take the rest, never more
       than there are header read ids.
     - ``unit_scanner``, ``formal_scanner_scanner``, ``top_long_array_*``,
       ``top_nested_arrays``, ``make perf``

7 Review of the ring's abort path
=================================

An ABORT waited in a busy next instance's ingress buffer behind REFs that its
mark-bit unit took slowly, and the aborting instance waited for credits that
REFs held, so the abort record was late (row 23). A first change let control
messages bypass the REF buffer. The review of that change found the cases
below, and the ring was redone: links stay in order, the sender keeps one
credit of every link for ABORT, and the receiver acts on an ABORT when it
enters the buffer.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - A1
     - Control messages that overtake REFs break the per-source order, make
       the point at which a REF counts as sent and received part of
       termination safety (a token taken on arrival while a REF waits in the
       buffer gives a white zero sum), and let two credit returns fall in
       one cycle.
     - High
     - No bypass. Links are FIFO for every type. An ABORT needs one credit,
       a passing REF two and every other message three, the receiver acts on
       an ABORT for its job as it enters the buffer and drops the REFs ahead
       of it at one a cycle, and an instance sends at most one ABORT per tag.
     - ``model_ring``, ``formal_ring_ring_order``, ``formal_ring_abort``,
       ``unit_ring``, the ring checker of every ``top_`` row
   * - A2
     - The abort bound under load: the instance after the aborting one has a
       full ingress buffer and its mark-bit unit waits on slow reads.
     - High
     - As A1. The ABORT never waits for a credit that a REF holds, and never
       waits behind REFs once it has arrived.
     - ``top_abort_busy_ctrl_0`` to ``_3``, ``top_abort_busy_rfault_0`` to
       ``_3``, ``top_abort_busy_dual_02``, ``top_abort_busy_dual_mixed_13``,
       the abort bound check of every abort case
   * - A3
     - An instance is reset alone during a job. With only the receiver's
       link-up level, the link from the reset instance to the next would
       never go down, and the reset instance's egress credits would be wrong
       after the reset.
     - High
     - Each link carries a sender-up level forward as well as link-up back.
       Either side in reset takes the link down, and the credits are rebuilt
       when both sides are up. The receiver owes no credit in reset, so the
       cycles before its link outputs drop return none.
     - ``top_reset_held_1``, ``top_reset_held_3`` (next job bit for bit, full
       credits on every link), ``top_first_*``, ``unit_ring``
   * - A4
     - Instance 2 is reset just after the token has passed it, while
       instance 1 sends it a REF. The REF is lost with its buffer, instance 2
       was counted white, and the token can come back white with a zero sum,
       so the others report the job done with objects unmarked.
     - High
     - A link that goes down while a job is active aborts the job at the
       instances on both sides with LINK_DOWN, and they send ABORT on their
       egress links. An instance stops forwarding the token while a link is
       down.
     - ``model_ring`` (reset of one instance), ``formal_term_safe``,
       ``top_reset_token_hop_chain_1``, ``top_reset_token_hop_chain_2``,
       ``top_reset_mid_*``
   * - A5
     - A full completion ring holds an abort record past the bound for as
       long as the host leaves it full.
     - Medium
     - The interface specification counts the bound from the later of the
       last outstanding response and the completion ring having room.
     - The abort bound check of every abort case

8 Review of the two-slot change
===============================

The change to two job slots per instance, with partitioned caches, a ring
channel per slot, termination per slot and memory windows, was reviewed in the
same way before its logic was written. Each finding below held, and the plan
was changed before the design followed it.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - S1
     - Slot 0's DONE flush walker decides to invalidate one of its dirty
       lines in the cycle that a slot 1 miss allocates that way. The stale
       invalidate clears slot 1's new tag and lock, a second MSHR takes the
       way, and its fill overwrites the first without write-back, so marks
       already reported as new are lost. An abort clear of one slot meets the
       other slot's allocation in the same way.
     - High
     - A flush or abort clear removes a way only if, in the cycle of the
       clear, its tag still names a line of the finishing slot and the way is
       unlocked, and a victim choice in the same cycle wins.
     - ``model_markbit`` (two slots at one set; with the old clear rule it
       finds a way unlocked under a live MSHR), ``unit_markbit_slots`` (flush
       and abort clear against the other slot's allocations),
       ``formal_markbit_two_slots``, cover point ``c_clear_meets_victim``
   * - S2
     - Slot 1 evicts slot 0's dirty line, which waits in the write-back
       buffer behind slot 1's writes. Slot 0 aborts, its record is written,
       and the host retries with a cleared bitmap. The old line then lands in
       the retry's bitmap. At DONE the record can likewise be written before
       the line.
     - High
     - Each slot counts its own write-backs of bitmap lines and live-byte
       entries from victim choice to the memory unit's handshake, and the
       memory unit its writes to their responses. These counts are part of
       the slot's drain at DONE and at abort. An abort drops the slot's
       entries from the write-back buffer.
     - ``unit_markbit_slots`` (held cross-slot write-backs before an abort and
       a DONE), ``formal_markbit_two_slots``, ``formal_livebytes_evict``,
       ``unit_mem`` (per-slot write counts), ``top_two_wb_abort``,
       ``top_two_wb_done``, cover point ``c_cross_slot_evict``
   * - S3
     - With the split from load to completion record, a slot whose record
       waits on a full completion ring, or whose host never rang the fourth
       doorbell, halves the other job's caches and stack.
     - Medium
     - The split runs from the later slot's second START pass until either
       slot's DONE flush has finished or either slot aborts.
     - ``perf_bench4m_go_never``, ``perf_bench4m_held_record``,
       ``top_two_go_never``, ``unit_job`` (split), cover points
       ``c_split_enter`` and ``c_split_leave``
   * - S4
     - Host B writes a slot 1 descriptor whose bitmap or spill range lies over
       host A's heap. Every descriptor check passes, the range guard checks
       only slot 1's own ranges, and slot 1's writes overwrite host A's
       objects.
     - High
     - Each slot has a window in the management page, empty after reset. The
       job and completion rings are checked before the fetch and every other
       range at load, and a job outside its window ends with WINDOW.
     - ``unit_job`` (each range and ring just inside and just outside each
       window edge, empty window, completion ring outside),
       ``formal_job_desc_window``, ``formal_job_job_requests``,
       ``top_two_window``, the window check of every ``top_`` row, cover point
       ``c_status_window``
   * - S5
     - The plan's cell table added too few cells for the per-slot state and
       booked savings whose designs were not written, so it did not close.
     - High
     - The table was rebuilt from each unit's release 1.0 figure and its
       second-slot state, with only designed savings booked, and shows the
       instance over 100,000 cells. Each unit's cells were measured after its
       change.
     - ``make synth-units`` and ``make synth`` (figures and the miss in the
       README's known issues)

9 Rules behind the area cuts
============================

The area cuts that followed the two-slot change each removed state that a
rule of the design already made redundant. The rule that each cut relies on,
and what checks it, are listed below. A cut whose rule is a weakness rather
than a guarantee is also listed in the README's known issues.

.. list-table::
   :header-rows: 1
   :widths: 4 30 36 30

   * - No.
     - Cut
     - Rule relied on
     - Checked by
   * - A1
     - Mark-bit fill buffer removed. Fill beats are written into the data RAM
       as they arrive.
     - A beat finds stage 3 empty, because stage 2 reads nothing in a cycle
       with room or with a first beat arriving. A miss that evicts a valid
       line holds its read until the write-back buffer has released the
       victim, because the fill now writes the victim's way directly.
     - ``a_beat_meets_empty_stage``, every mark-bit proof (each returned beat
       finds stage 3 empty), ``unit_markbit`` (lines arriving on room that
       held back a read)
   * - A2
     - REF and token counts cut from 36 to 7 bits.
     - A white token's sum equals the slot's REFs in flight, at most 44 with
       four instances, egress queues of 4 and channel buffers of 6, which is
       below half of 128.
     - Simulation only. The termination proofs run with a work width of 6.
   * - A3
     - Ring ingress entries cut to 52 bits, the slot taken from the channel.
     - Every instance sends REF bodies within bits 35:0 and TOKEN bodies as
       sign-extended 7-bit counts. A REF from another source with body bits
       54:36 set is forwarded with them cleared.
     - ``unit_ring``, ``formal_ring_ring_order``. The non-compliant REF is a
       known issue.
   * - A4
     - Memory unit's read delivery sweep at load removed.
     - A slot loads only once its reads are done.
     - ``a_load_idle`` in simulation
   * - A5
     - Memory unit's write hazards compared on the low 16 line bits.
     - A false match only holds a read until the write's response, and every
       true match is still found.
     - The memory model of the top-level testbench, which fails a read
       presented while a write to its line is outstanding, and ``unit_mem``
   * - A6
     - Job unit's window check selects the range after its index stage.
     - Every range holds still from the start to the end of the check.
     - ``a_range_held``, ``formal_job_desc_window``, ``top_two_touch_windows``
   * - A7
     - Ingest idle taken from the fetch index and the entries behind it.
     - SATB_CONS trails the fetch index by the entries still behind it.
     - ``unit_ingest`` and every top-level case, in which ingest idle is a
       term of passive
   * - A8
     - Scanner queues mark the entries of an aborted slot dead wherever they
       stand, in place of dropping them at the head.
     - A dead entry stays dead after its slot loads again, so an item held
       behind the other slot's item never acts in the new job.
     - ``formal_scanner_scanner`` (slot 1 loads again after its abort),
       ``unit_scanner`` (abort and reload behind slot 0's items),
       ``top_two_abort_reload_ctrl_1``,
       ``top_two_abort_reload_heap_rfault_2``
   * - A9
     - Parked scanner objects keep their header line and are read again from
       it once woken.
     - With every parking place taken, a new header line in the stage ahead of
       the lookup makes way for a woken object.
     - ``formal_scanner_scanner``, ``unit_scanner``

10 Faults found by the two-slot tests
=====================================

The faults below were found by the two-slot top-level rows and the protocol
models after the area cuts, and fixed.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - After slot 1's live-byte read fault, slot 1's next job pins every
       live-byte entry of its share. The allocation at the head of the
       scanner's queue waits for an entry, and the adds that would free one
       belong to older objects held behind that allocation's own add, so both
       slots stop with their work counts above zero.
     - High
     - The scanner keeps the objects between pop and live add at or below the
       entries their slots may take (16 for both slots together, 8 for each
       slot while split), and the live-byte unit enters its split only once
       each slot is within its share.
     - ``top_two_late_rfault_live_random_regions_64`` (seeds 2, 7, 8 and 12),
       ``a_object_bound``, ``a_object_share``, ``unit_scanner``
   * - T2
     - After slot 0's live-byte read fault, slot 1 takes the aborted entry and
       its read id while the old read is outstanding, and its read is taken in
       the cycle that the old line is delivered. The read unit's open-read
       count lost the increment and ``a_rsp_open`` then failed on later reads
       of that id.
     - Low
     - The check counts open reads per client, slot and id, and a take and a
       close of one key in one cycle leave its count unchanged. The design
       was correct.
     - ``formal_mem_responses``, ``top_two_s0_late_rfault_live_tag_pool``
       (seeds 2 and 3)
   * - T3
     - A bitmap miss whose victim is dirty issues its read at once. Room holds
       the victim's second word in stage 2, and the new line's beats are
       written into that way first, over the word the victim has not read.
     - High
     - A miss with a valid victim issues its read only after the write-back
       buffer's release. Found by the mark-bit pipeline model while it was
       brought up to the fill path without a fill buffer, and already held by
       the unit.
     - ``make model`` (``model_markbit``), the set 5 case of ``unit_markbit``

11 Review of the reference discovery change
===========================================

The change that adds weak and soft reference discovery lists, with the
reference list writer, was reviewed in the same way before its logic was
written, and each case that touched built units was also checked against the
two-slot design. R1, R2, R5 and R6 changed the plan. R3, R4 and R5 hold
against the plan's text only, because the design already behaves as the fixed
text states. The numbers are those of that review, not those of section 3.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - R1
     - A 32-byte weak reference with g = 1 sits at line offset 48 in 64-bit
       mode. Its referent lies in the next line and reaches the scanner
       through a slot read whose record holds only the line address, word mask
       and mode, so it leaves untagged, is traced as a strong slot, and the
       holder is never listed. About a quarter of reference objects fail this
       way.
     - High
     - Every slot-read record and line-generator range record that covers a
       referent carries its list, word and g. The holder's granule is worked
       out at extraction, where the soft compare also runs.
     - ``top_disc_grid_64`` and ``top_disc_grid_32`` (reference objects at
       every 16-byte offset in a line, both modes), ``unit_scanner``
       (``+references``), ``formal_scanner_scanner`` (deep task, a tag in a
       slot line)
   * - R2
     - The list check accepted a design that never tags, because it checked
       only that entries are candidates, and its per-object closure failed a
       correct design: W1 and W2 both point at R, W1 takes the last entry and
       W2 overflows, so R is rightly marked through W2, but the check expected
       R unmarked.
     - Medium
     - Per instance and list, entries plus overflows equal the candidates, and
       the closure cuts only the referent edge of each listed holder.
     - ``top_disc_shared_64``, the model self-tests
       ``test_check_fails_design_that_never_tags`` and
       ``test_check_accepts_one_listed_one_overflowing``
   * - R3
     - The last root's line arrives in the cycle a token arrives, and the root
       enters the filter a cycle later. The ingest already reports idle while
       the work counter's registered zero flag does not yet show the root, so
       the token leaves white and termination is declared with the root
       unscanned.
     - High (plan text)
     - The plan states that every other passive term must have held for
       longer than the counter's delay. The termination unit holds them for
       five cycles against the counter's four.
     - ``formal_term_safe_idle`` (the ingest's idle a free input that may rise
       as its last root enters the filter), ``formal_term_cover_idle`` (that
       root entering as a token arrives, with the zero flag still set),
       ``formal_term_safe``
   * - R4
     - Both slots mark, slot 0's stack holds 256 entries and slot 1's 255.
       Slot 1's push fills the array, and with a watermark of exactly half
       neither stack is above it, so neither spills and both jobs hang.
     - High (plan text)
     - The plan gives a split mark of 240 entries, used while split and
       whenever the array is full.
     - ``unit_stack`` (256 entries of slot 0 and 254 of slot 1 in the array,
       one more of slot 1 in its top buffer, then slot 1's pushes; slot 0 at
       the mark and one pair below it with either slot filling the array;
       both one pair below the mark while split; each with a spill, pushes
       taken again and a full drain under the cycle watchdog),
       ``formal_stack_reach``
   * - R5
     - One instance's header block write returns SLVERR long after DONE, while
       the others have completed and loaded the next job. An ABORT for the
       finished tag would be recorded as a job not yet loaded and kill a later
       job with the same tag.
     - Medium (plan text)
     - A list or header write that fails after DONE ends that instance's job
       with AXI_ERROR and sends no ABORT, as every write of the flush does.
     - ``top_disc_wfault_header`` (header block), ``top_disc_wfault_beat_header``
       (partial beat and header), each at one instance with the others OK and
       the same job run again clean, ``unit_job`` (faults on a list beat and
       the header block in the flush)
   * - R6
     - The four beat buffers alone cost about 3,100 cells at three cells a
       bit, so the change's 10,000-cell budget did not close.
     - Low
     - The change is budgeted at 12,000 cells, about 95,200 in all, still
       below 100,000.
     - ``make synth`` and ``make synth-units`` (figures in the README and in
       the microarchitecture document, section 6)

12 Faults found in the built instance
=====================================

The faults below were found in the built instance after the discovery
change, by cases worked through the design and its specification, and fixed.
Each fix comes with a test that failed before it.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - F1
     - Instance 1 is rung 300 cycles after the ABORT of tag 252 has passed
       it, records the tag, loads the job and ends REMOTE_ABORT. The record
       never ends, so the START of the job 128 tags later is dropped as
       behind it and that job never ends. A run of 127 failed descriptors at
       one instance leaves its loaded tag as far behind, with the same
       effect.
     - High
     - The record ends at the slot's next load, and a failed descriptor
       takes its tag as the loaded tag (interface specification, section
       7.3).
     - ``top_abort_tag_recorded``, ``top_abort_tag_recorded_full``,
       ``unit_ring``, ``model_ring_tags``
   * - F2
     - Tag 0 is aborted at instance 2, 255 clean jobs follow, and tag 0 is
       aborted there again. The tag was still kept as sent, so no ABORT
       leaves instance 2 and the other three instances wait for good.
     - High
     - An instance keeps a sent tag only for the job it was sent for, as
       section 7.3 states, and a new sent tag never pushes out one still
       kept.
     - ``top_abort_tag_sent``, ``top_abort_tag_sent_full``, ``unit_ring``,
       ``model_ring_tags``
   * - F3
     - The host hands over a SATB entry after the close, once the ring has
       drained. The instance reads it after the token has passed, the record
       is written with its reads open, and the REFs it makes are counted by
       the next job, which never terminates.
     - High
     - From the cycle the closed ring is drained to the next load, no entry
       is fetched, and the ingest's idle holds that state (section 5.5).
     - ``top_satb_after_close_24``, ``top_satb_after_close_60``,
       ``top_satb_after_close_8``, ``unit_ingest``,
       ``formal_ingest_ingest_reads``, the check of every top-level run that
       no SATB read follows DONE
   * - F4
     - While slot 0's writes wait 1,500 cycles for their responses, slot 1
       is aborted. A slot 0 read held by a write to its line blocks slot 1's
       reads behind it in the read path, and slot 1's record comes 1,984
       cycles late.
     - Medium
     - Each slot has its own read lane, and a read waits only for a write of
       its own slot to its line (section 2.3).
     - ``top_two_abort_late_writes_1``, ``unit_mem``, ``formal_mem_lanes``
   * - F5
     - A bitmap fill faults while mark requests merge on its line. A later
       request joins the faulted MSHR, which waits for the slot's abort, and
       the join assertion fires on this legal input.
     - Low
     - The assertion allows a join to a faulted MSHR, and a second assertion
       holds that such an MSHR leaves its fault state only at the abort.
     - ``unit_markbit_slots``, ``top_rfault_bitmap_packed_lines``,
       ``top_rpoison_bitmap_packed_lines`` (these two did not reach the
       join before the fix)
   * - F6
     - A CTRL abort reaches the job unit in the cycle of the termination
       unit's DONE pulse, and the assertion that no termination is declared
       during an abort fires. The abort wins, as section 9 states.
     - Low
     - The assertion checks the abort of the cycle before the pulse.
     - ``top_abort_done_1_small_64``, ``top_abort_done_2_small_64``,
       ``unit_ring``, ``unit_job``
   * - F7
     - After an aborted job's record, STATUS bit 1 stays set until the next
       load, and the slot's work count stays above zero, so
       ``obs_work_idle_o`` stays low.
     - Low
     - STATUS bit 1 clears with the record, and the work count is cleared
       while the slot aborts (section 8.4).
     - ``top_abort_idle``, ``unit_job``, ``unit_ring``, the check of every
       top-level run at each record
   * - F8
     - ``rst_ni`` of one instance falls and rises while the clock is low. The
       core is cleared, but the link reset flops never see the pulse, so the
       links stay up, the instance holds no egress credit, and the next job
       hangs. A reset falling just before an edge could also let a
       neighbour take a partly cleared ABORT as DONE.
     - High
     - One synchronizer resets the core and the ring links together at
       clock edges. Its catch flops keep a pulse that no edge sees and
       stretch it to two cycles of internal reset (interface specification,
       section 3). The message flops are not reset and are shown only with
       a valid.
     - ``unit_ring`` (reset pulses no edge sees, and of one cycle),
       ``top_reset_between_edges_back_to_back_1``,
       ``top_reset_short_back_to_back_2``, ``formal_ring_reset``
   * - F9
     - Functions of the job and live-byte units read module signals outside
       their arguments and are called from continuous assignments, which a
       simulator that follows the standard evaluates only when an argument
       changes.
     - Medium
     - Every function of the RTL takes its inputs as arguments.
     - ``elab_top``, which fails on such a read
   * - F10
     - ``rst_ni`` of one instance falls late in a cycle in which it sends a
       message to the next instance. Its ``ring_out_valid_o`` and
       ``ring_out_up_o`` fall within the setup time of the neighbour's flops,
       whose buffer count, write pointer and link-up flop can take different
       levels or go metastable, so a stale entry can be taken as a message of
       the current job.
     - High
     - The internal reset is taken at clock edges through one synchronizer,
       which stretches it to two cycles, and the flops of the ring links, the
       interrupts and the activity outputs have a synchronous reset, so each
       of these outputs changes only just after a rising edge and within the
       output delay. The neighbour sees the link
       go down at an edge and takes the last message whole with its valid,
       or none (interface specification, section 3).
     - ``top_reset_mid_cycle_1``, ``top_reset_mid_cycle_2``, the edge check
       of every top-level run, ``unit_ring`` (reset between edges while
       sending and returning credits), ``unit_common`` (synchronizer cases),
       ``formal_rst_sync``, and the layout check that no clear pin reaches a
       ring, interrupt or activity port
   * - F11
     - ``rst_ni`` of one instance falls between edges while its AXI4 master
       holds ARVALID, AWVALID or WVALID high under backpressure, or while its
       register port has a write or read response pending. The valid is still
       high at the first and second edges with ``rst_ni`` low, against the
       AMBA AXI and ACE Protocol Specification, section A3.1.2. At power-up
       these outputs are undefined until just after the second edge with
       ``rst_ni`` low.
     - High
     - A port enable in the synchronizer, cleared by ``rst_ni`` and set
       with the release of the internal reset, gates the three AXI4 valids
       and the two register port response valids. They are low from the fall
       of ``rst_ni`` until the internal reset is released (interface
       specification, section 3).
     - ``top_reset_valid_axi_1``, ``top_reset_valid_axi_2``,
       ``top_reset_valid_lite_1``, ``top_reset_valid_lite_2``, the reset
       valid check of every top-level run, ``formal_rst_sync``,
       ``unit_common``, and the reset from X of ``make gate``
   * - F12
     - ``rst_ni`` of one instance is low for less than a cycle, and the
       register interconnect, which shares ``rst_ni``, leaves reset and
       starts a write and a read at once. The instance's readies are still
       high at the first and second edges after the fall, so the port takes
       both, and the internal reset asserted just after the second edge
       drops them. No response ever comes and the host hangs.
     - High
     - The port enable also gates the five readies of both ports, so no
       port takes a transfer from the fall of ``rst_ni`` until the release,
       and the far side's transfer waits for it.
     - ``top_reset_pulse_access_1``, ``top_reset_pulse_access_2``, the
       reset valid check of every top-level run, and the reset from X of
       ``make gate``
