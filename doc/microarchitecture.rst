.. ============================================================================
.. microarchitecture.rst : units, pipelines, RAMs and budgets
.. ============================================================================

==================================
Shannonbridge-GC microarchitecture
==================================

1 Design
========

An instance is one top module, ``sbg_top``, built from eleven units and a few
common parts. All logic runs on ``clk_i`` at 575 MHz (1,739 ps). Every 48-bit
add or compare takes two pipeline stages, and so does the 64-bit subtraction in
the filter. No path goes through a RAM read and a compare in the same cycle.

The units are listed below with the files that hold them.

=======================  =================  ========================================================
Unit                     Module             Function
=======================  =================  ========================================================
Job and register unit    ``sbg_job``        Registers, job ring fetch and descriptor check, context,
                                            completion ring, abort, interrupt
Root and SATB ingest     ``sbg_ingest``     Root array and SATB buffers into the filter
Reference filter         ``sbg_filter``     Decoding, checks, owner selection
Mark-bit unit            ``sbg_markbit``    Write-back bitmap cache, MSHRs, test-and-set
Live-byte accumulator    ``sbg_livebytes``  Write-combining region counts
Reference list writer    ``sbg_reflist``    Discovery list beats and header block of each slot
Mark stack               ``sbg_stack``      512-entry stack with spill and fill
Object scanner           ``sbg_scanner``    Header and descriptor fetch, slot extraction, chunking
Memory request unit      ``sbg_mem``        AXI4 master, read tags, write queue, range guard
Forward ring port        ``sbg_ring``       Credited ring ingress, egress and pass-through
Termination detector     ``sbg_term``       Work count, start barrier, token, DONE and ABORT
=======================  =================  ========================================================

The common parts are ``sbg_fifo``, the two-entry skid buffer ``sbg_skid``,
the one-entry input register ``sbg_bypass``, ``sbg_rr_arb``, the RAM wrappers
``sbg_ram_sp`` and ``sbg_ram_1r1w``, the flop array ``sbg_flop_ram`` and the
reset synchronizer ``sbg_rst_sync``. The spare outputs of ``sbg_skid`` show the
entry behind the head, and ``clear_i`` empties both entries and drops an input
offered in the same cycle. Every size is a field of ``sbg_cfg_t`` in ``sbg_pkg``, and
the memory request and response structs are type parameters of the units that
use them.

Only the synchronizer sees ``rst_ni``. Its two catch flops are cleared by
``rst_ni`` and pass a one along at every rising edge while ``rst_ni`` is high.
A pulse that no edge sees still clears them, and the second catch flop
stretches every reset to two cycles at least. Two flops without reset carry its
level on, and the last of them is the internal reset. It is asserted just after
the second rising edge after ``rst_ni`` falls and released just after the
fourth after it rises. The internal reset clears every control flop of the
instance through its asynchronous clear, except the edge flops, which have a
synchronous reset and load their reset values at the next edge. These are the
five ring link flops (forward ring port document, section 2) and the eight
flops in ``sbg_top`` that register ``irq_o`` and the activity outputs once
more. The core and both ring links therefore go through one reset together.

The memory fabric and the register interconnect are reset by ``rst_ni``
itself, and the rule that a master's and a slave's valids are low in reset
(AMBA AXI and ACE Protocol Specification, section A3.1.2) holds at every edge
with ``rst_ni`` low, so the synchronizer also has a port enable. This flop
is cleared by ``rst_ni`` and loads the second catch flop ANDed with the first
synchronizer flop at every rising edge. It falls with ``rst_ni``, between
edges included, and rises with the release of the internal reset, unless
``rst_ni`` has fallen again after the third edge of that release. It
therefore equals the second catch flop ANDed with the internal reset, without
the glitch that a gate would give at the end of a short pulse. Ten AND gates
in ``sbg_top`` gate the units' valids and readies of both ports with it. A far
side that leaves reset after a short low of ``rst_ni`` therefore finds no
ready until the units have been through their reset, and its transfer waits
instead of being lost. The ten handshake outputs change at a rising edge or
when ``rst_ni`` falls, and every other output changes only as a result of a
rising edge (interface specification, section 3).

At power-up the two synchronizer flops start at no defined level, so the
internal reset is unknown until the second rising edge with ``rst_ni`` low,
and the logic may run from random state for those edges. The ten handshake
outputs are low all the while, because the port enable is cleared by
``rst_ni``. The
memory fabric and the register interconnect, which share ``rst_ni``, are in
reset meanwhile. The neighbours are held in reset at power-up as well, and their
own internal resets clear whatever the instance sent them in those edges.

2 Reference path
================

A reference enters the filter from the ingest unit or from the scanner. A
local reference goes to the mark-bit unit as a granule index, and a remote one
goes to the ring egress queue. A REF message for this instance goes from ring
ingress straight to the mark-bit unit, ahead of local requests. A newly set
mark is pushed onto the mark stack as an object entry. The scanner pops
entries, reads the header line and the type descriptor, checks the object,
names its region to the live-byte accumulator, and feeds every slot back into
the filter.

Units talk through valid/ready channels, and every input ready of a unit comes
from a flop (a skid buffer, a one-entry input register, or admission only while
a queue has room for everything in flight), so no stall chain crosses a unit or
runs through more than one pipeline stage. Every memory access goes through the
memory request unit, which returns read data on one shared bus with a valid bit
per client. It starts a line of a delivery class only while that class's room
flop is high, so a client without room never holds up another (memory request
unit document, section on delivery).

3 Work counting
===============

The termination detector keeps the instance's count of outstanding work items.
The table below gives the event that adds or removes a work item at each unit.

=================  ================================================  =============================================
Unit               Adds                                              Removes
=================  ================================================  =============================================
Filter             A reference accepted from either input            A reference dropped, or handed to ring egress
Ring               A REF delivered to the mark-bit unit              None
Mark-bit unit      None                                              A mark found set, a clear completed
Scanner            Ranges, header-line slots, slot and list reads,   The same items when done, and a popped
                   clears and continuations pushed                   continuation when dispatched
Live-byte unit     None                                              An object's add (valid or invalid header)
                                                                     applied to an entry whose count was read
=================  ================================================  =============================================

The scanner counts every slot range, header-line slot group, list read and
continuation of an object when the object is dispatched, before its live-byte
add leaves, so children are counted before their parent retires (object
scanner document, section 3). The counter registers its per-cycle delta and
its zero flag. The other terms of passive (egress queue empty, ingest idle, no
read outstanding) must hold for the counter's full latency before they count,
because a reference handed from the ingest unit to the filter leaves the ingest
unit idle a cycle before the count shows it.

4 Units
=======

Each unit is described in a document of its own in ``doc/microarchitecture``,
which gives its pipeline, storage, ordering rules, proofs and unit synthesis
estimate. The documents are listed below.

=====================  ==========================================
Unit                   Document
=====================  ==========================================
Memory request unit    ``doc/microarchitecture/mem.rst``
Job and register       ``doc/microarchitecture/job.rst``
Root and SATB ingest   ``doc/microarchitecture/ingest.rst``
Reference filter       ``doc/microarchitecture/filter.rst``
Mark-bit unit          ``doc/microarchitecture/markbit.rst``
Mark stack             ``doc/microarchitecture/stack.rst``
Object scanner         ``doc/microarchitecture/scanner.rst``
Live-byte unit         ``doc/microarchitecture/livebytes.rst``
Reference list writer  ``doc/microarchitecture/reflist.rst``
Forward ring port      ``doc/microarchitecture/ring.rst``
Termination detector   ``doc/microarchitecture/term.rst``
=====================  ==========================================

5 Memories
==========

The arrays above 4,096 bits map to the ASAP7 macros below. Smaller arrays are
flops.

=====================  ==========================  ======================  ======
Array                  Organization                Macro                   Size
=====================  ==========================  ======================  ======
Bitmap cache data      256 x 256, single-port      fakeram7_256x256        8 KiB
Mark stack             two 256 x 64, single-port   fakeram_256x64          4 KiB
Read data buffer       64 x 256, 1R1W              four fakeregfile_64x64  2 KiB
Descriptor cache data  64 x 128, 1R1W              two fakeregfile_64x64   1 KiB
Scanner line storage   64 x 128, 1R1W              two fakeregfile_64x64   1 KiB
Total                                                                      16 KiB
=====================  ==========================  ======================  ======

6 Area and timing
=================

Synthesis replaces the enable multiplexer of a group of registers by an
integrated clock gate of the library (ICGx4_ASAP7_75t_R) where at least four
register bits share one enable. An enable that is late, untimed or shared by
fewer bits keeps its multiplexer. The gates are library cells placed by
synthesis, not RTL instances, so no wrapper is placed around them. The whole
instance (``make synth``) has 93,336 cells, 26,430 of them registers, with
1,642 gates for 21,492 register bits, and meets the 1,739 ps clock at the
ASAP7 slow corner with 42 ps to spare. Before reference discovery it had
83,199 cells, and the change was budgeted at 12,000 cells, about 95,200 in
all. Every unit stays a module of its own, so that each
unit can be proved equal to its RTL. The equivalence check reads each gate as
its library cell, so a gated register is proved against its RTL enable
through the gate's function, and the routed netlist is compared with the
synthesis netlist register by register. The layout builds the clock tree
through the gates and reports the setup and hold checks of every gate enable
at both corners.

The figures of each unit alone are listed below, from ``make synth-units``
against the slow corner with the 1,739 ps clock, the wire estimate and clock
gating. The two-slot column gives each unit before reference discovery, and
the budget column the cells that the discovery change was given in each unit.

=====================  ========  =========  ======  ========  ========  ========
Unit                   Cells     Registers  Gates   Two-slot  Budget    Slack
=====================  ========  =========  ======  ========  ========  ========
Object scanner         18,505    6,228      431     17,191    +2,300    +11 ps
Mark-bit unit          16,722    5,394      388     16,563              +8 ps
Job and register unit  16,392    3,659      233     15,050    +1,500    +38 ps
Memory request unit    11,470    2,430      157     12,684    +700      +18 ps
Live-byte unit         6,407     1,526      112     6,358               +23 ps
Root and SATB ingest   4,754     1,586      93      4,737               +14 ps
Mark stack             4,867     1,154      55      4,789               +19 ps
Forward ring port      2,471     1,065      74      2,442               +1 ps
Termination detector   2,189     382        7       1,996               +26 ps
Reference filter       3,986     1,323      40      2,179     +2,000    +26 ps
Reference list writer  4,107     1,670      106     new       5,500     +22 ps
=====================  ========  =========  ======  ========  ========  ========

The units together come to 91,870 cells. Every unit that the change touched
stayed inside its share: the scanner grew by 1,314 cells, the job unit by
1,307 and the filter by 1,807, and the list writer has 4,107. The memory unit
shrank by 2,529 cells, because the change of its write clients from four to
five was taken as the occasion to select the write request by the one-hot
grant instead of a five-way index. The scanner also dropped its per-read fault
carries when its fault address moved to two stages. The job unit stays over
its two-slot budget of 13,870 cells, by its second page and context.

The later repairs added 1,315 cells to the memory unit for a read lane per
slot, and 656 cells in all to the other units for the single reset, the kept
tags, the SATB drain and the aborted record's drain. Before them the units
came to 89,904 cells. The synchronous reset of the ring link flops saved 5
cells in the ring port.

The paths below were the latest ones of a unit or of the instance and were
fixed in the RTL. The slack is that of ``make synth`` for an instance path and
of ``make synth-units`` for a unit path.

=========  ==============================  ==============================  ==========  ==========
Unit       Start                           End                             Before      After
=========  ==============================  ==============================  ==========  ==========
Filter     ``s2_borrow_q``                 ``s3_wild_q``                   -271 ps     path gone
Filter     ``s2_ref_q``                    ``s3_out_low_q``                -15 ps      +55 ps
Live-byte  ``add_valid_i``                 ``alloc_ready_o``               -188 ps     path gone
Live-byte  ``s1_value_q``                  ``s1_base_q``                   -88 ps      +4 ps
Live-byte  ``add_valid_i``                 ``held_q``                      -69 ps      path gone
Live-byte  ``s1_chain_q``                  ``count_q``                     -3 ps       path gone
Job        ``m_axi_wready_i``              ``u_count.spills_q``            -113 ps     path gone
Job        ``state_q``                     ``u_count.objects_q``           -14 ps      +27 ps
Job        ``u_check.issue_sum_q``         ``u_check.u_add.low_sum_q``     +17 ps      path gone
Ingest     ``ctx_i`` (reference mode)      ``s1_end_low_q``                +1 ps       path gone
Mark-bit   ``ring_granule_i``              ``ring_ready_o``                +32 ps      path gone
Memory     response ready of a client      read buffer address             +24 ps      path gone
Scanner    ``u_list.word_q``               ``work_inc_o``                  +1 ps       +35 ps
Filter     ``s1_ref_q`` (instance)         ``s2_high_diff_q``              -41 ps      path gone
Scanner    ``u_job.desc_q`` (instance)     ``u_object.s3_bad_lo_q``        -12 ps      path gone
=========  ==============================  ==============================  ==========  ==========

The filter now subtracts the heap base in four 16-bit chunks and applies the
borrows in the next stage. A whole-instance synthesis built both 32-bit sums as
ripple chains, although each unit alone met the clock. The scanner's
bad-address low half was split over two stages in the same way, but it is
again one 32-bit add, in stage 4 of the lookup, since the scanner's area cut.
The instance meets the clock with it. The latest path of ``make synth`` runs
from the memory unit's delivery id (``u_rd.d1_id_q``) to the low half of the
scanner's fault address (``fault_low_q``).


7 Performance
=============

7.1 Throughput and termination latency
--------------------------------------

Throughput and termination latency are measured by ``make perf`` on four
instances, with the memory answering every read in 120 cycles and taking every
request at once. Throughput is the number of objects an instance marks per
1,000 cycles in the middle 80% of the job, which runs from the doorbells to the
write response of the last completion record. Termination latency is counted
from the last rise of any ``obs_work_idle_o`` to termination. The rows of
``dv/lists/perf.list`` gave the results below.

========================  =============================  ==================  ===============  ==========
Row                       Heap                           Target              Objects per      Latency
                                                                             1,000 cycles,
                                                                             lowest instance
========================  =============================  ==================  ===============  ==========
``perf_bench4m``          4 MiB, one region per          At least 60, at     70.2             48 cycles
                          instance                       most 200 cycles
``perf_bench64m``         64 MiB, 16 regions per         None                18.1             54 cycles
                          instance
``perf_last_new_region``  Last object opens a new        At most 200 cycles  Not used         22 cycles
                          region, 400-cycle write
                          responses
========================  =============================  ==================  ===============  ==========

7.2 Occupancy monitor
---------------------

The testbench module ``sbg_perf_inst`` is connected to each instance in
``tb_top`` by hierarchical reference and only reads its signals, so it
changes nothing in the design. Under ``+measure`` it keeps running totals,
samples them every 128 cycles and, once every completion record has been
written, prints the lines below over the middle 80% of the job, with the
window edges taken at the nearest sample. ``make perf`` prints the
``MEASURE`` lines of every row when it ends.

=====================================  ========================================================
Line                                   Figure of instance i
=====================================  ========================================================
``window <i> <n> cycles <m> objects``  Cycles of the window and objects marked in it
``read_tags <i>``                      Average read tags in use, of 32
``read_tags_all_busy_pct <i>``         Percentage of cycles with all 32 read tags in use
``scan_ingest_tags <i>``               Average read tags held by the scanner and the ingest
                                       unit, whose cap is 22
``mshrs_busy <i>``                     Average MSHRs in use, of 8
``mshrs_all_busy_pct <i>``             Percentage of cycles with all 8 MSHRs in use
``mark_requests_per_object <i>``       Requests taken by the mark-bit unit from the filter and
                                       from the ring, per object marked
``bitmap_misses_per_object <i>``       MSHRs allocated per object marked
``stack_spills <i>``                   Spill blocks of eight entries written
``stack_fills <i>``                    Fill blocks of eight entries started
``local_stall_pct <i>``                Percentage of cycles in which a filter request waits at
                                       the mark-bit unit's input
``ring_stall_pct <i>``                 The same for a REF from the ring
``pop_wait_pct <i>``                   Percentage of cycles in which the scanner could pop and
                                       the stack was empty
=====================================  ========================================================

7.3 Limits of the 64 MiB heap
-----------------------------

The 64 MiB heap is held to about 18 objects per 1,000 cycles by bitmap misses
and the eight MSHRs that carry them. Each instance owns 16 MiB of the heap,
whose bitmap is 128 KiB, while the bitmap cache holds 8 KiB (1 MiB of heap).
The references of the benchmark heap fall anywhere in the owner's regions, so
94% of the mark requests miss. The figures of ``make perf`` (perf_bench64m)
over a window of 13,450,240 cycles are listed below.

====================================  ==========  ==========  ==========  ==========
Figure                                Instance 0  Instance 1  Instance 2  Instance 3
====================================  ==========  ==========  ==========  ==========
Objects per 1,000 cycles              18.1        18.1        18.1        18.1
Objects marked in the window          243,694     243,676     243,616     244,022
Read tags in use, average             14.9        14.9        14.9        14.9
Cycles with all 32 read tags in use   0.0%        0.0%        0.0%        0.0%
Scanner and ingest tags, average      7.8         7.8         7.8         7.8
MSHRs in use, average                 7.79        7.79        7.79        7.79
Cycles with all 8 MSHRs in use        79.1%       79.2%       79.1%       79.1%
Mark requests per object              3.27        3.27        3.28        3.27
Bitmap misses per object              3.07        3.07        3.07        3.07
Stack spills (blocks of 8)            7,035       7,046       7,102       7,018
Stack fills (blocks of 8)             9,798       9,809       9,780       9,756
Cycles with a filter request waiting  94.1%       94.1%       94.1%       94.1%
Cycles with a ring REF waiting        4.3%        4.3%        4.3%        4.3%
Cycles with the scanner starved       0.0%        0.0%        0.0%        0.0%
====================================  ==========  ==========  ==========  ==========

An instance misses 3.07 x 18.1 / 1,000 = 0.056 times per cycle, and with 7.79
MSHRs in use each miss holds its MSHR for about 140 cycles, of which 120 are
the memory's latency. Eight MSHRs therefore carry at most 8 / 140 misses per
cycle, or 18.6 objects per 1,000 cycles at 3.07 misses per object, and the
benchmark reaches 97% of that bound. Admission to the mark-bit unit waits for
a free MSHR, so the filter's requests wait in 94% of the cycles and the
scanner stalls behind the filter with entries still on the stack.

The other resources have room. The read tags average 14.9 of 32 and are never
all in use, and the scanner and ingest unit hold 7.8 against their cap of 22.
The stack spills and fills about 1.3 blocks per 1,000 cycles, against 56
bitmap line reads per 1,000 cycles.

The 4 MiB heap gives one region per instance, whose bitmap fits the cache, so
no bitmap line misses in the window. The stack has an entry whenever the
scanner can pop, the mark-bit unit takes the filter's requests at once in
99.5% of the cycles and no read tag limit is reached, so the limit of that
benchmark lies within the scanner. Its figures (``make perf``, perf_bench4m, 211,200 cycles) are
listed below.

====================================  ==========  ==========  ==========  ==========
Figure                                Instance 0  Instance 1  Instance 2  Instance 3
====================================  ==========  ==========  ==========  ==========
Objects per 1,000 cycles              70.2        71.2        71.5        71.6
Objects marked in the window          14,828      15,047      15,098      15,125
Read tags in use, average             15.9        15.8        15.9        15.9
Cycles with all 32 read tags in use   0.0%        0.0%        0.0%        0.0%
Scanner and ingest tags, average      15.7        15.6        15.7        15.6
MSHRs in use, average                 0.00        0.00        0.00        0.00
Cycles with all 8 MSHRs in use        0.0%        0.0%        0.0%        0.0%
Mark requests per object              3.42        3.33        3.33        3.33
Bitmap misses per object              0.00        0.00        0.00        0.00
Stack spills (blocks of 8)            422         411         429         421
Stack fills (blocks of 8)             615         575         587         576
Cycles with a filter request waiting  0.5%        0.5%        0.5%        0.5%
Cycles with a ring REF waiting        0.0%        0.0%        0.0%        0.0%
Cycles with the scanner starved       0.0%        0.0%        0.0%        0.0%
====================================  ==========  ==========  ==========  ==========
