.. ============================================================================
.. verification.rst : reference model, test cases and test plan
.. ============================================================================

==================================
Shannonbridge-GC verification
==================================

1 Design
========

Expected results come from a transaction-level reference model written in
Python and NumPy from the interface specification alone. A case spec in
``dv/tests/cases/`` names a heap, its roots and SATB buffers and one or more
jobs. The case generator builds the heap image, runs the model on every job and
writes a case folder, which the top-level testbench loads into its memory and
host models. The testbench compares the completion records with the expected
values and the bitmap and live-byte table bit for bit.

The files are listed below.

=============================  ==============================================================
File                           Contents
=============================  ==============================================================
``dv/model/sbg_model.py``      Reference marker: descriptor checks, decoding, marking, counts
``dv/model/sbg_heap.py``       Memory image, heap builder, random and directed heap generators
``dv/model/sbg_gen.py``        Case generator: case spec in, case folder out
``dv/model/test_model.py``     Self-tests of the model on hand-computed heaps
``dv/tests/cases/*.json``      Case specs
=============================  ==============================================================

A case folder is built with
``python3 dv/model/sbg_gen.py dv/tests/cases/<name>.json build/cases/<name>``,
and the model self-tests run with ``python3 -m pytest -q dv/model``. NumPy and
pytest are the only packages beyond the Python standard library.

2 Reference model
=================

2.1 Inputs and results
----------------------

The model marks one job at a time. Its inputs are the memory image (sparse
64-bit words), the four descriptors as written into the job rings, the address
of each descriptor, the SATB buffers handed to each instance with their ring
entry addresses, and the SATB window. Root arrays and SATB buffers are read
from the memory image, in the job's reference format. The results are listed
below.

=====================  =====================================================================
Result                 Content
=====================  =====================================================================
Status                 Per instance: OK, BAD_DESC, BAD_SATB or REMOTE_ABORT
Objects, bytes         Per instance: valid objects marked in its regions and their bytes
Bad references         Per instance: lowest and highest count allowed
Fault values           Per instance: the set of values the fault address may hold
Bitmap                 Every word of the bitmap range after the job
Live-byte table        Every word of the live-byte range after the job
=====================  =====================================================================

The model is a worklist over NumPy arrays. Each round decodes a batch of
references, tests and sets their marks, checks the newly marked objects, and
gathers every slot of the valid ones into the next batch. Chunking of
reference arrays, the ring, caches, the stack and its spill area leave no trace
in the result, so the model has none of them.

2.2 Decoding
------------

A reference is decoded by the instance that read it: the instance that was
given the root or SATB buffer, or the owner of the object whose slot holds it.
The rules are applied in the order below.

======  ===========================================================================
Step    Rule
======  ===========================================================================
1       Zero is dropped without a count
2       64-bit: offset = reference - host-virtual base over 64 bits, bad on a borrow
        or when any of bits 63:40 of the difference is set
2       Compressed: offset = 32-bit reference shifted left by 3
3       Bad when the offset is at or above the heap limit or any of bits 3:0 is set
4       Dropped without a count when the offset is at or above TAMS
5       Owner = offset bits 21:20, granule = offset bits 39:4
======  ===========================================================================

A bad reference adds one to the decoding instance's count, and its value as
read (a compressed one zero-extended) joins that instance's fault set.

2.3 Marking and object checks
-----------------------------

A granule whose mark is set, either before the job or by an earlier reference,
ends the reference. The mark of a new granule is set only when its header is
valid. A header is invalid when any of these holds:

* the descriptor offset (header bits 40:0) is not a multiple of 16, or the
  16-byte descriptor does not end at or below the heap limit;
* the code is not 0xC5, or the kind is 3;
* an instance has a granule count of zero;
* an instance with an offset list names a list that is not 64-byte aligned, or
  whose count word and entries do not end at or below the heap limit;
* the object does not end at or below TAMS.

Header bits 63:41, descriptor bits 63:32 and the fields that belong to another
kind are ignored. A valid object's size is added to its owner's objects and
bytes and to the live-byte word of its region, and its slots are gathered:
bitmap bits and offset-list entries at or past the object size are ignored,
and every element of a reference array is a slot.

The sizes are computed as in the table below (slot size 8 bytes with 64-bit
references, 4 bytes compressed).

================  ==========================================================
Kind              Size in bytes
================  ==========================================================
Instance          16 x granule count
Reference array   16 + length x slot size, rounded up to a multiple of 16
Primitive array   16 + (length << element size code), rounded up to 16
================  ==========================================================

A reference to an invalid header can mark the object again after its mark is
cleared, so the model counts each such reference once and each invalid header
at least once. For every instance, the low bound of the bad-reference count is
the decoding count plus the number of distinct invalid headers it owns that
were referenced, and the high bound is the decoding count plus every reference
to those headers. The header's offset rebuilt in the job's format joins the
owner's fault set.

2.4 Bitmap and live-byte table
------------------------------

The expected bitmap is the bitmap in memory at job start with the new marks
set. Bits at and above TAMS, and lines that no object touches, keep their value.
The expected live-byte word of a region is its value at job start plus the bytes
of its valid objects, saturated at 0xFFFFFFFF. Words of the table past the last
region keep their value.

2.5 Aborted jobs
----------------

A descriptor that fails any rule of the descriptor check gives BAD_DESC on its
instance, with the descriptor address as the only fault value and zero counts,
and REMOTE_ABORT on the other three. The statuses of a job that ends in an
abort follow from its causes, as listed below. An instance that took DONE before
any cause reached it keeps OK, and no other instance completes with OK.

=====================================  ==========================================
Instance                               Status
=====================================  ==========================================
Reset during the job                   No record
With a cause of its own (CTRL, fault)  The status of that cause
Neighbour of a reset instance          LINK_DOWN
Any other                              REMOTE_ABORT
=====================================  ==========================================

The model gives these statuses without timing, so it names only the causes
that came first. The testbench applies the same rules to the order of the
events it sees at the ports. A SATB buffer that is misaligned or leaves
the window gives BAD_SATB on its instance with the ring entry address as the
fault value, and REMOTE_ABORT on the others. After an abort the bitmap and
live-byte table are not predicted, and the counts of the aborting instances are
predicted only when the job has no roots and no SATB buffers.

2.6 Limits
----------

The model holds the heap as one dense array, so it refuses a heap limit above
1 GiB. It also refuses an offset list with a count above 4,095 or an entry that
is not a multiple of the slot size, and four descriptors that disagree on the
heap, the bitmap or the table. The specification defines none of these, and the
generators never produce them.

3 Heap builder and generators
=============================

3.1 Memory map
--------------

Cases place their data at the device addresses below. The job, completion and
SATB rings lie at 0xF000_0000_0000 and above, where the testbench keeps them.

===================  ====================  ======================================
Range                Device address        Notes
===================  ====================  ======================================
Heap                 0x0010_0000_0000      Host-virtual base 0x7F3A_0000_0000
Bitmap               0x0020_0000_0000
Live-byte table      0x0021_0000_0000
Spill area           0x0030_0000_0000      16 MiB per instance, 4,096 blocks used
Root arrays          0x0040_0000_0000      16 MiB per instance, 1 MiB per job
SATB window          0x0050_0000_0000      256 MiB, 16 MiB per instance
===================  ====================  ======================================

Type descriptors and offset lists take the first 16 KiB of the heap, so no
object lies at offset zero, which a compressed reference cannot name.

3.2 Heap generators
-------------------

The builder places instances with a reference bitmap or an offset list,
reference arrays and primitive arrays at a chosen region or offset, and writes
references in either format. The generators below use it, each on a fixed seed.

==================  ==========================================================================
Generator           Heap
==================  ==========================================================================
``random``          Mixed objects in a given number of regions: ten instance types, or as many
                    as given (some with bitmap bits or list entries past their size), reference
                    arrays of 250 to 700 elements or a given span, primitive arrays, 10% null
                    slots; optional TAMS through an object, invalid headers, bad slots, SATB
                    buffers and free space of up to ``gap_bytes`` after each object
``bench``           Every region filled with instances of 32, 48 and 64 bytes holding two,
                    three and four references on average, a quarter of them to other owners,
                    and roots spread over the four instances
``explicit``        Types, objects, roots and SATB buffers listed one by one in the case spec
``cycles``          Self-references, a two-cycle, a cycle through every owner, a local cycle,
                    an offset-list object pointing at itself, an unreachable cycle
``long_array``      Reference arrays of given lengths over leaves in every region
``same_object``     Many objects of instances 0 to 2 referencing two objects of instance 3
``spill``           A wide array of instance 0 over nodes with two children each, and arrays
                    of the other instances pointing into instance 0
``last_remote``     One chain through the four owners ending in an object of instance 0
``satb``            A heap reached mostly through SATB buffers
``last_header``     A chain of 64-byte aligned objects of instance 0 whose last object holds
                    three references inside its header line, with a bitmap or offset-list type
``list_uncached``   Hub arrays on every instance whose elements are offset-list objects, each of
                    a type and list of its own, with slots to leaves and to each other
``nested_arrays``   Reference arrays on every instance whose elements are reference arrays, 5%
                    of them 257 to 800 elements long, over leaves in eight regions
``new_region``      One chain of instance 0 through 16 regions, ending in an object alone in a
                    17th region whose live-byte word shares a table line with the first region
``hop_chain``       One chain rooted at instance 0 whose every slot names an object of the next
                    owner
``next_fan``        Reference arrays on every instance naming leaves of the next instance only,
                    one leaf per 8 KiB, so every reference misses the next instance's bitmap
                    cache
``packed``          Objects of two granules packed at the start of one instance's region, each
                    naming two of them, and an array on each other instance naming them at
                    random (on the owner too, two lines further on, when asked)
==================  ==========================================================================

4 Case specs and case folders
=============================

4.1 Case spec
-------------

A case spec is a JSON object with the fields below.

===============  =============================================================================
Field            Meaning
===============  =============================================================================
description      One line copied into ``case.txt``
mode             64 or 32 (compressed references)
heap             ``recipe`` (a generator of section 3.2), ``seed`` and generator parameters
jobs             List of job blocks, run back to back on the same heap and bitmap
ci               False for cases that the per-landing tests skip
slot0, slot1     A full spec for the host of each slot, in place of the fields above, for
                 two jobs at once
slot             1 for a lone job in slot 1
data_base        Device address of slot 1's heap and data, in place of the usual offset
                 (slot 1 only)
spacing          Distance of the spill heap's objects, so its bitmap spans more lines
===============  =============================================================================

Every job block takes the optional fields below.

===============  =============================================================================
Field            Meaning
===============  =============================================================================
roots            ``all`` (default), ``none``, or a fraction of each instance's roots
satb             ``all`` (default) or ``none``
tams             TAMS of this job, in place of the heap's
clear_bitmap     Zero the bitmap range before the job (default true)
clear_live       Zero the live-byte range before the job (default true)
live_seed        Region to initial live-byte value, poked before the job
bad_desc         List of descriptor word overrides: instance, word and value
inject           List of read faults: kind and device address or object name and byte, or
                 kind and ``slot_line`` with an instance (section 4.3)
expect           Per instance, completion values that replace the model's (inject cases,
                 aborted jobs with roots or SATB buffers, a full spill area)
spill_blocks     Spill area size in blocks
root_offset      Bytes added to every root array base (4 puts a compressed array off a word)
satb_window      SATB window of this job, each edge given against the start or end of one
                 buffer as instance, buffer index, ``start`` or ``end``, and bytes added
satb_shift       Bytes skipped before an instance's buffers of this job (4 misaligns
                 64-bit buffers)
window           Memory window of the slot for this job, as base and limit
doorbells        The instances whose doorbell is rung (fewer than four: the go never comes)
seq              Sequence index of this job, which the later jobs count on from
abort            A CTRL abort of one ``instance`` after a ``delay`` in cycles, HOST_ABORT
                 there and REMOTE_ABORT elsewhere (with ``doorbells``: the delay from the
                 CTRL write to the other doorbells)
repeat           Times the job runs in a row (a plain job only)
start            A point in the other slot's job to wait for before the doorbells
                 (``after`` one of active, marks, blocks, done, go, lines, full, cycles,
                 with a ``value``)
hold_record      Keep the slot's completion ring full, so its record waits
heap             A heap of this job's own, placed ``heap_shift`` (default 4 GiB) above the
                 slot's heap in the same image, with the same reference size and no mutator
===============  =============================================================================

A two-slot case reuses the heap image of slot 0 at slot 1's device base, which
lies 0xF100_0000_0000 above slot 0's, with slot 1's rings 0x0F00_0000_0000
above slot 0's rings, so the two hosts' memory is disjoint.

4.2 Case folder
---------------

The generator writes the files below. Numbers are hexadecimal without a prefix,
and ``#`` starts a comment.

==================  ==========================================================================
File                Contents
==================  ==========================================================================
``mem.hex``         Initial memory: one ``<address> <word>`` line per nonzero 64-bit word
``case.txt``        Host program: SATB window, then per job block the host writes, the four
                    descriptors, SATB buffers, injected faults, expected completions and the
                    check file
``check_<n>.hex``   Every word of the bitmap and live-byte ranges after job block n (an OK
                    job only)
``slot1/``          The same files for the host of slot 1 in a two-slot case
==================  ==========================================================================

The commands of ``case.txt`` are listed below.

===================================================  =============================================
Command                                              Meaning
===================================================  =============================================
``satb_win <base> <size>``                           SATB window of every instance
``job``                                              Starts a job block
``zero <base> <bytes>``, ``poke <addr> <word>``      Host writes before the doorbells
``desc <inst> <w0> ... <w7>``                        Descriptor of one instance
``satb <inst> <addr> <count>``                       SATB buffer handed over after the doorbells
``inject <kind> <addr>``                             Every read of the 32-byte beat returns slverr,
                                                     decerr or poison
``expect <inst> <status> <objects> <bytes> <min>``   Completion record of one instance, with the
``<max>``                                            bad-reference count between min and max
``fault <inst> <value>``                             One acceptable fault address (none: zero)
``check <file>``                                     Memory compared after the block
``end``                                              Runs the block and checks it
``window <base> <limit>``                            Window of the slot, written in the
                                                     management page
``ring <mask>``                                      Instances whose doorbell is rung
``wait_other <kind> <n>``                            Waits for a point in the other slot's job
``hold_record``                                      Keeps the completion ring full
``seq <index>``                                      Sequence index of the block
``abort <inst> <delay>``                             CTRL abort of one instance (testbench
                                                     document, section 6.1)
``repeat <n>``                                       Runs the block n times in a row
``data_base <addr>``                                 Lowest address of slot 1's memory, for the
                                                     testbench's slot of an access
===================================================  =============================================

The job blocks of a case use sequence indices 0, 1, 2 and so on, or from the
index of a ``seq`` line on, so the fault address of a rejected descriptor is
its job ring slot for that index. The host
closes every SATB ring after the block's buffers have been handed over.

4.3 Slot line faults
--------------------

An inject with ``slot_line`` faults the first beat of a line that the named
instance reads for the slots of an object, not for a header. The generator
picks it from the model's result of the job: a line that holds a slot of an
object marked and owned by that instance in its first 32 bytes, and no header
of any object. Only slot reads can touch such a line, and a read of its first
beat is certain, so the fault address is the line's device address whether
the scanner reads the line whole or by beats. The expected records follow from
section 5.8 of the interface specification, as listed below.

=================  ===========================================================
Instance           Expected record
=================  ===========================================================
The named one      POISON for ``poison``, AXI_ERROR for ``slverr`` and
                   ``decerr``, with the line's device address as fault address
Every other        REMOTE_ABORT, fault address 0
=================  ===========================================================

Counts are not compared for these records. A job may hold one such inject.

5 Cases
=======

The cases are listed below with the behaviour each one covers.

====================  ====  ====================================================================
Case                  Mode  Covers
====================  ====  ====================================================================
small_64              64    A small mixed heap end to end through all four instances: bitmap and
                            offset-list instances, short reference arrays, primitive arrays
small_32              32    The same with compressed references
cycles                64    Self-references, cycles through one and through all four owners,
                            duplicate roots on several instances, an unreachable cycle left
                            unmarked
long_array_64         64    Reference arrays of 0, 1, 256, 257, 771 and 2,000 elements, with chunk
                            boundaries at byte 16 or 48 of a line, elements that name the array
                            itself, nulls and duplicates
long_array_32         32    The same with compressed references
same_object           64    900 objects of instances 0 to 2 and 40 of instance 3 referencing two
                            objects of instance 3 that share a line, so REF messages for the same
                            granule arrive from two instances in consecutive cycles with local
                            requests between
spill                 64    A 3,000-element array and 6,000 children owned by instance 0, pushing
                            its stack past the spill mark while 1,800 references arrive from the
                            other instances
back_to_back          64    Three jobs on one heap and bitmap: a full job, a job with a lower TAMS
                            adding to the live-byte values left by the first, and a job with
                            seeded live-byte values that saturate, so state left in a cache by one
                            job shows in the next one's bitmap or table
last_remote           64    The last object scanned holds the only cross-owner reference still
                            to follow, so termination must wait for its REF
bad_refs              64    References past the limit, at the limit, below the base, 2^40 away
                            both ways, misaligned by 4 and 8, at and above TAMS; every kind of
                            invalid header, an object ending 16 bytes past TAMS, one ending at
                            TAMS, a descriptor ending at the limit, ignored reserved fields;
                            invalid headers referenced several times
bad_refs_32           32    Compressed references past the limit, above 2^34 and misaligned, every
                            kind of invalid header rebuilt as a compressed fault value, root arrays
                            and SATB buffers that start 4 bytes into a word
satb                  64    341 SATB buffers, 300 of them on instance 1, so its 256-entry ring
                            wraps; null entries
random_1              64    Random mixed heap in 8 regions
random_2              32    Random mixed heap, TAMS through an object, invalid headers, SATB
random_3              64    Random mixed heap in 16 regions, TAMS through an object, invalid
                            headers, bad slots, SATB
bad_desc              64    Rejected descriptors (TAMS past the limit, a reserved bit, a bitmap
                            past 2^48, a heap end past 2^64) on instances 2, 0, 3 and 1, BAD_DESC
                            on that instance and REMOTE_ABORT on the others, and a clean job after
                            each rejected one
bench4m               64    Throughput heap: 4 MiB, one region per instance, about 82,000 objects
                            marked
bench64m              64    The same kind of heap at 64 MiB, about 1.3 million objects marked
random_large_64       64    About 3,250 objects marked per instance in 96 regions, 80 types, arrays
                            of up to 2,000 elements, so live-byte entries and descriptors are
                            evicted; run with interleaved read bursts
random_large_32       32    About 3,300 objects marked per instance in 80 regions, 72 types, TAMS
                            through an object, invalid headers, bad slots, SATB
random_sparse_64      64    About 750 objects marked per instance spread over 1 MiB of each region,
                            so bitmap lines are evicted during the mark
random_regions_64     64    About 750 objects marked per instance over 24 regions each, so
                            live-byte entries are evicted from the start
last_header_slots     64    The last object scanned has all three references in its header line,
                            its descriptor is cached and the ring is otherwise idle, so termination
                            must wait for those slots; four jobs
last_header_slots_32  32    The same with compressed references
last_header_list      64    The same with an offset-list type whose entries lie in the header line
list_uncached         64    580 offset-list objects of 580 types popped together from hub arrays,
                            so header, descriptor, list and slot reads compete for read tags
nested_arrays         64    Arrays of 700 to 1,500 elements whose elements are arrays, some of them
                            several chunks long
last_new_region       64    The last object opens a 17th region of instance 0, so a dirty live-byte
                            entry in the same table line is evicted before its count is read
repeat_64             64    Twelve jobs of the small_64 heap, for the phase tests of the testbench,
                            which abort every other job
bad_satb              64    A buffer 8 bytes past the window end on instance 3, one 8 bytes below
                            the window base on instance 0 and one 4 bytes off its alignment on
                            instance 2, each job followed by a clean one, and a window whose
                            edges meet the first and last buffers exactly
spill_full            64    The spill heap with a 1,000-element array and a spill area of one
                            block, so instance 0 completes with SPILL_FULL and the spill base as
                            fault and the others with REMOTE_ABORT (given under ``expect``), then
                            the same job with the usual area
hop_chain             64    A chain of 160 objects that crosses to the next owner at every slot, so
                            work restarts behind the token and termination takes more than three
                            token rounds. The reset after the token uses it, because a REF reaches
                            each instance after the token has left it.
next_fan              64    640 references from each instance to leaves of the next one, for the
                            aborts and resets against a busy next instance. With the next
                            instance's reads slowed, its ingress buffer fills with REFs of the
                            instance before it.
abort_tag_recorded    64    The small_64 heap with two roots per instance. Tag 252 (index
                            0xFFFF_FFFC) is rung at instances 0, 2 and 3 and aborted by CTRL at
                            instance 2, and instance 1 is rung 300 cycles later, after the ABORT
                            has passed it. Clean jobs of tags 253, 124, 251, 252 and 253 follow,
                            reached by forward jumps of the sequence index.
abort_tag_sent        64    The same heap. Tag 0 aborted by CTRL at instance 2, clean jobs of tags
                            1, 128 and 255, tag 0 again (index 256) aborted at instance 2, and a
                            clean job.
abort_tag_*_full      64    The same two cases with every job in between, 257 jobs after the
                            recorded tag and 255 between the two aborts of tag 0
abort_idle            64    The random_1 heap with a CTRL abort of instance 1 while it holds work,
                            then the same job clean
satb_late             64    A heap of 40 objects over four regions and two SATB buffers on
                            instance 1, in two jobs, for an entry handed over after the close
====================  ====  ====================================================================

The aborted jobs of bad_desc have no roots, because the work that the other
instances do before the ABORT reaches them is not predictable. bench4m and
bench64m are not part of the per-landing tests. Building bench64m takes about
7 s and writes a 160 MB ``mem.hex``.

The two-slot cases below were added for cover points and read faults. Their
rows are ``top_two_clear_victim`` and ``top_two_slot_line_faults`` of the test
list and ``cov_two_clear_victim`` and ``cov_two_slot_line_faults`` of the
coverage list.

======================  ==================================================================
Case                    Covers
======================  ==================================================================
two_clear_victim        Slot 0 marks 2,400 objects over 16 regions with up to 8 KiB of
                        free space after each, so about 300 bitmap lines per instance
                        pass through its 128-line cache. Once slot 0 has filled 140
                        lines at its busiest instance, slot 1 starts a job without
                        roots whose descriptor instance 2 rejects. The other three
                        instances abort slot 1 and hold its abort clear until the end
                        of the case, while slot 0 goes on choosing victims.
two_slot_line_faults    In each slot, a job with a poisoned slot line, a job with an
                        SLVERR slot line (section 4.3), then a clean job. Slot 0 uses
                        64-bit references (faults at instances 1 and 2), slot 1
                        compressed ones (instances 3 and 0).
======================  ==================================================================

The cases of section 13 are listed below.

======================  ==================================================================
Case                    Covers
======================  ==================================================================
packed_lines            The 400 objects of instance 3 lie in its first two bitmap lines
                        and name each other, and 600 references to them from an array
                        on each other instance meet there as ring requests, so the
                        first two bitmap fills of instance 3 are those two lines.
two_abort_late_writes   Slot 0 marks 1,500 objects over 32 regions with up to 8 KiB of
                        free space after each, so its bitmap lines are evicted and
                        read again. Slot 1 runs eight jobs on a 4 MiB heap,
                        the first once slot 0 has made 160 bitmap reads on one instance.
======================  ==================================================================

6 Model self-tests
==================

The self-tests build tiny heaps with the heap builder and compare the model
against results worked out by hand. They cover each decoding step of section
2.2 (null, borrow, bits 63:40, the limit, alignment, TAMS, compressed shift,
owner), each invalid-header rule of section 2.3 with its boundary case, slots
past the object size in bitmaps and offset lists, the sizes of every kind, a
600-element array, a mark set before the job, the bad-reference bounds,
live-byte saturation, SATB decoding and the SATB window, the window edges and
buffer shifts of a case spec, and every descriptor rule with the boundary
values that must pass. The abort statuses of section 2.5 are checked for a
reset of each instance, an earlier cause at a neighbour, two originators and
DONE taken before the reset, and the ``next_fan`` heap is checked to name only
leaves of the next owner, each on a bitmap line of its own. Four random heaps are also marked by a second,
per-reference marker written in the test file, and both must agree on every
mark and count.

7 Verilator runs
================

Every testbench also builds and runs under Verilator 5.052, which measures
line, branch and cover-point coverage. A top is built once, by the run pool
ahead of the rows that name it, with the options below, and each run writes
its own coverage file. The runs of ``make verilate`` keep their coverage files
apart from those of the coverage rows, so the coverage figures count the
coverage rows only.

==========================================  ======================================================
Option                                      Purpose
==========================================  ======================================================
``--binary --timing --assert -j N``         Executable with delays, events and concurrent
                                            assertions, built on the pool slots it is given
``--x-initial unique --x-assign unique``    Random start state, with ``+verilator+rand+reset+2``
                                            and the row's seed in ``+verilator+seed``
``--coverage-line --coverage-user``         Line and branch points, cover properties
``-CFLAGS -O0`` (``VL_OPT``)                Unoptimized C++, which builds several times faster
                                            than the default and still runs a small case in
                                            about 6 s. The scanner testbench is built at
                                            ``-O2`` (``VL_OPT_tb_scanner``), because its nine
                                            runs outweigh the longer build.
==========================================  ======================================================

The rows run through the same runner as the simulator, which gets the
Verilator command in ``SBG_SIM`` from the Makefile, so a run passes and fails
by the same rules (``TEST PASSED`` and exit 0, and any ``$error``, failed
assertion or ``$fatal`` stops it with a nonzero exit). The random streams of
the two simulators differ, so one seed does not give the same timing in both.
The targets are listed below.

=================================  ===============================================================
Target                             Runs
=================================  ===============================================================
``make verilate``                  The rows of ``dv/lists/verilator.list``: every unit testbench
                                   and the small top-level cases (per-landing)
``make verilate VL_LIST=<list>``   Every row of another list with a top, for example the test
                                   list, which holds every top-level case
``make coverage``                  The unit and one-slot rows of the test and regression lists and
                                   the coverage list, then the merge and summary of section 8
=================================  ===============================================================

Within ``make check`` the Verilator list runs only its two-slot rows. Its unit
rows and small one-slot rows (``VL_CHECK_SKIP``) are the same runs as rows of
the coverage stage, with the same build, seed and arguments, so a second run
would repeat the first exactly. They still run under ``make verilate``.

CI runs ``make check``, and ``make regress`` is the full regression. Both run
every list in one pool of ``dv/run_tests.py``. The lists and the targets that
run them are listed below.

=================================  ==================================  ============================================
List                               Rows                                Targets
=================================  ==================================  ============================================
``dv/lists/lint.list``             Lint of the shipped build           check, regress
``dv/lists/elab.list``             Elaboration of the instance         check, regress
``dv/lists/test.list``             Unit tests, the first seed of each  check, regress; the unit and one-slot rows
                                   one-slot case, a few rows of each   again under Verilator in the coverage stage
                                   two-slot group
``dv/lists/regress.list``          The later seeds of the one-slot     regress; the one-slot rows under Verilator
                                   cases, the other two-slot rows and  in the coverage stage of check and regress
                                   seeds
``dv/lists/formal.list``           Proofs                              check, regress
``dv/lists/verilator.list``        Units and small cases               ``make verilate``; the two-slot rows in
                                                                       check and regress
``dv/lists/coverage.list``         Fixed-latency and two-slot          The coverage stage of check and regress,
                                   coverage rows                       ``make coverage``
``dv/lists/model.list``            Protocol models                     ``make model``
``dv/lists/perf.list``,            Throughput and latency              ``make perf``
``dv/lists/perf_verilator.list``
``dv/lists/signoff.list``          Synthesis netlist                   ``make gate``
=================================  ==================================  ============================================

The mutants (``make mutants``) run in both pools too, each against the unit
test that ``dv/mutants/mutants.tsv`` names, which stays in ``test.list``. A row
moves between ``test.list`` and ``regress.list`` unchanged. The coverage stage
takes the one-slot rows of both lists, so its figures do not depend on which
list holds a seed. Two-slot rows run under Verilator only through
``coverage.list`` and ``verilator.list``.

The two simulators start differently. Verilator gives every variable a random
two-state value, where the simulator starts from X, so the testbench takes
care of the points below.

* The host drives reset high at time 0 and low at time 1, so every
  asynchronous clear, the catch flops of each reset synchronizer included,
  sees a falling edge.
* The two synchronizer flops of the reset synchronizer have no reset, so the
  internal reset is X in the simulator and random in Verilator until the
  second rising edge with the reset low, and so is the rest of the instance.
  The valids and readies of the AXI4 and register ports are low from the
  fall at time 1, because the synchronizer's port enable is cleared by the
  reset itself. An internal reset that
  starts low sees no falling edge, and its flops clear at the first clock edge
  instead. ``tb_top`` and ``tb_ring`` turn assertions off at time 0 and on
  again after three rising edges with every reset low, once the first reset
  has taken effect in every instance, because the assertions of the RTL are
  disabled only by the internal reset. The memory model, the register driver
  and the ring monitors start their checks at the same point.
* ``$sscanf`` returns -1 in Verilator when the line ends before the format
  does, so a ``mut`` line of ``case.txt`` is padded with zeros before it is
  read.

The 64 MiB performance row (``perf_bench64m`` in
``dv/lists/perf_verilator.list``) runs under ``make perf`` in a build of its
own, without coverage counters. Verilator inlines a task or function at every
call, and the host's tests call one another several levels deep, so the
initial block of each host becomes one coroutine of about 164,000 lines
(11 MB of C++). Verilator reports 48,609 inlined calls, and the two hosts make
84 MB of the model's 113 MB of C++. GCC took 1,536 s of CPU time to compile
one of these files at -O2 and 91 s at -O0, against about 35 s for the largest
design file at -O2. The build therefore compiles the design at -O2 and the hosts at -O0, with the
settings below.

======================  ======  ==================================================================
Setting                 Value   Purpose
======================  ======  ==================================================================
``PERF_VL_JOBS``        3       Verilator threads and compile jobs. The pool gives a build one slot
                                for every eight of its rows, which for this lone row meant one
                                job and one output group holding the whole model.
``--output-groups 0``           Every generated file is compiled on its own, so the host files
                                can take flags of their own.
``PERF_VL_OPT``         -O2     Design, memory model, monitors and Verilator's runtime
                                (``OPT_FAST``, ``OPT_GLOBAL``)
``PERF_VL_OPT_HOST``    -O0     Files of ``sbg_host``, with a precompiled header built at the same
                                level, because GCC refuses one built at another
``OPT_SLOW``            -O0     Constructors and the initial settle, which run once
======================  ======  ==================================================================

On the shared eight-core machine, with a load of 9 to 30, the build verilated
in 121 s and compiled in 678 s on three jobs (1,262 s of CPU time). The
earlier build, at -O2 throughout in one job, had not finished after 41 minutes.
The coverage build (``VL_FLAGS``) already compiles everything at -O0 and is
unchanged. It took 313 s on three jobs at a load of 7 to 11 (95 s to
verilate, 208 s to compile, 679 s of CPU time).

8 Coverage
==========

8.1 Line and branch coverage
----------------------------

``dv/coverage.py`` merges the coverage files with ``verilator_coverage``,
writes the annotated sources to ``annotated/`` beside the summary, and counts
each line and branch point of the shipped RTL (the files of
``rtl/sbg_top.f``) once per source location, summed over every instance and
testbench. The macro models and the testbench are not counted. The target is
90% of lines and 90% of branches, and ``make coverage`` fails below it.
Excluded points are listed in ``dv/coverage/exclusions.txt``, each with its
reason.

8.2 Cover points
----------------

The cover points are cover properties in ``dv/tb/sbg_cover_inst.sv`` (one
instance per ``sbg_top``, on internal signals reached by hierarchical
reference from ``tb_top``) and ``dv/tb/sbg_cover_ring.sv`` (termination
rounds, from the links alone). Each point counts over all four instances.
They are listed below.

================================  ==============================================================
Cover point                       Condition
================================  ==============================================================
``c_status_<status>``             A completion record is offered with that status, for each
                                  status code but RANGE_FAULT
``c_read_error_<client>``         A read beat with SLVERR or DECERR delivered to the job,
                                  ingest, scanner, mark-bit, stack or live-byte client
``c_read_poison_<client>``        A poisoned read beat delivered to that client
``c_write_error_<range>``         A write fault in the bitmap, live-byte, spill or completion
                                  range
``c_tag_pool_full``               All 32 read tags in use
``c_scan_ingest_cap``             The scanner and ingest hold ``ScanIngestTagCap`` (22) tags
``c_mshrs_full``                  No free MSHR
``c_pool_full``                   No free replay pool entry
``c_all_ways_locked``             A request in stage 2 finds every way of its set locked
``c_dirty_evict_hit_in_flight``   A dirty victim is chosen while a hit is in stages 3 and 4
``c_spill_high_mark``             A spill starts (the stack at its high mark)
``c_fill_low_mark``               A fill starts (the stack at its low mark)
``c_fill_after_spill``            A fill in a job that has already spilled
``c_spill_overflow``              The spill area is full
``c_credit_exhausted``            A pass-through REF waits with no egress credit
``c_own_short_of_credit``         Own traffic waits with one credit left
``c_pass_with_own_waiting``       A pass-through REF is sent while own traffic waits
``c_ring_and_local_mark``         A ring REF and a local request reach the mark-bit unit in the
                                  same cycle
``c_term_<n>_round(s)``           Termination after one, two, three or more token rounds
``c_desc_miss_fill_pending``      A descriptor miss asks for a fill while one is outstanding
                                  for the same index
``c_live_evict_add_in_flight``    A dirty live-byte entry is evicted with an add in flight
``c_satb_wrap``                   SATB_CONS passes a multiple of the ring size
``c_satb_close_pending``          The SATB ring is closed with entries still to read
``c_satb_close_drained``          The SATB ring is closed with every entry read
``c_abort_<phase>``               A CTRL abort in the fetch, fetch data, check and record
                                  states, and an abort cause in the run state before and after
                                  the second START pass
``c_abort_flush``                 A CTRL abort in the flush state, after which the job goes on
                                  to its record (the abort is ignored)
================================  ==============================================================

A completion with RANGE_FAULT can only come from a fault in the design, so it
is checked rather than covered. Two assertions of ``sbg_cover_inst``,
``a_no_range_fault`` and ``a_no_range_fault_status``, fail the run when the
memory unit reports a range guard fault or a record is offered with
RANGE_FAULT. They are active in every top-level run of the RTL, and only a
case that plants a range fault may turn them off with ``+range_fault``. No
case does so.

``make coverage`` prints every cover point with its count, and each point is
a check of its own. A missed point fails the check unless
``dv/lists/known_issues.txt`` names it (as ``sbg_cover_inst.c_tag_pool_full``),
and a listed miss is reported as a known issue. ``make coverage`` runs the
unit and one-slot rows of ``dv/lists/test.list`` and ``dv/lists/regress.list``
and the rows of ``dv/lists/coverage.list``. The coverage list runs five cases
with the memory at a fixed 120-cycle latency, to load the read tags. One of them
(``cov_latency_two_tag_pool``) fills the read tag pool with two sparse heaps
at once, one per slot, so that the split bitmap cache misses, the split
live-byte entries read the table and the scanner holds its tags together.
It does not hit ``c_tag_pool_full``, and no top-level case is built to.

Two cover points are reached by construction rather than by timing, as listed
below.

===========================================  =================================================
Cover point                                  Run that reaches it
===========================================  =================================================
``sbg_cover_inst.c_tag_pool_full``           ``unit_mem_tags`` (both seeds)
``sbg_cover_slots.c_clear_meets_victim``     ``cov_two_clear_victim``
===========================================  =================================================

The scanner and ingest together hold at most 22 read tags, so the pool is
full only while the job unit, the mark-bit unit, the stack and the live-byte
unit hold the other 10 at once. No top-level case sets that up by
construction, so ``tb_mem_tags`` (``dv/unit/mem/tb_mem_tags.sv``) drives the
memory unit alone with an instance of ``sbg_cover_inst`` on it. Its
clients ask for 34 line reads (2 job, 11 ingest, 12 scanner, 5 mark-bit, 2
stack and 2 live-byte), the last mark-bit read only once the pool is full, and
its memory takes every read but answers none until the pool has been full for
200 cycles. The run checks that the scanner and ingest stop at their cap of
22, that no read leaves and the late read is not taken while every tag is in
use, and that every read is then answered once with its own data.

``c_clear_meets_victim`` is the condition ``ev_victim && (flush_clear ||
kill != 0)`` of the mark-bit unit. Its flush half cannot be met. A victim is
chosen only for a request in stage 2 and a flush clears its way only for a
flush operation in stage 2, and stage 2 holds one operation at a time. The
kill term is high in the cycle of a slot's load and from its abort until its
next load, and in each of those cycles the tag flops clear every unlocked way
that holds a line of that slot. ``two_clear_victim`` keeps slot 1 aborted at
three instances while slot 0 evicts its own lines there, so every victim
choice of slot 0 after the abort hits the point. The point does not show that a clear removes a line of
the victim's own set in that cycle. That case is shown by the covers of the
mark-bit pipeline model (section 11) and driven by ``unit_markbit_slots``.

Both points were hit when these runs alone were merged by ``dv/coverage.py``:
``c_tag_pool_full`` 415 times over the two seeds of ``unit_mem_tags``, and
``c_clear_meets_victim`` 9,487 times in ``cov_two_clear_victim``. A full
``make coverage`` with these rows has not been run. The top-level runs were
made with the package as it was before the reference discovery fields, whose
fifth write client the top level does not drive yet.

Every coverage run is also a check in its own right, because
Verilator starts each run from a different random state and its random streams
differ from the simulator's. The results are written to
``build/results/coverage_runs.txt``, each name prefixed with ``vl_``, and a
failing run fails ``make check`` unless the known-issues list names it.

8.3 Results
-----------

The figures of this section were measured on the one-slot design. Those of
the two-slot design are in the README.

The figures below were measured by ``make coverage`` over all 171 runs of the
coverage stage, merged. The top module holds only wiring and has no points of
its own. The macro models, the testbench and 118 assertion points are not
counted.

==========  ==================  ==================
Unit        Lines               Branches
==========  ==================  ==================
common      29 of 29 (100%)     40 of 40 (100%)
filter      21 of 21 (100%)     20 of 20 (100%)
ingest      54 of 55 (98.2%)    86 of 86 (100%)
job         117 of 124 (94.4%)  162 of 162 (100%)
livebytes   58 of 58 (100%)     84 of 84 (100%)
markbit     128 of 129 (99.2%)  143 of 144 (99.3%)
mem         104 of 110 (94.5%)  176 of 176 (100%)
ring        25 of 25 (100%)     24 of 24 (100%)
scanner     199 of 200 (99.5%)  264 of 266 (99.2%)
stack       47 of 47 (100%)     54 of 54 (100%)
term        67 of 68 (98.5%)    76 of 78 (97.4%)
Total       849 of 866 (98.0%)  1129 of 1134 (99.6%)
==========  ==================  ==================

All 55 cover points are hit. ``c_abort_flush`` is hit 14 times. Run alone
under ``make verilate``, ``top_abort_flush_repeat_64`` hits it in each of the
six aborted jobs of both seeds. No run reported a failure of
``a_no_range_fault`` or ``a_no_range_fault_status``.

The run ``top_wfault_live_mark_random_regions_64`` with seed 1 failed under
Verilator before the ring's abort path was changed, writing its record 347
cycles after the abort settled against the bound of 256 cycles. With a credit
kept for ABORT and the ABORT acted on at buffer entry it passes with seeds 1
to 3 in both simulators, and no run is listed in ``dv/lists/known_issues.txt``
for the coverage stage.

9 Sign-off
==========

9.1 Targets
-----------

The sign-off checks run outside the per-landing tests. Each is one make target
that starts from a clean clone, and each ends with exit 0 only when every check
below it holds. The targets are listed below.

=====================  =======================================================================
Target                 Checks
=====================  =======================================================================
``make synth``         Synthesis of the instance against the ASAP7 slow corner, with the ten
                       units kept as modules that have the ports of their RTL. It also writes
                       a line for each RTL register bit with its fate and reason.
``make synth-units``   Each unit synthesized alone, with 30% of the clock at its ports
``make pnr``           Synthesis, then the whole instance through the stock OpenROAD flow on
                       ASAP7 with ``syn/layout/config.mk`` and ``syn/sbg_top.sdc``. The checks
                       read from the flow's reports are: both corners (WC and BC) analysed, no
                       negative setup or hold slack, no router DRC violation, every net with
                       two or more pins routed, and the clock gate and reset checks of
                       section 9.2.
``make eq``            The RTL proved equal to the synthesis netlist unit by unit and then
                       the top-level glue (``eq-rtl``), and the synthesis netlist proved equal to the routed
                       netlist (``eq-routed``), with the macros compared at their pins
                       (section 9.3)
``make gate``          The synthesis netlist with the ASAP7 cell models and the macro models:
                       ``gate_top_small_64`` runs the small_64 case on four instances and must
                       match bit for bit, and ``gate_reset_x`` starts one instance from X,
                       checks the port valids and readies low in reset and every control
                       output for X after reset
=====================  =======================================================================

The layout and the simulations of the synthesis netlist take the default
configuration, which is the only one synthesized.

9.2 Synthesis and layout
------------------------

Synthesis keeps each unit and the reset synchronizer as a module with the
ports of its RTL and builds it in place, with the timing of the whole
instance. Nothing is optimised across a unit border, so that the equivalence
check can take the netlist unit by unit, and the layout takes this netlist.
Synthesis also replaces the enable multiplexers of registers by the library's
clock gate where at least four bits share an enable. The whole instance goes
through the flow in one run. The constraints give every data port a maximum
delay of 30% of the 1,739 ps period and a minimum of 20 ps on both sides. The
reset and the instance strap are the only false paths.

Clock tree synthesis builds the tree through the clock gates and leaves about
200 ps of skew between the flops and the RAM clock pins. Hold repair after it
stops at its default cap of 20% of the instances in buffers while RAM read
data is still up to 100 ps short at the fast corner, so the hook
``syn/layout/cts_hold.tcl`` repairs hold once more with a cap of 40%. The
repair after global route meets hold on estimated wires, and the extracted
routing then took about 10 ps of hold at the fast corner. The hook
``syn/layout/grt_hold.tcl`` therefore gives that repair a margin of 20 ps,
and the repair after clock tree synthesis keeps none, because it already
finds the rows packed where its buffers are wanted. After the final report,
``syn/layout/corner_slack.tcl`` writes the worst setup and hold slack of each
corner, and ``syn/layout/gate_enable.tcl`` the count of clock gates, the
worst setup and hold slack at their enables at each corner and the registers
that no clock reaches. ``syn/layout/reset_paths.tcl`` then times the internal
reset at both corners. It checks recovery and removal at every clear pin, and
setup and hold from the last synchronizer flop to the D pins of the edge flops
(the five ring link flops and the eight interrupt and activity flops of
``sbg_top``). It also follows every path from that flop through a clear pin
to an output port, for which the clear arcs are switched on in that step
only. The output ports fall into two groups. The edge group holds every ring
port, ``irq_o`` and the activity outputs, and the other group the AXI4 and
register ports. Ten of the AXI4 and register ports are handshake ports, each
the AND of a unit output with the port enable of the synchronizer. These are
the valids ``m_axi_arvalid_o``, ``m_axi_awvalid_o``, ``m_axi_wvalid_o``,
``s_axil_bvalid_o`` and ``s_axil_rvalid_o`` and the readies
``s_axil_awready_o``, ``s_axil_wready_o``, ``s_axil_arready_o``,
``m_axi_bready_o`` and ``m_axi_rready_o``. The proof of the reset
synchronizer shows that the port enable is low whenever the internal reset
is asserted, so the port enable is held low by case analysis on the output
of its flop while the paths from the internal reset to the AXI4 and register
ports are followed, and released afterwards. The port enable flop
is cleared by ``rst_ni`` itself, so the script also follows every path from
``rst_ni`` through a clear pin to an output port, with the false path on
``rst_ni`` lifted in that step only. ``syn/layout/check_layout.py`` fails
when a report is missing or any figure misses, and in particular when any
path through a clear pin reaches a port of the edge group at either corner,
when a path from the internal reset through a clear pin reaches a handshake
port while the port enable is held low, or when the ports that ``rst_ni``
reaches through a clear pin are other than the ten handshake ports. The
worst setup slack through a clear pin to the other AXI4 and register outputs
(data, address, ID and response fields) is reported only.

The results of the two-slot design are listed below. The first four rows are
from ``make synth`` and the others from ``make pnr``.

====================================  ================================  ====================
Figure                                Result                            Target
====================================  ================================  ====================
Standard cells from synthesis         83,199                            below 100,000
Registers from synthesis              23,222
Clock gates from synthesis            1,458 for 18,587 bits
Clock, synthesis estimate             met, +38 ps                       1,739 ps (575 MHz)
Standard cells after layout           120,050 and 11 macros
Utilization                           57.6%
Setup worst slack, WC and BC          +12.3 ps (WC), +641.3 ps (BC)     not negative
Hold worst slack, WC and BC           +43.5 ps (WC), +14.9 ps (BC)      not negative
Clock gate enables timed              1,458 of 1,458                    every gate
Gate enable setup and hold            +125.5 ps (WC), +28.9 ps (BC)     not negative
Registers without a clock             0                                 none
Router DRC violations                 0                                 none
Nets without routing                  0                                 none
Run time on eight cores               14 minutes, under load
====================================  ================================  ====================

The reset figures of the last layout are listed below.

==========================================  ==========================  =================
Figure                                      Result                      Target
==========================================  ==========================  =================
Edge flops with a timed reset path          13                          every edge flop
Reset to edge flops, setup                  +422.64 ps (WC)             not negative
Reset to edge flops, hold                   +71.07 ps (BC)              not negative
Paths through clear pins to edge ports      0 (WC and BC)               none
Paths from the internal reset through       0 (WC and BC)               none
clear pins to handshake ports, port
enable held low
Ports that ``rst_ni`` reaches through a     the ten handshake ports,    the ten handshake
clear pin                                   +229.78 ps (WC),            ports
                                            +438.84 ps (BC)
Clear pins, recovery and removal            6,245 met, worst removal    not negative
                                            +40.37 ps (BC)
Other AXI4 and register outputs through     +66.65 ps (WC,              reported only
clear pins, worst                           ``s_axil_rresp_o[1]``)
==========================================  ==========================  =================

The slack from ``rst_ni`` to the handshake ports is taken with the input and
output delays of the ports, so a fall of ``rst_ni`` that arrives within the
input delay after an edge has reached these ports by the output delay before
the next edge. The paths
through clear pins to the data, address, ID and response fields are reported
only, because every valid of both ports is low when they change (interface
specification, section 3).

The units synthesized alone, against their budgets, are listed in the
microarchitecture document, section 6 (``make synth-units``).

9.3 Equivalence
---------------

The routed netlist is proved equal to the RTL in two steps, and ``make eq``
passes only when both pass. ``eq-rtl`` proves the RTL equal to the synthesis
netlist, one unit at a time and then the top-level glue, and ``eq-routed``
proves the synthesis netlist equal to the routed netlist (``6_final.v``
without tap, filler and decap cells). ``make eq`` stops unless the layout
started from the synthesis netlist byte for byte. The proofs are listed below.

==================  ============================================================================
Proof               Claim
==================  ============================================================================
Each unit           The RTL unit (each of the ten units and the reset synchronizer) against
                    its module of the synthesis netlist, from a reset held for 2 cycles.
                    Registers are related through their outputs rather than one to one, so
                    a register bit that synthesis removed would need no partner, and every
                    power-up state of the netlist must act as some power-up state of the
                    RTL.
Top-level glue      The RTL top level against the synthesis netlist, with the units on both
                    sides taken from the netlist. It covers the wiring between the units and
                    the ports and the eight interrupt and activity flops of the top level.
                    Registers are related through their outputs, as in the unit proofs,
                    because the reference writes these flops as word-level cells that do
                    not pair with the netlist's flops by name.
Routed netlist      The synthesis netlist against the routed netlist, register by register
==================  ============================================================================

Where a reference holds x, the check takes it as don't-care. The reference of
every unit but the reset synchronizer lists an x constant in its findings,
where the RTL leaves a choice open, and the glue reference lists none, so the
glue is checked against every value of an x. Each unit proof assumes only its reset, so
its inputs are free and the proof also holds outside the instance. The units
see the internal reset from the reset synchronizer, which holds every reset
for two cycles at least, so every reset of the pin gives the units the two
cycles of reset of their proofs.

The whole instance in one proof from reset gave no answer within 3,000 s on
an earlier build. A register-by-register proof of the whole RTL against the
netlist of a later build, in which synthesis removed no register bit, ended
with exit 2 (no answer) after 171 s, because 25,276 registers of the
reference found no partner by name. The unit-by-unit proofs avoid both. The
results of ``make eq`` are listed below.

==================  ======  =======  ====================================================
Job                 Exit    Time     Proof
==================  ======  =======  ====================================================
``unit_mem``        0       8 s      Memory request unit from reset
``unit_job``        0       23 s     Job and register unit from reset
``unit_ingest``     0       5 s      Root and SATB ingest from reset
``unit_filter``     0       17 s     Reference filter from reset
``unit_markbit``    0       8 s      Mark-bit unit from reset
``unit_stack``      0       4 s      Mark stack from reset
``unit_scanner``    0       10 s     Object scanner from reset
``unit_livebytes``  0       6 s      Live-byte unit from reset
``unit_reflist``    0       3 s      Reference list writer from reset
``unit_ring``       0       4 s      Forward ring port from reset
``unit_term``       0       2 s      Termination detector from reset
``unit_rst_sync``   0       3 s      Reset synchronizer from reset
``glue``            0       4 s      Top-level glue, through its outputs
``routed``          0       8 s      Synthesis against routed netlist, register by
                                     register
==================  ======  =======  ====================================================

``make eq`` passed both steps on the design as it stands, with the times
above for the proofs alone.

``make synth`` writes a line for each register bit of the RTL with its fate
and reason (``build/synth/removed.txt``), and copies the bits that have no
flip-flop of their own to ``build/synth/removed_bits.txt``. On the design as it
stands that list is empty: every register bit of the RTL has its own flip-flop,
and none is merged with another. The bits that earlier builds removed were
deleted or narrowed in the RTL (constant low bits of aligned addresses,
reserved descriptor fields, unread state and twin registers).

9.4 Netlist simulation
----------------------

The synthesis netlist runs in four states with the cell models' path delays
and timing checks off, so it checks function and reset, not timing. The
instance netlist is wrapped by ``dv/gate/sbg_top.sv``, which gives it the
parameters of the RTL module, so the top-level testbench runs on it unchanged.
``gate_reset_x`` holds the reset for 8 cycles with every input known and idle,
waits 4 cycles for the reset synchronizer, and then checks the outputs below
for X for 64 cycles. From the first rising edge, power-up included, to the
fifth after the release, it also checks that the ten valids and readies of
the AXI4 and register ports are 0 at every edge, and it fails on any change of
them to another value between those edges.

==========================  ======================================================================
Group                       Outputs
==========================  ======================================================================
Register port               ``s_axil_awready_o``, ``s_axil_wready_o``, ``s_axil_bvalid_o``,
                            ``s_axil_arready_o``, ``s_axil_rvalid_o``
Memory port                 ``m_axi_awvalid_o``, ``m_axi_wvalid_o``, ``m_axi_bready_o``,
                            ``m_axi_arvalid_o``, ``m_axi_rready_o``
Ring                        ``ring_in_credit_o``, ``ring_in_link_up_o``, ``ring_out_valid_o``,
                            ``ring_out_up_o``
Interrupt and activity      ``irq_o``, ``obs_mark_o``, ``obs_work_idle_o``, ``obs_term_o``
==========================  ======================================================================

Both rows of ``dv/lists/signoff.list`` passed under ``make gate`` on the
netlist with its units kept apart (``gate_top_small_64`` in 8 s,
``gate_reset_x`` in 1 s). An earlier copy of ``gate_reset_x`` that never
asserts the reset reported 896 unknown outputs, so the check does see X.

9.5 Not run
-----------

The checks below have not been run on the design.

* Simulation of the routed netlist, and simulation with delays from the layout
* Physical sign-off beyond the router (KLayout DRC and LVS have no ASAP7 deck
  beyond the flow's own)
* Power with switching activity from a test, and IR drop
* Unit-by-unit layouts, which are not needed while the whole instance fits

10 Proofs
=========

``make formal`` runs the rows of ``dv/lists/formal.list`` with SymbiYosys, and
CI runs it as part of ``make check``. Each property is also concurrent SVA at
the end of its module, so it runs in every simulation. A bounded proof holds
for the stated number of cycles from reset. Every proof runs with both job
slots unless its row says otherwise. The proofs that the requirements name are
listed below with the rows that carry them.

=====================================================  =====================================  ==========================================
Property                                               Rows                                   Depth
=====================================================  =====================================  ==========================================
The ring loses and duplicates nothing and keeps        ``formal_ring_ring_order``             Bounded, 33 cycles
per-source order on each channel, and every message
leaves with the credits of its kind on its channel
An ABORT entering a channel's buffer has its slot's    ``formal_ring_abort``                  Bounded, 24 cycles
job aborting by the third cycle after its arrival,
and the kept ABORT credit of each channel
Spill and fill keep each slot's multiset of entries,   ``formal_stack_multiset``,             Unbounded (4-induction)
with both stacks in one array, no entry in a place     ``formal_stack_order``,
of the other slot and no overlap                       ``formal_stack_isolation``
The bitmap cache never loses a set bit through         ``formal_markbit_no_lost_mark``,       Bounded, 26 cycles with free requests;
eviction or flush                                      ``formal_markbit_no_double_mark``,     24 for no double mark; 40 with a fixed
                                                       ``formal_markbit_reach_evict``,        request order and memory always ready,
                                                       ``formal_markbit_reach_flush_free``,   which reaches a dirty flush (cycle 30)
                                                       ``formal_markbit_no_lost_mark_deep``,  and a refill after eviction (cycle 39)
                                                       ``formal_markbit_reach_flush``,
                                                       ``formal_markbit_reach_refill``
The same per slot, and no line takes the other         ``formal_markbit_two_slots``,          Bounded, 22 cycles, with the other
slot's request, and a write-back counts from its       ``formal_markbit_two_slots_cover``     slot's flush, load, abort and the split
victim choice to the memory unit's handshake                                                  free; covers reach an abort clear
                                                                                              meeting a locked way and a victim of
                                                                                              the other slot's line
Termination of each slot is never declared with work   ``formal_term_safe``                   Bounded, 32 cycles
in flight, also with links that go down
Termination of each slot is declared within a stated   ``formal_term_live``                   Bounded, 62 cycles
bound once all instances are idle
No address leaves its own slot's range for its class   ``formal_mem_guard``,                  Unbounded (4-induction) for the guards,
                                                       ``formal_mem_guard_reads``,            bounded 12 cycles for the ports
                                                       ``formal_mem_guard_writes``,
                                                       ``formal_mem_range``
A job rejected by its window issues no request         ``formal_job_desc_window``,            Bounded, 24 and 20 cycles (a load is at
outside it                                             ``formal_job_job_requests``            about cycle 38, so load-time range storage
                                                                                              is checked in simulation)
=====================================================  =====================================  ==========================================

The other rows check the units' own rules and are listed below.

=========================================  ================================================  ========================
Row                                        Property                                          Depth
=========================================  ================================================  ========================
``formal_filter_filter``                   Decoding, checks and owner of every reference,    Unbounded (8-induction)
                                           with each slot's context
``formal_ingest_ingest_order``             Roots and SATB entries in order, once each, per   Bounded, 21
                                           slot
``formal_ingest_ingest_reads``             Reads inside their own slot's ranges, aligned,    Bounded, 16
                                           and none before the slot's go
``formal_ingest_ingest_order_cover``,      The two proofs above reach their deep states      Cover, 21 and 16
``formal_ingest_ingest_reads_cover``
``formal_job_desc_check``                  Descriptor check against the specification        Bounded, 10
``formal_livebytes_evict``                 No pinned or reading entry is evicted, the share  Unbounded (pdr)
                                           rules, write-back idle
``formal_livebytes_no_add_lost``           The table holds every add of each slot            Bounded, 16
``formal_livebytes_work``                  Every add retires once                            Bounded, 17
``formal_livebytes_reach``                 An eviction with two slots is reached             Cover, 16
``formal_markbit_reach``                   A newly set mark is reached                       Cover, 22
``formal_mem_responses``                   Each read answered once, with its slot, only to   Bounded, 14 (four tags,
                                           a class with room unless faulted or of an         two writes)
                                           aborting slot
``formal_mem_tags``                        Tags never reused while in flight                 Bounded, 14 (four tags)
``formal_mem_writes``                      Writes in order, at most ``MaxWrites``            Bounded, 20 (two writes)
                                           outstanding, one kept for the job unit
``formal_scanner_scanner``                 Reads in their own slot's heap and aligned, ids   Bounded, 19
                                           unique, each header and slot id requested,
                                           read, stored, used and released once on its own
                                           line, nothing of an aborted slot leaves, also
                                           once it has loaded again with old items
                                           queued, the fault address, work count per slot
                                           never negative and nonzero while the scanner
                                           holds work
``formal_scanner_scanner_deep``            The id, line and work count properties above in   Bounded, 35
                                           slot 0, with every ready high, the fastest
                                           memory, one object entry, fixed descriptor
                                           contents and a free descriptor cache hit
``formal_scanner_scanner_cover``           On the model of ``formal_scanner_scanner_deep``,  Cover, 36
                                           a header line, the first dispatch, the first
                                           slot of a header line and the first slot of a
                                           slot line are reached (cycles 9, 20, 24 and 35)
``formal_scanner_scanner_desc``,           A descriptor cache hit returns the looking        Bounded, 9
``formal_scanner_scanner_desc_cover``      slot's own descriptor under either index rule,
                                           and nothing hits after a load before a new fill
``formal_stack_reach``                     A fill after a spill, and a full array with and   Cover, 60
                                           without a spill in progress, are reached
``formal_term_safe_idle``                  As ``formal_term_safe``, with the ingest's idle   Bounded, 32
                                           a free input that may rise in the cycle its
                                           last root enters the filter
``formal_term_cover_idle``                 On that model, slot 0's last root enters the      Cover, 32
                                           filter at node 1 as a token arrives there, with
                                           the ingest idle and the zero flag still set
``formal_rst_sync``                        The internal reset of the reset synchronizer      Unbounded (PDR),
                                           changes only at rising edges of ``clk_i``,        multiclock
                                           falls by the second rising edge after any low of
                                           ``rst_ni``, the pulses that no edge sees
                                           included, and rises only after ``rst_ni`` has
                                           been high for a whole cycle. The port enable
                                           is low in every step with ``rst_ni`` low and
                                           in every step with the internal reset low,
                                           rises only at the edge that releases the
                                           internal reset, and equals the second catch
                                           flop ANDed with the internal reset.
=========================================  ================================================  ========================

In ``formal_term_safe`` the ingest's idle rises the cycle after its root
enters the filter. ``formal_term_safe_idle`` lets it rise in that same cycle,
which leaves the work counter's zero flag four cycles behind the idle, and
lets it fall again at any time. The termination unit holds every other
passive term for five cycles, one more than the counter's delay, and the
cover shows that the case occurs within the depth (at step 18). The proof
passed in 9 minutes, as long as ``formal_term_safe`` took in the same
conditions, and the cover in about one minute. On a machine loaded about
five times over its eight cores the proof took 45 minutes.

The scanner rows trade generality for depth. ``formal_scanner_scanner`` leaves
every input free but ends at the first dispatch.
``formal_scanner_scanner_deep`` follows one object entry past the extraction of
its header line and of its first slot line, with every ready high and the
memory starting each read as soon as its kind has room. It leaves out a second
entry in flight, backpressure, popped continuations, primitive arrays and
invalid descriptor types, and the address checks, which stay with
``formal_scanner_scanner``. Its descriptor cache hit is free, which includes
every behaviour of the cache, so a pass holds for the design under the same
inputs. The covers are reached earlier on this model than in the design, where
the first hit waits for a descriptor fill. The task ``cover_design`` of
``formal/scanner/scanner.sby`` takes two object entries and the hit that the
design computes, and reaches the first slot of a header line at cycle 34 and
the first slot of a slot line at cycle 39. It is not a row of the formal list,
to keep CI short.

11 Protocol models
==================

``make model`` runs the Murphi models of ``dv/lists/model.list`` with Rumur on
two threads outside CI. Each row stops its run after 300 s. Their figures are
listed below.

===================  ==================  ==================  ===========
Row                  States              Run time            Result
===================  ==================  ==================  ===========
``model_ring``       1,561,986           141 s               No error
``model_markbit``    977,197             169 s               No error
``model_ring_tags``  1,315,124           85 s                No error
===================  ==================  ==================  ===========

The ring model (``model/ring.m``) has three instances with two job slots each,
and each link carries two channels with three-entry buffers, their own credits
and credit returns, and one shared link-up level. Each slot runs one job with
one REF, the two-pass START barrier, the counting token, DONE and ABORT.
Messages need the credits of their own channel, the link takes an ABORT of
either slot first, and an ABORT aborts its slot's job as it enters the buffer.
Slot 0 may take one fault at any instance while slot 1 runs clean, or
instance 1 may be reset while both jobs run. The model checks that each
channel's credit loop stays closed, that only an ABORT takes a channel's last
entry, that every message travels in its slot's channel, that REF counts
balance and REFs keep their order per slot, termination safety per slot, a
bound of two idle token rounds, and the absence of deadlock. Its covers show an
ABORT waiting while the other channel is credit-limited, an ABORT beside the
other slot's REF, and both slots aborting at one instance. To stay under five
minutes it leaves out back-to-back jobs in one slot (the tag model below runs
them), resets at other instances or times, a reset instance coming back
during a neighbour's abort, loads after a reset, and the liveness property
that every job ends. The one-channel model
of the first release covered those, and the ring unit testbench runs them in
both slots. With one REF per job the model does not show the need for the
credit rules or the second START pass.

The tag model (``model/ring_tags.m``) runs the back-to-back jobs of one slot
at three instances with a two-bit tag, so a tag returns every four jobs. A
tag ahead by 1 stands for the RTL's 1 to 127, and a tag behind by 2 or 3 for
its 128 to 255. The host rings each job at every instance once every
instance has written its record of the job before (the interface
specification, section 8.1). Each instance then loads the job at any time,
or its descriptor fails, and a CTRL abort may be written at any instance
before DONE, so an instance can load a job after the job's ABORT has passed
it. Each instance keeps the held START, the control output register, the
two-entry ABORT queue, the recorded tag and the tags of the last two ABORTs
sent, as the RTL does. A ghost age follows every message and register back
to the job it belongs to. The model checks that a START, TOKEN, DONE or
ABORT acts on its own job only, that a START, TOKEN or DONE of a job that was
not aborted is never dropped or turned into ABORT, that an instance sends at
most one ABORT per job, that the ABORT queue never overflows, and that no
state is stuck. Because a CTRL abort can end any job, an invariant also
checks that some rule other than a load or a CTRL abort can fire while a
job is active, and a liveness pass checks that from every state all records
of the current job can still be written. Its covers show an ABORT that
reaches an instance before its load, an ABORT of one job meeting the next
job, and two sent tags kept at once. The run above took 85 s on two threads,
liveness pass included, and 107 s with its build, on a machine with a load of
about 40.

The model found three faults in the tag rules of the interface
specification, section 7.3, and carries each fix as a constant that can be
set to 0. Each is listed below with a counterexample found without it. The
run on two threads does not always report the shortest one. The tag rules of
the RTL are those of the model with every constant at 1.

================  ===========================================================
Constant          Counterexample without it
================  ===========================================================
``FIX_FAIL_TAG``  A failed descriptor leaves the loaded tag of the last job
                  that loaded. Instance 0 loads job 0 and fails job 1 (127
                  jobs in a row in the RTL). An ABORT of job 2 that reaches
                  it before its load is two tags ahead of the loaded one (128
                  in the RTL), is taken as behind it and not recorded, so
                  instance 0 runs the aborted job, and a CTRL abort there
                  sends a second ABORT(2) (32 steps). A START of job 2 is
                  dropped in the same way, and job 2 never ends. A failed
                  descriptor must set the loaded tag and count as an aborted
                  job.
``FIX_SENT``      A sent tag ends only at a load of the same tag, so an ABORT
                  that arrives before that load finds the tag of the job four
                  earlier (256 in the RTL). Instance 1 sends ABORT(0) of job
                  0 and the ABORTs of jobs 1 and 2, job 3 ends OK, and job 4
                  is aborted at instance 0 before instance 1 loads it.
                  Instance 1 records tag 0 but drops the ABORT as sent, so
                  instance 2 waits for good (140 steps with CTRL aborts
                  only). With failed descriptors, an ABORT of the job before
                  that is still on the ring is forwarded twice (67 steps). At
                  each load and each failed descriptor of tag t, only a sent
                  tag of t - 1, and t itself when t is recorded, may be kept.
``FIX_FREE``      With the sent tags cleared as above but shifted on every
                  send, an ABORT of a failed descriptor clears a stale tag
                  and then pushes out the kept tag t - 1, whose ABORT is
                  still on the ring and is forwarded twice (67 steps). A new
                  sent tag must take a free entry first.
================  ===========================================================

With tags kept until reset (``END_RECORDED`` and ``END_SENT`` at 0) and no
fix, the model drops the START of a live job after 28 steps, by the loaded
tag of ``FIX_FAIL_TAG``. With that fix alone it does so after 37 steps by the
recorded tag. Job 0 is aborted at instance 1, and instance 2 fails its
descriptor and records tag 0. Job 1 fails at instance 1 and is aborted at
the others. Job 2 loads at instances 0 and 1, and its START reaches instance
2, whose recorded tag 0 lies two tags before it, so the START is taken as
behind the recorded tag and dropped. This is the hang of a job 128 tags
after a recorded one in the RTL.

The tag model leaves out REFs and the token count, so the token goes round
once and returns white, and every instance is passive from its go. It also
leaves out the second slot, link down and resets, delayed credit returns,
and the fault while marking. A failed descriptor writes its record only once
its ABORT has left the instance, and the host rings a job only once no
message of the job before the last one is left on the ring. The job unit
meets the first by holding the record until ``abort_drained_o`` of the
termination unit is high. The RTL meets the second by time alone, because a
record write and a descriptor fetch take longer than a message needs to
cross the ring. Without the first, three failed descriptors in a row at one
instance overflow its ABORT queue.

The mark-bit pipeline model (``model/markbit.m``) runs two slots at one set of
two ways, two lines per slot, two MSHRs, two pool entries and a push queue that
the stack drains every cycle. Slot 0 gets one mark and may abort at any time,
and slot 1 gets two. Returned beats are written to the data RAM from stage 4
as they arrive. The memory starts a line only on room, or at any time for an
aborting slot, and presents its two beats in the next two cycles. The split
may change in any cycle, and each slot takes its DONE flush once its requests
are answered while the other keeps allocating. The model checks that no set
bit of a slot that is not aborting is lost, that a finished slot's memory
equals its ghost bitmap with no dirty line kept, that a request reads, writes
and joins only its own slot's line, that every MSHR holds a locked way, that
every returned beat finds stage 3 empty and never overwrites a word that a
victim has not yet read, that every request is answered once, and that no
state is stuck. Its covers show a flush and an abort clear each meeting a
victim choice of the other slot in the same cycle. With the clear rule of the
plan before its review it finds a way unlocked under a live MSHR, and that
counterexample is the abort case of ``unit_markbit_slots``. Without the stage
2 block on room, a hit read on room meets the second beat in stage 3. Without
the victim wait, a line's beats overwrite its victim's second word, and that
counterexample is the set 5 case of ``unit_markbit``. The model leaves out
clears, stack backpressure, load, reset, a retry, an abort of slot 1, read
errors and poison, the three-cycle read address path, the write-back address
delay, the input registers, four ways and the rotating victim pointer.

12 Reference discovery
======================

12.1 Model rules
----------------

A job whose descriptor sets word 1 bit 49 discovers weak and soft references
(the interface specification, section 6.5). The model takes each instance's
discovery registers (area base, list size in blocks, soft clock) with the job,
adds the area to the descriptor and window checks, and applies the rules below
to every instance it scans in such a job. Bit 49 is no longer a reserved bit of
the descriptor check.

==================  ============================================================================
Case                Model
==================  ============================================================================
Area past 2^48      BAD_DESC on that instance, the descriptor address as fault
Area outside        WINDOW on that instance, when the area leaves the slot's window
Invalid type        The header is invalid (a bad reference to it, no mark) for reference type
                    3, and for a soft or weak type with an offset list, g of zero, g not below
                    the granule count, or a bitmap without bit 2g (64-bit) or 4g (compressed)
Weak                The referent (the slot at byte 16g) is tagged
Soft, below         Tagged when the timestamp (the 64-bit word at byte 16g + 8) is below the
                    scanning instance's clock, compared unsigned
Soft, at or above   Kept, the referent is an ordinary slot
Null, above TAMS    A tagged null referent, or one at or above TAMS, is dropped
Bad                 A tagged bad referent is counted and recorded by the scanning instance
Candidate           Any other tagged referent, in the scanning instance's list of its type
Room                A candidate is listed while its list has room, and its referent is not
                    followed
Full                One overflow is counted, and the referent is decoded as a slot
No bit 49           Reference types are ignored, and referents are slots
==================  ============================================================================

The order in which candidates take a list's room is free, so the model can run
a job three ways. By default it lists candidates in the order of its worklist,
which gives one correct outcome. Given a set of listed holders, it cuts exactly
the referent edges of those holders and traces every other candidate as an
overflow. Given ``CUT_ALL``, it lists every candidate, which gives the smallest
set of marked objects and is the set that the mutator stores from. Each run
records, per instance and list, the candidates, the entries, the overflows, the
tagged referents that were dropped (null, bad, above TAMS, soft ones kept) and
the listed holders whose referent lies in a later line than the header.

A job has one outcome only when every list can hold every candidate the job
can find (the candidates with no referent cut), or every list has zero blocks,
and no referent or timestamp is stored during the job. Such a job's counts,
bitmap and lists are fixed, and the generator writes them as for any other
job. Every other discovering job has its results checked against the lists
that the design wrote (section 12.2).

12.2 List check
---------------

``check_lists`` of the model takes the header block and entries that each
instance wrote and checks them as a set. The checks are listed below.

=================================  ===========================================================
Check                              Rule
=================================  ===========================================================
Header                             Word 4 holds the job tag in bits 7:0 and zero above, and
                                   words 5 to 7 are zero
Entry count                        At most 8 x DISC_SIZE in each list
Past the entries                   Every list word past the entries is still zero, as the
                                   host cleared it before the job
Entries                            Each is the host-virtual address of a 16-byte aligned heap
                                   offset below the limit, and no object is listed twice in
                                   the job
Candidate                          Every entry is a candidate of the list and instance that
                                   holds it, in the run that cuts exactly the listed holders
Count                              Entries plus the header's overflow count equal the
                                   candidates of that run
Full list                          An overflow is counted only when the list holds
                                   8 x DISC_SIZE entries
Single outcome                     When the job has one outcome only, the entries equal it
Records, bitmap, live-byte table   Equal to the run that cuts exactly the listed holders
=================================  ===========================================================

The candidates are taken from the run with the written cut, so a referent that
is reached another way (a strong slot, a kept soft reference or an overflowing
holder) is marked and its own reference objects are candidates. A design that
never tags fails the count check, because its lists are empty while the
candidates are not. Two holders of one referent, one listed and one
overflowing, pass, and the referent is expected marked through the second.

Under mutation, a holder whose referent slot or timestamp the host stores
during the job is optional. It may be listed or not, and it counts towards the
candidates or not, so the count check takes a range from the fixed candidates
plus the listed optional holders to the fixed candidates plus every optional
holder. The snapshot referent of such a holder is in the SATB log whenever the
slot was overwritten, so the bitmap check needs no other change.

An aborted job, and a job that does not discover, must leave the header block
as the host left it. The generator has each header poked with a pattern before
the job for this check. An instance that completes with AXI_ERROR after DONE
reached it may or may not have written its header, and its lists are not
checked. The other instances' lists are then checked against the single
outcome, which such a case must have.

12.3 Generators and case specs
------------------------------

Three generators build heaps with reference objects. Their types come from
``Heap.add_reference_type``, which puts the referent slot first in the type's
bitmap.

==================== ==========================================================================
Generator            Heap
==================== ==========================================================================
``reference_grid``   For each instance, one weak, one soft below the clock and one soft at the
                     clock reference object at each 16-byte offset of a line (0, 16, 32, 48)
                     and each g from 1 to ``granules_max`` - 1, so referents lie in the header
                     line and in each later one. Each referent is a leaf of the next instance,
                     and each object has one strong slot to a leaf of its own instance. Every
                     object is a root.
``references``       Random instances in four regions, a share of them (``references``) weak
                     or soft with g from 1 to 5, gaps that give every line offset, strong
                     slots to any object, and timestamps spread around the clock. Each
                     referent is drawn from ``kinds``: a leaf reached only through references,
                     a remote leaf, any object (often also reached strongly), null, bad
                     (misaligned), at or above TAMS, another reference object (chains) or
                     the referent of an earlier reference object (shared).
``bench_references`` The ``bench`` heap with one object in eight (``share``) retyped as a weak
                     or soft reference whose referent is its first slot on a granule
                     boundary; half of the soft timestamps are below the clock.
==================== ==========================================================================

A job block takes a ``discover`` field with the keys below. Each of ``size``,
``clock`` and ``base`` is given once or per instance.

=============  ================================================================================
Key            Meaning
=============  ================================================================================
size           DISC_SIZE in 64-byte blocks (default 4)
clock          SOFT_CLOCK (default 0)
base           Device address of the area (default 0x0060_0000_0000 plus 16 MiB per
               instance, in the slot's data)
descriptor     False programs the registers but leaves bit 49 clear
=============  ================================================================================

The ``mutate`` field takes ``gets``, the number of referents the program gets
(each logged in the SATB log first, without a store), and ``stamps``, the
number of timestamps stored during the job. Both are spread over the threads
and use the reference objects of the smallest marked set.

The case folder of a discovering job holds ``disc_<n>.pkl``, the model's memory
and job for job block n, and ``case.txt`` gains the commands below.

===================================================  ==========================================
Command                                              Meaning
===================================================  ==========================================
``disc <inst> <base> <size> <clock>``                Discovery registers of one instance,
                                                     written before the doorbells
``dump <n> <fixed>``                                 The block's results go to the dump file
                                                     for the check after the run. With fixed
                                                     0 the host leaves the counts and fault
                                                     address to that check.
``mut <i> get <addr> <size> <value> <log>``          The program gets a referent, logged first
``mut <i> stamp <addr> <old> <new>``                 An 8-byte timestamp store
===================================================  ==========================================

12.4 Cases
----------

The discovery cases are listed below. Each top-level row runs the check after
the run (section 12.2).

======================  ====  ==================================================================
Case                    Mode  Covers
======================  ====  ==================================================================
disc_grid_64            64    The grid heap: each outcome of a weak, tagged soft and kept soft
                              reference at every line offset with g from 1 to 5, remote
                              referents, 20 entries in each list of 24 (a list ending on a
                              beat)
disc_grid_32            32    The same with compressed references and g from 1 to 9
disc_grid_full_64       64    The grid with 16 entries a list, so every list fills on a beat
                              boundary and four candidates of each overflow
disc_random_64          64    Random reference heap with every referent kind, lists with room
                              for all (partial beats), interleaved read bursts
disc_random_32          32    The same with compressed references
disc_overflow_64        64    Half the instances are references, lists of one block, so most
                              lists overflow and the lists are checked as a set
disc_overflow_32        32    The same with one to three blocks per instance
disc_shared_64          64    Nine weak references to one referent in a list of eight, and two
                              soft references of two instances to one referent, one of them in
                              a list of zero blocks
disc_zero_64            64    Lists of zero blocks: every candidate overflows
disc_off_64             64    A job without bit 49 on a heap with reference types (referents
                              traced as slots, no header written), then one with it
disc_window_64          64    An area ending at the window's limit, one 64 bytes past it
                              (WINDOW), one ending past 2^48 (BAD_DESC), then a clean job
disc_mut_64             64    Stores, referent gets and timestamp stores during the mark, with
                              overflowing lists
disc_mut_32             32    The same with compressed references and room for every candidate
disc_two_64             64    Both slots discover at once, slot 1 with compressed references and
                              overflowing lists
disc_two_one_64         64    Slot 0 discovers while slot 1 marks a reference heap without
                              discovery, then the other way round
disc_bench4m            64    Benchmark heap with one object in eight a reference (``make perf``)
======================  ====  ==================================================================

The directed tests of the testbench run on these cases as listed in the test
plan below.

12.5 Test plan
--------------

The behaviours of the feature and the rows that check them are listed below.
The rows are in ``dv/lists/test.list`` (``top_disc_*``, first seeds), ``dv/lists/regress.list``
(second seeds) and
``dv/lists/perf.list`` (``perf_disc_bench4m``).

=================================  ===========================================================
Behaviour                          Rows
=================================  ===========================================================
Tagging and each outcome           top_disc_grid_64, top_disc_grid_32, top_disc_random_64,
                                   top_disc_random_32: each outcome of a tagged referent in
                                   both lists, soft clocks below, at and above a timestamp
Referents in later lines (R1)      top_disc_grid_64, top_disc_grid_32: the header line and
                                   later lines at every 16-byte offset, in both modes
Beat boundary                      top_disc_grid_64, top_disc_grid_full_64: a list ending on
                                   a beat, and a list filling on one
Partial last beat                  top_disc_random_64, top_disc_random_32
Overflow                           top_disc_overflow_64, top_disc_overflow_32,
                                   top_disc_grid_full_64, checked as a set
One referent, two holders (R2)     top_disc_shared_64, and the self-test
                                   ``test_check_accepts_one_listed_one_overflowing``
A design that never tags (R2)      The self-tests ``test_check_fails_design_that_never_tags``
                                   and ``test_post_check_on_dump``
Zero-size list                     top_disc_zero_64, top_disc_shared_64
Referent kinds                     top_disc_random_64, top_disc_overflow_64: remote, chained,
                                   shared, also reached strongly
No discovery                       top_disc_off_64, top_disc_two_one_64: a heap with
                                   reference types marked without bit 49
Area placement                     top_disc_window_64: at the window's edge, outside it, and
                                   past 2^48
Two slots                          top_disc_two_64 (both discover), top_disc_two_one_64 (one)
Mutation                           top_disc_mut_64, top_disc_mut_32: stores, gets logged by
                                   the host and timestamp stores during the mark
Abort                              top_disc_abort_busy_ctrl (CTRL abort with list writes in
                                   flight), top_disc_abort_flush (CTRL abort in the flush,
                                   ignored), top_disc_bad_desc (rejected descriptor)
Write error while marking          top_disc_wfault_mark: a list beat fails, the job aborts
Write errors after DONE (R5)       top_disc_wfault_header (header block),
                                   top_disc_wfault_beat_header (partial beat and header), at
                                   one instance, the others OK, no ABORT, and the same job
                                   run again clean
Throughput                         perf_disc_bench4m, reported with no target
Cell budget (R6)                   ``make synth`` and ``make synth-units``, outside this plan
=================================  ===========================================================

The review items R1, R2, R5 and R6 named above are those of the discovery
plan's review.

The model's own rules are checked by the self-tests in ``dv/model/test_model.py``:
tagging, the soft policy on both sides of the clock and unsigned, each dropped
outcome, the holder's owner listing a remote referent, a strong path, a chain
of references, zero-size lists, referent granules 1 to 7 in both modes, each
invalid-header rule with discovery on and off, an area past 2^48, and the list
check on good and broken areas and on a dump written as the testbench writes
it.

12.6 Results
------------

The discovery rows were run in the simulator on the first RTL with the list
writer and the discovery units in place. Their results are listed below.

===================================  =======  =========================================================
Row                                  Seeds    Result
===================================  =======  =========================================================
top_disc_* of the test list          1        20 of 21 passed
top_disc_* of the regression list    2        7 of 7 passed
top_disc_abort_busy_ctrl             1        Failed: disc_random_64 never fills the ingress buffer
                                              of the instance after the aborting one, so the test
                                              does not abort the job. The row is a fault of the
                                              case, not of the design, and no CTRL abort with list
                                              writes in flight has been run.
perf_disc_bench4m                    1        Passed, 66.2 objects per 1,000 cycles at the lowest
                                              instance, 7,498 entries listed, termination 50 cycles
model_selftest                       -        114 self-tests passed
===================================  =======  =========================================================

Two failures seen in the first runs were faults of the check, not of the
design, and were fixed before the results above: a holder whose timestamp was
stored was not counted as a possible candidate when its snapshot kept it, and
the lists of instances that completed OK beside a failed one were checked
against a cut that left out the failed instance's entries.

13 Abort bound, faulted fills and short resets
==============================================

13.1 Test plan
--------------

The rows below check the abort bound of a slot while the other slot's writes
wait, a bitmap fill that faults while mark requests merge on its line, and a
reset that no clock edge or only one sees. They are in ``dv/lists/test.list``,
and the plusargs and tests are those of the testbench document (sections 2, 6
and 8.3).

======================================  ================================================================
Row                                     Stimulus and expected outcome
======================================  ================================================================
top_two_abort_late_writes_1             ``abort_other_writes`` on two_abort_late_writes at instance 1.
                                        Slot 0's writes are answered 1,500 to 2,500 cycles late with
                                        AW and W always ready, every read in 20 to 80 cycles. Each of
                                        slot 1's eight records must be issued within 256 cycles of the
                                        later of its last response and the CTRL write (interface
                                        specification, sections 8.4 and 10), and slot 0's job must
                                        complete exact.
top_rfault_bitmap_packed_lines          rfault_bitmap on packed_lines at instance 3, its first or second
                                        bitmap fill faulted with SLVERR or DECERR on the first beat,
                                        bitmap fills answered in 150 to 440 cycles, seeds 1 and 2.
                                        Instance 3 completes with AXI_ERROR and the others with
                                        REMOTE_ABORT (sections 2.3 and 8.3), with no assertion failed.
top_rpoison_bitmap_packed_lines         The same with poison, and POISON at instance 3
top_reset_between_edges_back_to_back_1  reset_between_edges at instance 1 after the first job of
                                        back_to_back. Both links must go down, and the second job must
                                        complete with its expected records and bitmap (sections 3 and
                                        8.5). The watchdog is 100,000 cycles.
top_reset_short_back_to_back_2          reset_short at instance 2 with ``+reset_width=1``, one clock
                                        period, the same checks
======================================  ================================================================

The reset of ``top_reset_short_back_to_back_2`` is seen by exactly one
rising edge and that of ``top_reset_between_edges_back_to_back_1`` by none.
The interface specification (section 3) sets no minimum width.

13.2 Results
------------

The rows were run in the simulator before and after the repairs. Their
results are listed below.

======================================  ==============================================================
Row                                     Result
======================================  ==============================================================
top_two_abort_late_writes_1             Before: 5 of slot 1's 32 records late by 947 to 1,523 cycles.
                                        With the read lanes alone, one record 652 cycles late, held by
                                        the aborted slot's MSHRs behind the other slot's miss in the
                                        mark-bit unit. After both repairs every record within 20
                                        cycles.
top_rfault_bitmap_packed_lines,         Passed before and after. No run was shown to join a request
top_rpoison_bitmap_packed_lines         to the faulted fill, which ``unit_markbit_slots`` does.
top_reset_between_edges_back_to_back_1  Before: both links stayed up and the second job hung until the
                                        watchdog. After: passes.
top_reset_short_back_to_back_2          Passed before and after.
======================================  ==============================================================

14 Kept ABORT tags, aborts at DONE and late SATB entries
========================================================

14.1 Test plan
--------------

The rules below, of the interface specification's sections 5.5, 7.3, 8.4 and
9, are checked by the rows listed with them. The rows are in
``dv/lists/test.list``, except the two ``_full`` rows of
``dv/lists/regress.list``.

=================================  ===========================================================
Behaviour                          Rows
=================================  ===========================================================
A recorded tag ends at the next    top_abort_tag_recorded, top_abort_tag_recorded_full: the
load                               jobs 128 and 256 tags after a recorded one run
A sent tag ends at a new job of    top_abort_tag_sent, top_abort_tag_sent_full: the second
its tag                            CTRL abort of tag 0 sends its ABORT, and every instance
                                   completes
CTRL abort at the cycle of DONE    top_abort_done_1_small_64, top_abort_done_2_small_64: no
                                   assertion fails, and each status is one that section 9
                                   allows
SATB entry after the drain         Every run (no SATB read after DONE), and
                                   top_satb_after_close_24, top_satb_after_close_60: no read
                                   after the record, and the next job completes
SATB entry soon after the close    top_satb_after_close_8: read and traced before
                                   termination, or not read, either passes
Abort ended at the record          Every run (STATUS bits 0 and 1 clear at each record,
                                   ``obs_work_idle_o`` high within 8 cycles of each
                                   interrupt), and top_abort_idle and the tag rows, which
                                   check both 2,000 cycles after an aborted job
No access after the record         Every run (testbench document, section 3.3)
=================================  ===========================================================

14.2 Results
------------

The rows were run in the simulator on the RTL before the repairs of these
rules, with the results listed below. After the repairs every row passes,
the two ``_full`` rows included.

===============================  ===============================================================
Row                              Result
===============================  ===============================================================
top_abort_tag_recorded           Failed: the job of tag 124 never gets its go, because its
                                 START stops at instance 1, and the watchdog ends the run. The
                                 aborted job's records show STATUS bit 1 set.
top_abort_tag_sent               Failed: the second abort of tag 0 ends HOST_ABORT at instance
                                 2, no ABORT leaves it, and the other three wait for good.
top_abort_tag_recorded_full      Failed: the 128 jobs after the recorded tag end OK, and the
                                 job of tag 124 hangs as above
top_abort_tag_sent_full          Failed: the 255 jobs between the aborts end OK, and the second
                                 abort of tag 0 hangs as above
top_abort_done_1_small_64,       Failed: the assertion "termination declared during an abort"
top_abort_done_2_small_64        fires with the CTRL write taken 2, 1 and 0 cycles before DONE
top_satb_after_close_24          Failed: instance 1 reads the late entry's buffer after DONE,
                                 termination is declared with that read open, three instances
                                 read bitmap lines after their records, and two show work 8
                                 cycles after their interrupts
top_satb_after_close_60          Failed: the buffer is read after DONE and after the record, and
                                 the next job fails assertions of the mark-bit, read, live-byte
                                 and work count units and hangs
top_satb_after_close_8           Passed, the entry is read and traced before termination
top_abort_idle                   Failed: STATUS reads 0x0E and ``obs_work_idle_o`` is low
                                 2,000 cycles after the aborted job's records
===============================  ===============================================================

15 Reset at clock edges and port valids in reset
================================================

15.1 Test plan
--------------

The rules of the interface specification's section 3 are checked by the rows
and checks listed below. The top-level rows run seed 1 in ``dv/lists/test.list``
and seed 2 in ``dv/lists/regress.list``, and the proofs are in
``dv/lists/formal.list``.

====================================  ========================================================
Behaviour                             Rows
====================================  ========================================================
Every output changes only just        Every top-level run, from the first reset on (the edge
after a rising edge, except a fall    check of the testbench document, section 5)
of a port valid or ready with
``rst_ni``
Port valids and readies low at every  Every top-level run, from time 0 (the reset valid check
edge with ``rst_ni`` low and until    of the testbench document, section 5)
the fifth edge after the rise
A reset that falls between edges      top_reset_valid_axi_1, top_reset_valid_axi_2
while the AXI4 master holds a valid
under backpressure
A reset that falls while register     top_reset_valid_lite_1, top_reset_valid_lite_2
writes and reads are in flight
A reset shorter than a cycle, after   top_reset_pulse_access_1, top_reset_pulse_access_2
which the host starts register
accesses at once
A new low between the third and       top_reset_late_low_1, top_reset_late_low_2: the
fourth edges after a rise, in mid-    ports stay disabled, both links go down and come back,
job                                   and every job ends as in reset_mid
A reset that falls late in a cycle    top_reset_mid_cycle_1, top_reset_mid_cycle_2:
in which the instance sends a         ``reset_mid_cycle`` at instance 1 and at instance 2
message                               (``+reset_inst``). The outcomes are those of reset_mid.
A reset dropped between edges while   unit_ring
a node sends messages and returns
credits
Internal reset against the pin for    unit_common: pulses that no edge sees, pulses of one
every placement of a reset edge       cycle and longer, and falls and rises in the time step
in the cycle                          of an edge, placed at every time step of the cycle.
                                      After every edge the internal reset is compared with a
                                      model of its edges, which holds it low for two cycles
                                      at least and releases it at the fourth edge after the
                                      rise, and a change between edges fails the run.
Assertion and release of the          formal_rst_sync
internal reset, for any pin
timing
Port enable low whenever ``rst_ni``   formal_rst_sync, unit_common, and the assertions of
or the internal reset is low, and     ``sbg_rst_sync`` and ``sbg_top`` in every simulation
equal to the second catch flop
ANDed with the internal reset
Port valids and readies low from the  gate_reset_x (``make gate``, section 9.4)
first edge at power-up, while the
rest of the instance is unknown
Link outputs low from the edge after  formal_ring_reset, and the assertions of ``sbg_ring``
the first that samples the reset      in every simulation
Data, address, ID and response        Every top-level run (the reset check of the testbench
fields at their reset values from     document, section 5, and the in-reset checks of the
the third edge after the fall, and    memory model and the register driver)
the other outputs from the fourth
(ring, interrupts, activity outputs)
No clear pin reaches an edge port,    The layout check (section 9.2), at both corners
the reset of the edge flops is
timed, and ``rst_ni`` reaches the
handshake ports only through the
port enable
====================================  ========================================================

In the simulation, which has no delays, a fall of ``rst_ni`` is always seen
by the first edge after it, so the late case of the interface specification's
section 3 is not reached there. In hardware that case can only move the
internal reset by one edge, because only the catch flops see ``rst_ni`` and
their level passes two more flops before it is used. The port valids and
readies fall in the time step of the fall in the simulation. In hardware they
follow it through the clear pin of the port enable and one gate, whose delay
the layout check reports (section 9.2).
