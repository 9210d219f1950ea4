.. ============================================================================
.. interface.rst : ports, registers and memory formats
.. ============================================================================

==================================
Shannonbridge-GC interface
==================================

1 Design
========

Shannonbridge-GC marks the live objects of a managed heap held in device
memory. One instance (``sbg_top``) has an AXI4 master for memory, an AXI4-Lite
register port, two ring links and one interrupt per job slot. Four instances
are joined in a unidirectional ring (instance 0 drives instance 1, and
instance 3 drives instance 0) and trace one heap together. The heap is divided into 1 MiB
regions, and a region belongs to the instance whose ``instance_id_i`` equals
the region index modulo four. An instance marks and scans only objects whose
header lies in its own regions and forwards every other reference to its owner
over the ring.

A job marks every object below top-at-mark-start (TAMS) that is reachable from
the roots and the SATB entries given to the four instances. It leaves one mark
bit per 16-byte granule in the bitmap, a 32-bit live-byte count per region in
the live-byte table, and one completion record per instance.

Each instance has two job slots, 0 and 1, so that two hosts can mark their own
heaps at the same time. A host is given the same slot on all four instances and
drives one job at a time in it. Everything that sections 4 to 9 say of "the
job" holds for the job of one slot, with the registers of that slot's page.
Section 10 gives the rules between the two slots.

2 Ports
=======

2.1 Clock, reset and straps
---------------------------

The instance has one clock and one active-low reset. The table below lists
them with the strap and the interrupt.

=================  ===  =====  ==================================================
Port               Dir  Width  Description
=================  ===  =====  ==================================================
clk_i              in   1      Clock, 575 MHz
rst_ni             in   1      Reset, active low, asynchronous (section 3)
instance_id_i      in   2      Instance number, static while out of reset
irq_o              out  2      Interrupt of each slot, active high, level
=================  ===  =====  ==================================================

2.2 Register port
-----------------

The register port is an AXI4-Lite slave with 14-bit addresses and 32-bit data.
Its five channels are independent. ``awprot`` and ``arprot`` are ignored. A
write with a partial strobe updates only the strobed bytes.

====================  ===  =====
Port                  Dir  Width
====================  ===  =====
s_axil_aw{valid,...}  in   awaddr 14, awprot 3
s_axil_w{valid,...}   in   wdata 32, wstrb 4
s_axil_b{valid,...}   out  bresp 2
s_axil_ar{valid,...}  in   araddr 14, arprot 3
s_axil_r{valid,...}   out  rdata 32, rresp 2
====================  ===  =====

2.3 Memory port
---------------

The memory port is an AXI4 master with 48-bit addresses, 256-bit data and
5-bit IDs. The R channel carries a poison bit in ``m_axi_ruser_i``.

=====================  ===  ======================================================
Signal group           Dir  Use
=====================  ===  ======================================================
m_axi_ar*              out  Reads. ``arid`` is a read tag (0 to 31). ``arlen`` is
                            0 (32 bytes) or 1 (64 bytes), ``arsize`` 5,
                            ``arburst`` INCR. The address is aligned to the
                            transfer size.
m_axi_r*               in   Read data, returned in any order across IDs and in
                            order within an ID. ``rready`` is high outside reset.
m_axi_aw*, m_axi_w*    out  Writes, all with ID 0, ``awlen`` 0 or 1, ``awsize``
                            5, INCR, aligned to the transfer size. At most 8
                            writes are outstanding.
m_axi_b*               in   Write responses. ``bready`` is high outside reset.
=====================  ===  ======================================================

``awcache`` and ``arcache`` are 0011 (normal, bufferable), and ``awprot`` and
``arprot`` are 000. A read is not issued while a write of its slot to the same
64-byte line is outstanding, so a read always sees every earlier write of its
slot at the same instance.
An R beat with ``rresp`` SLVERR (10) or DECERR (11), or with ``ruser`` set, is a
read fault. A B response with SLVERR or DECERR is a write fault.

2.4 Ring links
--------------

Each instance has an ingress link from the previous instance and an egress
link to the next one. The table below gives the signals of one link as seen at
the sender.

==================  ==================  =====  ==========================================
Sender port         Receiver port       Width  Description
==================  ==================  =====  ==========================================
ring_out_valid      ring_in_valid       1      A message is transferred this cycle
ring_out_msg        ring_in_msg         72     Message (section 7)
ring_out_up         ring_in_up          1      Level, sender out of reset
ring_out_credit     ring_in_credit      2      Pulse from receiver per channel, one entry freed
ring_out_link_up    ring_in_link_up     1      Level from receiver, link usable
==================  ==================  =====  ==========================================

2.5 Activity outputs
--------------------

Three outputs let a testbench or a performance monitor follow the work of an
instance. Each has one bit per slot, and they have no effect on the block.

=================  ===  =====  =================================================
Port               Dir  Width  Description
=================  ===  =====  =================================================
obs_mark_o         out  2      Pulse for each granule whose mark was newly set
obs_work_idle_o    out  2      Level, the slot's work count is zero
obs_term_o         out  2      Pulse when instance 0 declares termination of the
                               slot's job, or when another instance receives
                               its DONE
=================  ===  =====  =================================================

Each activity output is registered once more at the top level, as ``irq_o``
is, so a pulse or level appears one cycle after the internal event. The reset
values of these flops are given in section 3.

3 Clock and reset
=================

The instance has one clock, ``clk_i``, and one reset input, ``rst_ni``, which
only the reset synchronizer sees. Its two catch flops are cleared by
``rst_ni`` and pass a one along at each rising edge while ``rst_ni`` is high,
and two synchronizer flops without reset carry the level of the second catch
flop on as the internal reset. The internal reset therefore changes only just
after a rising edge of ``clk_i``, and it lasts two cycles at least.
It clears every other control flop of the instance through its asynchronous
clear, except the edge flops described below, so the core and both ring links
are always reset together.

The AXI4 fabric port of the instance and the register port's interconnect
share ``rst_ni``, which is therefore the reset of both interfaces. The AMBA AXI
and ACE Protocol Specification, section A3.1.2 (Reset), requires a master to
drive ARVALID, AWVALID and WVALID low and a slave to drive RVALID and BVALID low
during reset, and allows the reset to be asserted asynchronously. The rule
applies at every rising edge at which ``rst_ni`` is low. A port enable in the
synchronizer meets it, and also keeps both ports from taking a transfer
until the logic behind them has left reset. This flop is cleared by
``rst_ni`` and loads the AND of the second catch flop and the first
synchronizer flop at each rising edge. It equals the second catch flop ANDed
with the internal reset, without the glitch that such a gate would have
where the second catch flop of a short pulse rises at the edge at which the
internal reset falls. The ten handshake
outputs of the two ports are the levels of the units ANDed with the port
enable. They are the valids ``m_axi_arvalid_o``, ``m_axi_awvalid_o``,
``m_axi_wvalid_o``, ``s_axil_bvalid_o`` and ``s_axil_rvalid_o``, and the
readies ``s_axil_awready_o``, ``s_axil_wready_o``, ``s_axil_arready_o``,
``m_axi_bready_o`` and ``m_axi_rready_o``.

The edge flops drive the outputs that face logic outside the instance's reset.
They have a synchronous reset instead, and load their reset values at the
first rising edge that samples the internal reset low. They are the only
exception to the asynchronous reset of the design, and are listed below.

=========================================  =====  ===========  ===========================
Outputs                                    Flops  Reset value  Sampled by
=========================================  =====  ===========  ===========================
``ring_out_valid``, ``ring_out_up``        2      0            Next instance
``ring_in_link_up``, ``ring_in_credit``    3      0            Previous instance
``irq_o``                                  2      0            Interrupt controller
``obs_mark_o``, ``obs_term_o``             4      0            Activity monitor
``obs_work_idle_o``                        2      1            Activity monitor
=========================================  =====  ===========  ===========================

``obs_work_idle_o`` resets to 1 because the work count is zero in reset. The
logic that samples these outputs is not reset with the instance and samples
them at every edge, so the levels must settle within the output delay in a
reset as at any other time, which a clear pin fed by the reset tree does not
achieve at the slow corner. A neighbour therefore sees a link go down at an edge, and takes
either a whole message with its valid or none.

The internal reset is asserted just after the second rising edge after
``rst_ni`` falls. It is released just after the fourth rising edge after
``rst_ni`` rises, so the first edge at which the logic acts is the fifth
after the rise. The port enable falls as soon as ``rst_ni`` falls, between
edges included, and rises with that release, so the ten handshake outputs
are low from the fall until the release. A new fall of ``rst_ni`` between the
third and fourth edges after a rise cannot stop the release at the fourth
edge. The internal reset is then released for one cycle and asserted again
just after the fifth edge, the second after the new fall, while the port
enable stays low. In that cycle the ring link flops load their first levels,
so a neighbour can sample ``ring_out_up`` high at one edge between the two
resets. Apart from that case the internal reset is never released before
just after the fourth edge after a fall.

The table below gives the rising edges at which the far side of each port
takes the outputs of the instance before and in a reset. Edges are counted
from the change of ``rst_ni``, the first being the first rising edge after
it, and a change in the time step of an edge counts as one after that edge.

=================================  ======================  ========================  ======================
Outputs                            AXI4 and register       AXI4 and register         Ring links, interrupts
                                   port valids and         port data, address,       and activity outputs
                                   readies                 ID and response fields
=================================  ======================  ========================  ======================
Last values before reset taken at  Last before the fall    Second after the fall     Third after the fall
Reset values taken from            First after the fall    Third after the fall      Fourth after the fall
Reset values taken until at least  Fifth after the rise    Fifth after the rise      Fifth after the rise
=================================  ======================  ========================  ======================

Until the internal reset is asserted the core runs on for the first and
second edges after the fall. The AXI4 master and the register port make no
transfer then, because their valids and readies are low. A unit can still
count a handshake at those two edges that the port did not make, its own
valid against a ready of the far side or a valid of the far side against its
own ready, and the internal reset, asserted just after the second edge,
clears it. After a low of ``rst_ni`` shorter than a cycle the far side has
left reset by the first edge and may start a transfer at once. As AXI
requires, it holds the valid until the ready of the instance rises after the
release, so the transfer waits and is not lost. The ring links still carry
messages at the two edges. A neighbour takes the last of them at the third
edge, as a whole message with its valid or as a credit pulse decided at the
second edge. The interrupt and activity flops likewise load the core's last
values at the second edge, which the far side takes at the third. An input
sampled at the first two edges reaches the ring link flops only through at
least one other flop, so it can decide at most the last message, sent at the
second edge.

The clock must run while ``rst_ni`` is low and for at least four rising edges
after it falls, so that the edge flops take their reset and the internal reset
is sampled low at two edges. A fall within the setup time of the first edge,
or a rise within the recovery time of the catch flops before it, can be seen
one edge later, which moves every later edge of this section by one. The ten
handshake outputs follow a fall of ``rst_ni`` through the clear pin of the
port enable and one gate, so a fall closer to an edge than that delay can
leave them high at that edge.

``rst_ni`` needs no minimum width in cycles of ``clk_i``. A pulse that no
rising edge sees still clears the catch flops and gives two cycles of internal
reset, from just after the second edge after the fall to just after the
fourth. The neighbours then sample ``ring_out_up`` of the instance low at the
fourth and fifth edges and ``ring_in_link_up`` low at the fourth to the sixth,
and each neighbour takes its link down at the first of them (section 7.1).

At power-up the synchronizer flops hold no defined level. The ten handshake
outputs are low from the moment ``rst_ni`` is low, because the port enable is
cleared by ``rst_ni`` itself. The internal reset, and with it the data,
address, ID and response fields of the AXI4 and register ports, is undefined
until just after the second rising edge with ``rst_ni`` low, and the outputs
of the edge flops until just after the third.

While the internal reset is asserted no ring valid or credit is driven, and
both ring link-up and sender-up levels are low. ``ring_out_msg`` is not reset
and is defined only while ``ring_out_valid`` is high. An access in flight when the
internal reset is asserted ends with it.

The fabric and the interconnect drive their own valids low at every edge with
``rst_ni`` low, by the same rule. They must take every low of ``rst_ni`` as a
reset, one that no edge sees included, as an asynchronous reset does, because
the instance forgets every transfer in flight and a far side that missed the
low could keep a response or wait for a write beat that no longer comes.
Their other levels may change at any time after ``rst_ni`` falls, and the
instance may sample them at the first two edges. The data, address, ID and
response fields of both ports are cleared through clear pins, so in the cycle
after the internal reset is asserted they can change later than the output
delay allows. Every valid of both ports is low then.

A reset of one instance does not reset its neighbours. Section 8.5 gives its
effect on a job in progress.

4 Registers
===========

The register space has four 4 KiB pages, selected by address bits 13:12. Page 0
holds the registers of slot 0 and page 1 those of slot 1, each at the offsets
below. Page 2 is the management page (section 4.1), which the device maps to
its management controller alone. Page 3 holds no register.

The registers of one slot's page are listed below. Reset values are zero unless
given. Reading a write-only field returns zero. An access to an unlisted offset
returns SLVERR and has no effect.

======  ================  ======  ========================================================
Offset  Name              Access  Fields
======  ================  ======  ========================================================
0x000   ID                RO      Block identifier 0x5B6C0300
0x004   INSTANCE          RO      [1:0] instance_id_i
0x008   STATUS            RO      [0] job active, from the load until the completion
                                  record is written, [1] aborting, from the abort
                                  until the completion record is written, [2] egress
                                  link up, [3] ingress link up, [4] completion pending,
                                  [15:8] tag of the current or last job
0x00C   CTRL              WO      [0] abort the current job (write 1)
0x010   JOB_BASE_LO       RW      Job ring base [31:6] (bits 5:0 read zero)
0x014   JOB_BASE_HI       RW      Job ring base [47:32] in bits 15:0
0x018   JOB_SIZE          RW      [3:0] log2 of the job ring's slot count (0 to 15)
0x01C   JOB_PROD          RW      Job ring producer index (doorbell)
0x020   JOB_CONS          RW      Job ring consumer index (section 8.1)
0x024   CPL_BASE_LO       RW      Completion ring base [31:5]
0x028   CPL_BASE_HI       RW      Completion ring base [47:32] in bits 15:0
0x02C   CPL_SIZE          RW      [3:0] log2 of the completion ring's slot count
0x030   CPL_PROD          RO      Completion ring producer index
0x034   CPL_CONS          RW      Completion ring consumer index
0x040   SATB_BASE_LO      RW      SATB ring base [31:4]
0x044   SATB_BASE_HI      RW      SATB ring base [47:32] in bits 15:0
0x048   SATB_SIZE         RW      [3:0] log2 of the SATB ring's slot count
0x04C   SATB_PROD         RW      SATB ring producer index
0x050   SATB_CONS         RO      SATB ring consumer index, cleared at job load
0x054   SATB_CTRL         RW      [0] closed
0x058   SATB_WIN_LO       RW      SATB buffer window base [31:4]
0x05C   SATB_WIN_HI       RW      SATB buffer window base [47:32] in bits 15:0
0x060   SATB_WINSZ_LO     RW      SATB buffer window size in bytes [31:4]
0x064   SATB_WINSZ_HI     RW      SATB buffer window size [47:32] in bits 15:0
0x070   IRQ_STATUS        RW1C    [0] completion written
0x074   IRQ_ENABLE        RW      [0] completion interrupt enable
0x080   CNT_OBJECTS       RO      Objects marked by the current or last job
0x084   CNT_BYTES_LO      RO      Bytes marked [31:0]
0x088   CNT_BYTES_HI      RO      Bytes marked [63:32]
0x08C   CNT_SPILLS        RO      Spill blocks written
0x090   CNT_BAD_REFS      RO      Bad references counted
0x094   FAULT_LO          RO      First fault address [31:0]
0x098   FAULT_HI          RO      First fault address [63:32]
0x09C   LAST_STATUS       RO      [7:0] status of the last completed job, [8] bitmap valid
0x0A0   DISC_BASE_LO      RW      Discovery area base [31:6] (bits 5:0 read zero)
0x0A4   DISC_BASE_HI      RW      Discovery area base [47:32] in bits 15:0
0x0A8   DISC_SIZE         RW      [15:0] length of each discovery list in 64-byte blocks
0x0B0   SOFT_CLOCK_LO     RW      Soft clock [31:0]
0x0B4   SOFT_CLOCK_HI     RW      Soft clock [63:32]
======  ================  ======  ========================================================

Bit ``s`` of ``irq_o`` is registered once more after IRQ_STATUS AND IRQ_ENABLE
of slot ``s``, so it is high from the cycle after any bit of the AND is set
until the cycle after the last one clears. Ring indices are free-running
32-bit counters, and the entry of index ``i`` is at position ``i mod 2^SIZE``.
The host configures the rings while no job is pending and must not change a
ring's base or size while it holds entries. JOB_BASE, JOB_SIZE, CPL_BASE, CPL_SIZE, SATB_BASE,
SATB_SIZE, the SATB window registers, DISC_BASE, DISC_SIZE and SOFT_CLOCK
ignore writes from the start of a descriptor fetch until the job's
completion, so a range cannot move after its window check. The discovery
registers are read only by a job whose descriptor asks for discovery
(section 6.5). A write to one page never changes a register of the other slot.
The link bits of STATUS show the instance's links and read the same in both
pages.

4.1 Management page
-------------------

The management page holds the memory window of each slot, a range of device
addresses that every memory access of the slot's jobs must lie in (section
8.1). The window of slot ``s`` is ``[base, limit)``, with both ends at 4 KiB
granularity, and it is empty when the limit is not above the base. Both
windows are empty after reset, so a slot runs no job until its window is set.
A window may be changed only while its slot holds no job, because it is checked
when a job is fetched and loaded. The limit register holds address bits 47:12,
so the highest limit is 0xFFFF_FFFF_F000 and the last 4 KiB below 2^48 lies in
no window. The registers are listed below, with slot 1's
window 16 bytes above slot 0's.

======  ================  ======  ========================================================
Offset  Name              Access  Fields
======  ================  ======  ========================================================
0x000   ID                RO      Block identifier 0x5B6C0300
0x004   INSTANCE          RO      [1:0] instance_id_i
0x010   WIN0_BASE_LO      RW      Slot 0 window base [31:12] (bits 11:0 read zero)
0x014   WIN0_BASE_HI      RW      Slot 0 window base [47:32] in bits 15:0
0x018   WIN0_LIMIT_LO     RW      Slot 0 window limit [31:12] (bits 11:0 read zero)
0x01C   WIN0_LIMIT_HI     RW      Slot 0 window limit [47:32] in bits 15:0
0x020   WIN1_BASE_LO      RW      Slot 1 window base [31:12]
0x024   WIN1_BASE_HI      RW      Slot 1 window base [47:32] in bits 15:0
0x028   WIN1_LIMIT_LO     RW      Slot 1 window limit [31:12]
0x02C   WIN1_LIMIT_HI     RW      Slot 1 window limit [47:32] in bits 15:0
======  ================  ======  ========================================================

5 Memory formats
================

All words are little-endian. Addresses named "device" are AXI addresses.
Heap offsets are byte offsets from the heap base.

5.1 Job ring and descriptor
---------------------------

The job ring holds 64-byte descriptors at ``JOB_BASE + 64 * (index mod 2^JOB_SIZE)``.
The host writes a descriptor and then advances JOB_PROD. The fields of a
descriptor are listed below.

=====  ========  ==================================================================
Word   Bits      Field
=====  ========  ==================================================================
0      63:0      Heap host-virtual base
1      47:0      Heap device base
1      48        Compressed references (1) or 64-bit references (0)
1      49        Discover weak and soft references (section 6.5)
1      63:50     Reserved, must be zero
2      40:0      Heap limit in bytes (heap size), bits 63:41 must be zero
3      40:0      TAMS as a heap offset, bits 63:41 must be zero
4      47:0      Bitmap device base, bits 63:48 must be zero
5      47:0      Live-byte table device base, bits 63:48 must be zero
6      47:0      Spill area device base
6      63:48     Spill area size in 64-byte blocks
7      47:0      Root array device base
7      63:48     Root count
=====  ========  ==================================================================

A descriptor is rejected with status BAD_DESC when any of these rules fails:

* the heap limit is nonzero, at most 2^40 and a multiple of 64;
* TAMS is at most the heap limit and a multiple of 16;
* the heap device base is a multiple of 64 and the host-virtual base a
  multiple of 16;
* the heap device base plus the limit is at most 2^48, and the host-virtual
  base plus the limit is at most 2^64;
* the bitmap and live-byte table bases are multiples of 64, and each range
  (section 5.3 and 5.4) ends at or below 2^48;
* the spill base is a multiple of 64, the spill size is nonzero, and the spill
  area ends at or below 2^48;
* the root base is a multiple of the reference size, and the root array ends
  at or below 2^48;
* with bit 49 set, the discovery area (section 5.9) ends at or below 2^48;
* every reserved bit is zero.

A job may have a root count of zero. A larger root set than 65,535 entries can
be passed through the SATB ring.

5.2 Objects
-----------

Every object starts at a 16-byte aligned heap offset with an 8-byte header
word. Bits 40:0 of the header hold the heap offset of the object's type
descriptor, and bits 63:41 are flags that the block ignores. An array has a
length word at byte 8, whose bits 31:0 hold the element count, and its
elements start at byte 16.

A type descriptor is 16 bytes at a 16-byte aligned heap offset. Word 0 is
described below, and word 1 is a 64-bit reference bitmap or the heap offset of
an offset list.

=====  ===========================================================================
Bits   Field
=====  ===========================================================================
7:0    Code, 0xC5 for a valid descriptor
9:8    Kind: 0 instance, 1 reference array, 2 primitive array, 3 invalid
10     Instance only: word 1 is an offset list offset (1) or a reference bitmap (0)
13:12  Primitive array only: log2 of the element size in bytes
31:16  Instance only: object size in 16-byte granules, nonzero
33:32  Instance in a discovering job only: reference type, 0 none, 1 soft, 2 weak,
       3 invalid
38:34  Instance in a discovering job only: referent granule ``g`` of a soft or
       weak reference
63:39  Reserved, ignored (bits 11, 14 and 15 are ignored too)
=====  ===========================================================================

In a job that does not discover, and for both array kinds, bits 63:32 are
ignored.

The size of an object in bytes is:

* instance: 16 times the granule count;
* reference array: 16 plus the element count times the slot size, rounded up
  to a multiple of 16;
* primitive array: 16 plus the element count shifted left by the element size,
  rounded up to a multiple of 16.

A slot is 8 bytes with 64-bit references and 4 bytes with compressed
references, naturally aligned. For an instance with a reference bitmap, bit
``i`` names the slot at byte ``i`` times the slot size. Bits naming slots at or
beyond the object's size are ignored. An offset list is 64-byte aligned. Its
first 32-bit word is the entry count (0 to 4,095), and each following 32-bit
word is the byte offset of a slot from the object start, a multiple of the
slot size (low bits are ignored). Entries at or beyond the object's size are
ignored. A type must name no slot inside the header word (bitmap bit 0, bit 1
with compressed references, or a list offset below 8), no slot twice, and, for
a soft or weak reference, not its timestamp word. Every element of a reference
array is a slot.

A header is invalid, and the reference to it is a bad reference, when the
descriptor offset is not a multiple of 16 or its descriptor does not lie wholly
below the heap limit, when the code is not 0xC5 or the kind is 3, when an
instance has a granule count of zero, or an offset list that is not 64-byte
aligned, has a count above 4,095, or does not lie wholly below the heap limit
(count word and entries), or when the object does not end at or below TAMS.
In a discovering job, the header of an instance is also invalid when its
reference type is 3, and the header of a soft or weak reference is invalid
when its type uses an offset list, when ``g`` is zero, when ``g`` is not
below the granule count, or when its reference bitmap does not name the slot
at byte ``16 g`` (bit ``2 g`` with 64-bit references, bit ``4 g`` with
compressed references, so ``g`` above 15 is invalid with compressed
references).
A mark already set in the bitmap when the job starts counts as marked, so a
reference to that granule ends there.

5.3 Bitmap
----------

Bit ``g mod 8`` of the byte at ``bitmap base + g / 8`` is the mark of the
granule at heap offset ``16 g``. Only the granule of an object's header is
marked. The bitmap range is ``ceil(limit / 8192) * 64`` bytes. The host clears
the bitmap below TAMS before the job starts. The block writes whole 64-byte
lines, and a line covers 8 KiB of heap, which lies in one region and so belongs
to one instance.

5.4 Live-byte table
-------------------

The 32-bit word at ``live base + 4 r`` counts the bytes of marked objects whose
header lies in region ``r`` (heap offset bits 40:20). The block adds to the
value that the host left there and saturates at 0xFFFFFFFF. The range is
``ceil(limit / 2^20) * 4`` bytes rounded up to 64. Writes carry a 4-byte
strobe, so instances never overwrite each other's words.

5.5 Root array and SATB ring
----------------------------

The root array holds ``root count`` references in the job's format (8 or 4
bytes each). The SATB ring holds 16-byte entries at
``SATB_BASE + 16 * (index mod 2^SATB_SIZE)``. Word 0 bits 47:0 give the device
address of a buffer, and word 1 bits 31:0 its reference count. A buffer must
be aligned to the reference size and lie wholly inside the SATB window, or the
job aborts with BAD_SATB. An entry with a reference count of zero is checked in
the same way. References in roots and SATB buffers are treated alike.

The host hands over a buffer by writing the entry and then advancing
SATB_PROD. At the remark pause it sets SATB_CTRL.closed. The ring is drained
from the first cycle in which ``closed`` is set, every entry up to SATB_PROD
has been fetched and no entry's buffer read is outstanding (SATB_CONS then
equals SATB_PROD). From that cycle to the next job load the instance fetches
no further entry, whatever SATB_PROD does. The host clears ``closed`` and sets
SATB_PROD equal to the new job's start (zero, since SATB_CONS is cleared at
job load) before it rings the doorbell.

5.6 Spill area
--------------

The spill area is a stack of 64-byte blocks, each holding eight 64-bit mark
stack entries. Its contents are private to the instance and have no meaning to
the host.

5.7 Completion ring and record
------------------------------

The completion record of job ``i`` is written at
``CPL_BASE + 32 * (CPL_PROD mod 2^CPL_SIZE)``, after which CPL_PROD advances.
When ``CPL_PROD - CPL_CONS`` equals the ring size, the record waits until the
host advances CPL_CONS. The host must never move CPL_CONS past CPL_PROD. The
fields are listed below.

=====  ======  ===============================================================
Word   Bits    Field
=====  ======  ===============================================================
0      7:0     Status (section 5.8)
0      8       Bitmap valid, set when the status is OK
0      23:16   Job tag
0      63:32   Bad references counted
1      31:0    Objects marked
1      63:32   Spill blocks written
2      63:0    Bytes marked
3      63:0    Fault address (section 5.8)
=====  ======  ===============================================================

The record in memory cannot be trusted when its own write fails. The job
still completes as described in section 8.2, and LAST_STATUS and FAULT then
hold the outcome of the job.

5.8 Status codes
----------------

The status of a job is one of the codes below. Every status other than OK
leaves the bitmap and live-byte table invalid, and clears the bitmap valid bit
of the record and of LAST_STATUS.

=====  ============  =======================================================  ===============
Code   Name          Cause                                                     Fault address
=====  ============  =======================================================  ===============
0x00   OK            Termination                                              First bad reference, else 0
0x01   BAD_DESC      Descriptor rejected (section 5.1)                        Descriptor address
0x02   DESC_FAULT    Read fault on the descriptor fetch                       Descriptor address
0x03   AXI_ERROR     SLVERR or DECERR on any other read or write              Device address (8.3)
0x04   POISON        Poisoned read data                                       Device address
0x05   RANGE_FAULT   A request outside its range (never expected)             Device address
0x06   SPILL_FULL    The spill area is full                                   Spill base
0x07   BAD_SATB      A SATB buffer outside its window or misaligned           SATB entry address
0x08   HOST_ABORT    CTRL abort                                               0
0x09   REMOTE_ABORT  ABORT message from another instance                      0
0x0A   LINK_DOWN     A ring link of the instance went down during the job     0
0x0B   WINDOW        A ring or range of the job outside the slot's window     Descriptor address
=====  ============  =======================================================  ===============

The fault address of AXI_ERROR is the device address of the failing read or
write. During the flush after DONE it is the address of the first write that
fails, and for the completion record's own write it is the record's address.

5.9 Discovery area
------------------

A discovering job writes its reference lists into the discovery area at
DISC_BASE, which is ``64 * (1 + 2 * DISC_SIZE)`` bytes long. Each instance has
its own area. The area holds a header block of 64 bytes, then the soft list,
then the weak list, each DISC_SIZE blocks of eight 8-byte entries, so each
list has room for ``8 * DISC_SIZE`` entries. Entry ``i`` of the soft list is at
``DISC_BASE + 64 + 8 i`` and entry ``i`` of the weak list at
``DISC_BASE + 64 + 64 * DISC_SIZE + 8 i``. An entry is the host-virtual address
of a listed reference object (the heap host-virtual base plus the object's heap
offset). A list's entries take the indices from 0 up without a gap, in any
order of objects. Entries are written in 32-byte beats, so a beat holds four
entries. A list's last beat, written at the flush after DONE, carries only the
strobes of its entries, and no other byte of the lists is written. The
block never reads the discovery area.

The header block is written at the flush after DONE, after the lists, as one
64-byte write. Its words are listed below.

======  ======  ===============================================================
Word    Bits    Field
======  ======  ===============================================================
0       63:0    Entries in the soft list
1       63:0    Entries in the weak list
2       63:0    Soft candidates not listed because the soft list was full
3       63:0    Weak candidates not listed because the weak list was full
4       7:0     Job tag
4       63:8    Zero
5 to 7  63:0    Zero
======  ======  ===============================================================

The overflow counts saturate at 0xFFFFFFFF. A job that does not discover, or
that aborts, writes no header block, and an aborted job may have written some
list beats.

6 Marking rules
===============

6.1 Reference decoding
----------------------

A reference from a root, a SATB buffer or a slot is decoded as follows.

* Null (all zero) is dropped.
* With 64-bit references, the heap offset is the reference minus the
  host-virtual base, computed over 64 bits. A borrow, or any of bits 63:40 of
  the difference set, makes it a bad reference.
* With compressed references, the heap offset is the 32-bit reference shifted
  left by 3.
* An offset at or above the heap limit, or with any of bits 3:0 set, is a bad
  reference.
* An offset at or above TAMS is live by rule and is dropped without a count.
* Otherwise the owner is offset bits 21:20 and the granule is offset bits 39:4.

A bad reference increments CNT_BAD_REFS, and the first one of a job is kept in
FAULT. It is never followed. For a bad reference found in decoding the
recorded value is the reference as read (a compressed one zero-extended). For
a reference to an invalid header it is the reference rebuilt in the job's
format from the object's heap offset.

6.2 Marking and scanning
------------------------

The owner tests and sets the object's mark. A mark that was already set ends
the reference. A newly set mark puts the object on the owner's mark stack, and
the object is scanned once: its header and type descriptor are read, the
object is checked (section 5.2), its size is added to its region's live-byte
count, CNT_OBJECTS and CNT_BYTES, and every slot is decoded as a reference.
When the header is invalid, the mark is cleared again before the job ends, no
size is counted, and the object is not scanned. Because a later reference can
mark the same object again, a reference to an invalid header is counted at
least once and at most once per reference to it.

A reference array is scanned in chunks of 256 elements.

6.3 Counting
------------

CNT_OBJECTS and CNT_BYTES count the valid objects marked by this instance.
CNT_SPILLS counts spill blocks written. CNT_BAD_REFS counts bad references
found by this instance's decoding and header checks. All counters clear at job
load, and also when a descriptor is rejected or its fetch faults, and keep
their value after the job.

6.4 Marking under mutation
--------------------------

The host may store into reference slots while a job marks. The snapshot is the
heap when the doorbell is rung, and the results are defined by it when the host
keeps the rules below.

* Before it overwrites a slot, the host writes the slot's old value into a SATB
  buffer, and it hands that buffer over before it sets SATB_CTRL.closed. A null
  old value may be left out.
* A stored value is null, a reference to an object that was reachable at the
  snapshot, or a reference to an object at or above TAMS.
* A slot is written with one naturally aligned store of the slot size.
* Headers, array lengths, type descriptors and offset lists below TAMS do not
  change during the job.
* In a discovering job, before its program gets the referent of a soft or
  weak reference, the host writes the referent into a SATB buffer, as it
  does for an overwritten slot. A referent slot is a slot, so the rules above
  hold for it too, and a timestamp is written with one aligned 8-byte store.

The block never writes the heap, and it reads each slot of an object once while
it scans the object. That read returns the value at the snapshot or any value
stored before the read.

A job under mutation marks exactly the objects below TAMS that are reachable in
the snapshot from the roots and the SATB entries. A logged old value names an
object that was reachable at the snapshot or lies at or above TAMS, so the log
adds no object to that set. It keeps the objects whose last path was cut by a
store. New objects are allocated at or above TAMS, are live by rule and are
never read.

The results are fixed as listed below.

=======================================  ==================================================
Result                                   Under mutation
=======================================  ==================================================
Bitmap, live-byte table                  Exactly as for the snapshot
CNT_OBJECTS, CNT_BYTES                   Exactly as for the snapshot
CNT_BAD_REFS of a SATB entry's reader    Every bad logged value counts once
CNT_BAD_REFS of a slot's owner           A bad value that a slot held at the snapshot counts
                                         once, or not at all when the slot was overwritten
                                         before the read
FAULT                                    One of the bad references counted, zero when the
                                         count is zero
CNT_SPILLS                               Not fixed
Discovery lists and header block         As for the snapshot, except for a reference object
                                         whose referent or timestamp was stored during the
                                         job (below)
=======================================  ==================================================

The block reads the referent and the timestamp of a reference object once,
together, when it scans the object, and each read returns the snapshot value
or any value stored before the read. The outcome of such an object (section
6.5) follows the values read, so it may or may not be listed. Every result of
the job, the bitmap included, is then the result for the snapshot with that
object's outcome taken from its snapshot values or from the values it held
after a store, each object on its own.

References to invalid headers follow section 6.2 over the references actually
read, the logged values included.

6.5 Reference discovery
-----------------------

A job whose descriptor sets word 1 bit 49 discovers weak and soft references.
A reference object is an instance whose type has reference type 1 (soft) or 2
(weak). Its referent is the slot at byte ``16 g`` of the object, and the 64-bit
word at byte ``16 g + 8`` is its timestamp. When the owner scans a weak
reference, or a soft reference whose timestamp is below SOFT_CLOCK (compared
unsigned), the referent is tagged for the object's list. A soft reference
whose timestamp is at or above SOFT_CLOCK is kept, and its referent is an
ordinary slot, as is every other slot of a reference object. The timestamp of
a weak reference is not used.

A tagged referent is decoded as in section 6.1, and its outcome is one of
those below.

============================  ===================================================
Tagged referent               Outcome
============================  ===================================================
Null                          Dropped, nothing listed
Bad reference                 Counted and recorded as in section 6.1, nothing
                              listed
At or above TAMS              Dropped, nothing listed
Any other, list has room      A candidate. The reference object is listed, and the
                              referent is neither marked nor forwarded
Any other, list full          A candidate. One overflow is counted, and the
                              referent is decoded on as an ordinary slot
============================  ===================================================

The instance that scans the reference object lists it, whichever instance
owns the referent. A reference object is scanned once, so it is listed at most
once per job. Which candidates of a list overflow depends on the order in which
they are found, and is free. Per instance and list, the entries plus the
overflows equal the candidates, and an overflow is counted only when the list
holds ``8 * DISC_SIZE`` entries. A DISC_SIZE of zero is allowed, and every
candidate then overflows.

A discovering job marks exactly the objects below TAMS that are reachable from
the roots and the SATB entries when the referent of every listed object is
not followed. A referent that is also reachable another way, through a
strong slot or a reference object that overflowed or was kept, is marked.
CNT_OBJECTS, CNT_BYTES and the live-byte table count the marked objects as in
section 6.3. A job that does not discover marks as if no type had a reference
type.

7 Ring protocol
===============

7.1 Link
--------

A receiver holds ``link_up`` low while it is in reset or while the sender's
``up`` is low. Both levels, like the valid and the credit lines, come from
flops with a synchronous reset, so they change only just after a rising edge of
``clk_i`` and within the output delay, in a reset as at any other time
(section 3). While ``link_up`` is low it empties its input buffer, and the
sender clears its credit counts. A link carries two channels, one per job slot, and each
channel has its own input buffer of 6 entries at the receiver, its own credit
count at the sender and its own credit line. When both sides are up, the
receiver raises ``link_up`` and returns one credit pulse on each channel's line
for each entry of that channel's buffer. The sender sends a message of a
channel only when it holds a credit of that channel. At most one message
crosses a link per cycle, and each channel delivers its messages in order.

7.2 Messages
------------

A message is 72 bits. The fields are listed below.

=======  =======================================================================
Bits     Field
=======  =======================================================================
71:69    Type: 1 REF, 2 START, 3 TOKEN, 4 DONE, 5 ABORT
68:67    Source instance
66:65    Destination instance (REF), else the originator
64       Flag: START second pass, TOKEN black
63:56    Job tag
55       Slot, which names the channel
54:0     Body: REF granule in bits 35:0, TOKEN count in bits 54:0 (two's
         complement)
=======  =======================================================================

An instance buffers body bits 35:0 of a received message and forwards a TOKEN
body sign-extended from bit 35 and every other body zero-extended from it.
Every body that an instance sends fits this form, because its TOKEN count is
kept modulo 128 and sent sign-extended from bit 6. A REF from another source with any of body bits
54:36 set is forwarded with those bits cleared.

The sender keeps the last credit of each channel for ABORT. The table below
gives the credits of its channel that a message needs before it is sent, in the
order in which the sender serves the messages of one channel when several wait.
A forwarded START, TOKEN or DONE counts as the instance's own message. Between
the channels, an ABORT of either slot is sent first, and otherwise the two
channels take turns.

============================================  =================  =========
Message                                       Credits needed     Priority
============================================  =================  =========
ABORT, own or forwarded                       1                  1
REF passing through to another instance       2                  2
START, TOKEN, DONE                            3                  3
REF of the instance itself                    3                  4
============================================  =================  =========

Every message but ABORT therefore leaves at least one slot of the receiver's
buffer free, and every message but ABORT and a passing REF leaves two, so
traffic already on the ring always moves. Links are FIFO for every type, so
the messages of one source arrive in the order in which it sent them.

REF messages addressed to the instance go to its mark-bit unit and never wait
on its egress link. A REF whose tag is not the current job's is dropped.

7.3 Job start, termination and abort
------------------------------------

The job tag is bits 7:0 of the job's sequence index in the job ring, so the
four instances agree on it without reading the descriptor. Instance 0 sends
START when it has loaded the job, each other instance forwards it once it has
loaded the same tag, and when START returns, instance 0 sends it round once
more with the flag set. An instance starts the job's work (reading its roots
and SATB ring) and sends REF messages only after the second pass, and it
forwards the second pass before its first REF. A REF of the loaded job can
still reach an instance before its own second pass, and is marked like any
other.

Every instance counts REF messages sent (when one enters its egress queue)
minus those received. Instance 0 starts a token when it is passive. An instance
is passive when its work count is zero, its egress queue is empty, its roots
are read, its SATB ring is closed and drained, and no read is outstanding, and
each of these has held for the work counter's full latency. An instance
forwards the token only when passive, adding its count and blackening it if it
has received a REF since it last forwarded the token. Instance 0 declares
termination when the token returns white with a zero sum while it is white and
passive, and sends DONE round the ring. Each instance then writes back its
bitmap lines and live-byte entries, waits for every write response, and writes
its completion record.

An instance that aborts a job sends ABORT with the tag. An instance sends at
most one ABORT per tag and job, its own or a forwarded one, and an ABORT that
it may not send is dropped. So the originator removes its ABORT when it
returns, and when two instances abort one job at once each ABORT stops at the
other originator, after every instance has received one of them. An ABORT
that cannot be sent because the egress link is down is dropped, and counts as
sent. An instance also drops an ABORT that it originated itself.

An ABORT for the current job takes effect when it enters the receiver's input
buffer, not when it reaches the buffer's head. The job is aborting (STATUS
bit 1) at most 4 cycles after the message arrives on the link. The messages
ahead of the ABORT in the buffer are then taken at one a cycle, REFs being
dropped, so the ABORT reaches the head and is forwarded within a number of
cycles set by the buffer depth, whatever the load on the mark-bit unit. An
ABORT that reaches the head of the buffer also aborts the current job, which
matters only for a job loaded while the ABORT waited in the buffer. The
instance ends its abort only once every ABORT in its input buffer has been
forwarded or dropped, so the next job's START never overtakes the ABORT.

Each slot of an instance keeps the job tags listed below. A tag returns every
256 jobs, so each kept tag covers one job. A failed descriptor counts as the
load of an aborted job with its tag, and t below is the tag of a load or of a
failed descriptor.

==========  ==========================================  ==========================================
Kept tag    Set by                                      Ends at
==========  ==========================================  ==========================================
Loaded      A load or a failed descriptor               The next load or failed descriptor
Recorded    A failed descriptor, or an ABORT whose tag  The next load. A load of the recorded tag
            is 1 to 127 ahead of the loaded and the     aborts with REMOTE_ABORT.
            recorded tag
Sent (2)    An ABORT sent, or dropped at a down link.   A load or failed descriptor of t, unless
            It takes a free entry before it replaces    it is t - 1, or t while t is recorded
            the older tag.
==========  ==========================================  ==========================================

A START whose tag is 1 to 128 behind the loaded or the recorded tag is
dropped. A START for the recorded tag, or for the loaded tag of an aborted
job, is turned into ABORT, or dropped if that tag is kept as sent. An ABORT
of the previous job can still arrive after the next job loads, because
instances that have taken DONE still forward it. It is then forwarded or
dropped by the kept tags like any other, and a checker must accept it.

The kept tags rely on two orders. The completion record of a failed
descriptor is written only after its ABORT has been sent, so at most two
ABORTs wait at an instance. A message of a job must have left the ring before
the job two later is loaded anywhere. This holds when the host rings a job of
a slot only after every instance has written its record of the job before,
because a message crosses the ring in less time than a record write and a
descriptor fetch take.

A control message other than ABORT waits while the egress link is down, except
that an instance that is aborting drops it. A REF passing through an instance
whose egress link is down, or that is aborting, is dropped, because its job can
no longer terminate. A checker must therefore not count a REF of an aborted job
as lost.

7.4 Link down during a job
--------------------------

A job is active at an instance from its load until the instance takes DONE or
aborts. When the ingress or the egress link of an instance goes down while a
job is active, the instance aborts the job with LINK_DOWN and sends ABORT on its
egress link, which is dropped if that link is the one that went down. A reset
instance loses the REFs in its buffer and its counts, so without this rule a
token that had already passed it could come back white with a zero sum and
the other instances would report the job done with objects unmarked. A link
that goes down after the instance has taken DONE, or while it is already
aborting, leaves the job's outcome as it was. A job that is loaded while a
link of the instance is down aborts at once with LINK_DOWN. An instance stops
forwarding the token as soon as one of its links is down.

8 Job life cycle
================

8.1 Doorbell and load
---------------------

While JOB_CONS differs from JOB_PROD and no job is active, the instance reads
the descriptor at JOB_CONS, checks it and loads it. Loading clears the
slot's own lines of the bitmap cache, its descriptor cache entries, its
live-byte entries, its counters and its SATB_CONS. JOB_CONS advances when the job's completion record has been
written. JOB_CONS is writable only while no job is active and no completion
is pending. A write at another time is ignored.

A write to JOB_CONS starts no fetch. The instance fetches again only after the
next write to JOB_PROD, and from then on while the two differ, so a JOB_PROD
that differs from JOB_CONS starts a descriptor fetch at JOB_CONS. After a
reset both indexes are zero. The host then writes JOB_CONS first and JOB_PROD
second, both to the next job's sequence index, and only then rings the
doorbell by advancing JOB_PROD. The tag then matches the other instances, and
no descriptor is fetched from the slot of index zero.

The window of the slot (section 4.1) is checked twice. Before the descriptor
is fetched, the whole job ring (``64 * 2^JOB_SIZE`` bytes from JOB_BASE) and the
whole completion ring (``32 * 2^CPL_SIZE`` bytes from CPL_BASE) must lie in the
window. After the descriptor passes its own check (section 5.1), every range
of the job must lie in the window: the heap's device range, the bitmap, the
live-byte table, the spill area, the root array, the SATB ring
(``16 * 2^SATB_SIZE`` bytes from SATB_BASE), the SATB buffer window and, in a
discovering job, the discovery area (section 5.9). An empty
range (a root count or SATB window size of zero) always passes. A job that
fails either check completes without a load, with status WINDOW, sends ABORT with its
tag as a bad descriptor does, and makes no memory access outside the window.
Like a rejected descriptor, it clears the counters and shows its tag in
STATUS.
Its completion record is written only when the completion ring lies in the
window. Otherwise no record is written, CPL_PROD does not move, LAST_STATUS
holds WINDOW, FAULT holds the descriptor's address, IRQ_STATUS bit 0 is set and
JOB_CONS advances. A slot whose window is empty therefore runs no job.

8.2 Completion
--------------

After termination the instance writes back its dirty bitmap lines and
live-byte words and, in a discovering job, the last beat of each list and the
header block (section 5.9). This is the flush. The completion record is written
only when every write of the flush has its response and no read is
outstanding, and IRQ_STATUS bit 0 is set
only after the record's own write response. Once the instance has taken DONE
it sends no ABORT. A memory fault then still sets the status and the fault
address, as described below for writes, and the job runs on to its record.

A bitmap or live-byte write-back, list beat or header block write that fails
with SLVERR or DECERR during the flush sets the status to AXI_ERROR, with the first failing write's address as
the fault address and the bitmap valid bit clear. The rest of the flush and
every outstanding response are still waited for, and the record is then
written. The other instances are not affected and complete with OK.

When the record's own write fails, IRQ_STATUS bit 0 is still set after its
response, LAST_STATUS holds AXI_ERROR with the bitmap valid bit clear, FAULT
holds the record's device address, and CPL_PROD and JOB_CONS advance as for a
good write. The record in memory cannot be trusted. The other instances are not
affected.

8.3 Faults
----------

A read or write fault, poisoned data, a range fault, a full spill area or a bad
SATB buffer while the job runs aborts it with the status of section 5.8, and
the instance sends ABORT. A bad descriptor or a descriptor fault completes the
job at once with its status, sends ABORT, and makes no other memory access.

The outcomes of a write that is answered with SLVERR or DECERR are listed
below. In every case the bitmap valid bit of the failing instance is clear.

=======================================  ===========================  ===========================  ==========================
Failing write                            Status of this instance      Fault address                Other instances
=======================================  ===========================  ===========================  ==========================
Bitmap line write-back while marking     AXI_ERROR, the job aborts    The write's device address   Receive ABORT, complete
                                                                                                   with REMOTE_ABORT
Spill block write                        AXI_ERROR, the job aborts    The write's device address   REMOTE_ABORT
Live-byte word write-back while marking  AXI_ERROR, the job aborts    The write's device address   REMOTE_ABORT
Discovery list beat while marking        AXI_ERROR, the job aborts    The write's device address   REMOTE_ABORT
Any write of the flush after DONE        AXI_ERROR, then the rest of  The first failing write's    Not affected, because no
                                         the flush, every response    device address               ABORT is sent after DONE,
                                         and the record                                            complete with OK
Completion record write                  AXI_ERROR in LAST_STATUS     The record's address         Not affected
                                         (section 8.2)
=======================================  ===========================  ===========================  ==========================

The write-backs while marking are evictions from the bitmap cache and the
live-byte entries. The writes of the flush are the bitmap lines and live-byte
words written back after DONE and, in a discovering job, the last list beats
and the header block.

8.4 Abort
---------

On an abort the instance stops issuing requests, sends every W beat of writes
already accepted, discards dirty bitmap lines, live-byte entries, list entries
not yet written, its stack and queued ring traffic, returns ring credits as buffers empty, and waits for every
outstanding read and write response and for its egress credits to return (or
its egress link to go down). It then writes its completion record, which ends
the job, so STATUS bits 0 and 1 then read zero and the slot's work count is
zero (``obs_work_idle_o`` high) until the next load. The record is written
within 256 cycles after the later of two points: the arrival of the
last outstanding response, and the completion ring having room for the
record.

An ABORT message that arrives after the instance has taken DONE for the same
tag is forwarded and otherwise ignored, and the instance completes with its
own outcome. A CTRL abort written after DONE is ignored in the same way.

The bound holds for each slot while the other slot runs a job, and an abort of
one slot changes nothing of the other slot's job (section 10).

8.5 Reset of one instance
-------------------------

A reset of one instance takes down both of its links, clears the registers of
both slots and the windows (JOB_CONS included), and drops its share of the jobs
of both slots. Its two neighbours see a link go down and abort the jobs of both
slots with LINK_DOWN (section 7.4), and the ABORT of
the instance after it carries the abort to the rest of the ring, which
completes with REMOTE_ABORT. No instance completes such a job with OK unless
termination was declared by a token that had passed the reset instance before
the reset. An instance whose descriptor fetch was in flight while its link
was down loads the job with both links up again. It is not aborted, sends no
ABORT, and waits at its START barrier with the instances after it, so the host
writes CTRL abort to every other instance once its STATUS shows the job's tag
or its record is written. Once the instance leaves
reset, its links come up again with full credits on both sides, the host
programs its rings and JOB_CONS, and the next job runs normally on all four.
The host starts that job only once every link is up (STATUS bits 2 and 3 of
every instance), and never gives the reset instance a job that another
instance has already started.

9 Ordering and conflicts
========================

Where two requests meet on one address or resource, the outcome is given below.

==========================================  =====================================================
Case                                        Outcome
==========================================  =====================================================
Two references to one granule at once       Exactly one newly set mark, one scan
Local and ring request in the same cycle    Order free, same outcome
Several bad references in one job           Any one of them may be the first recorded
Register write while a job is active        Takes effect at once, except JOB_CONS (section 8.1)
Abort command and termination together      The first to reach the job unit decides the status,
                                            and an abort in the same cycle as DONE wins
ABORT message or CTRL abort after DONE      Ignored, the job completes with its own outcome
                                            (section 8.4)
Two instances abort one job at once         Every instance aborts once, each ABORT stops at
                                            the other originator (section 7.3)
Link down and another abort cause together  The first to reach the job unit decides the status
Write fault after DONE                      AXI_ERROR, no ABORT, the flush completes (section 8.2)
JOB_CONS and JOB_PROD after a reset         JOB_CONS first, then JOB_PROD, then the doorbell
                                            (section 8.1)
Read of a line with a write outstanding     The read waits for the write response
SATB_PROD advanced after close              Entries handed over before the drain are read,
                                            later ones are not (section 5.5)
Bad reference and an abort fault            The fault address is the abort's
Jobs of both slots on one cache set,        Each slot hits only its own lines, and either may
the stack array or the write path           wait for the other, with results exact for each
Both slots' messages on one link            Each channel keeps its order, an ABORT of either
                                            slot goes first (section 7.2)
Abort or fault of one slot                  The other slot's job runs on unchanged (section 10)
Window changed while its slot holds a job   Not allowed (section 4.1)
Two reference objects with one referent     Each is a candidate on its own, and either may be
                                            listed or overflow (section 6.5)
More candidates than a list's room          Which of them overflow is free (section 6.5)
Order of the entries in a list              Free, indices from 0 without a gap (section 5.9)
==========================================  =====================================================

10 Two job slots
================

The two slots of an instance run their jobs independently. A slot has its own
register page, interrupt, job ring, completion ring, SATB ring, job tag
sequence, START barrier, termination token, counters and abort, and its own
ring channel on every link. The tags of the two slots are unrelated, because
a message names its slot.

An error, fault, range fault, rejected descriptor, window rejection, spill
overflow or abort of one slot ends that slot's job alone. The other job runs on,
and its bitmap, live-byte table, counters and completion record are exactly
what they would be if it ran alone, except CNT_SPILLS, which depends on the
share of the mark stack that the slot is given. A reset of the instance ends
the jobs of both slots (section 8.5).

The slots share the bitmap cache, descriptor cache, live-byte entries, mark
stack, read tags and the memory port. While both slots are marking, from the
later job's second START pass until either job's flush after DONE has finished
or either job aborts, each slot is given half of the bitmap cache's ways, half
of the descriptor cache, half of the live-byte entries and a mark stack
watermark of half the array. A lone job is given all of them. A slot's job that
waits for its barrier, or whose completion record waits for room in its
completion ring, therefore does not halve the other job's share. This affects
only performance and CNT_SPILLS.

Reference discovery is set for each job, with each slot's own discovery
registers, area, lists and counts, so a slot that discovers and one that does
not run side by side.

A slot's memory accesses are checked against the ranges of its own job, which
all lie in its window, so one host's job never reads or writes the other host's
memory. A slot's completion record is written through a write kept for
records, so the record write never waits behind the other slot's writes, and
the abort bound of section 8.4 holds for each slot while the other is busy.
The writes of a DONE flush share the other writes with the other slot, so a
flush, and the record after it, can wait for the other slot's write
responses. After an aborted job, the slot's next descriptor fetch can wait in
the same way.
Termination is declared for each slot's job within 200 cycles of its last work
item retiring at any instance, whatever the other slot's job is doing.

