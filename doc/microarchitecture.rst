.. ============================================================================
.. microarchitecture.rst : units, pipelines, RAMs and budgets
.. ============================================================================

==================================
Shannonbridge-GC microarchitecture
==================================

1 Design
========

An instance is one top module, ``sbg_top``, built from ten units and a few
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
Mark stack               ``sbg_stack``      512-entry stack with spill and fill
Object scanner           ``sbg_scanner``    Header and descriptor fetch, slot extraction, chunking
Memory request unit      ``sbg_mem``        AXI4 master, read tags, write queue, range guard
Forward ring port        ``sbg_ring``       Credited ring ingress, egress and pass-through
Termination detector     ``sbg_term``       Work count, start barrier, token, DONE and ABORT
=======================  =================  ========================================================

The common parts are ``sbg_fifo``, ``sbg_rr_arb``, the RAM wrappers
``sbg_ram_sp`` and ``sbg_ram_1r1w``, and the reset synchronizer
``sbg_rst_sync``. Every size is a field of ``sbg_cfg_t`` in ``sbg_pkg``, and
the memory request and response structs are type parameters of the units that
use them.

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

Units talk through valid/ready channels. Every memory access goes through the
memory request unit, which returns read data on one shared bus with a valid bit
per client.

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
Scanner            A continuation pushed                             A continuation chunk finished
Live-byte unit     None                                              An object's size applied to a read entry
=================  ================================================  =============================================

The scanner sends an object's live-byte add only after every slot of its first
chunk has entered the filter and its continuation is pushed, so children are
counted before their parent retires. The counter registers its per-cycle delta
and its zero flag. The other terms of passive (egress queue empty, ingest idle,
no read outstanding) must hold for the counter's full latency before they count,
because a reference handed from the ingest unit to the filter leaves the ingest
unit idle a cycle before the count shows it.

4 Units
=======

Each unit is described in a document of its own in ``doc/microarchitecture``,
which gives its pipeline, storage, ordering rules, proofs and unit synthesis
estimate. The documents are listed below.

====================  ==========================================
Unit                  Document
====================  ==========================================
Memory request unit   ``doc/microarchitecture/mem.rst``
Job and register      ``doc/microarchitecture/job.rst``
Root and SATB ingest  ``doc/microarchitecture/ingest.rst``
Reference filter      ``doc/microarchitecture/filter.rst``
Mark-bit unit         ``doc/microarchitecture/markbit.rst``
Mark stack            ``doc/microarchitecture/stack.rst``
Object scanner        ``doc/microarchitecture/scanner.rst``
Live-byte unit        ``doc/microarchitecture/livebytes.rst``
Forward ring port     ``doc/microarchitecture/ring.rst``
Termination detector  ``doc/microarchitecture/term.rst``
====================  ==========================================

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
Scanner line buffer    64 x 128, 1R1W              two fakeregfile_64x64   1 KiB
Total                                                                      16 KiB
=====================  ==========================  ======================  ======
