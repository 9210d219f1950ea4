# Scanner reads lie in the heap of their own slot, are aligned and never
# reuse an id in flight. Every header and slot read id goes once through
# request, read, storage, use and release, on the line it was given, and every
# read, stored line, lookup, dispatch and extraction keeps the slot of the
# record that caused it. Stored lines always find a free line and room in the
# write buffer. Each slot's work count never falls below zero, and one of them
# stays above zero while the scanner holds anything. Nothing of an aborted
# slot leaves the scanner or is counted after its abort, also once the slot
# has loaded again with old items still queued behind the other slot's, and
# the fault address, two cycles after the faulted beat, is that of the read
# as issued. A referent reaches a header-line job or a range only in a job
# that discovers, in one place, named by the line's mask. Four header ids,
# two fill and two slot ids, 64
# descriptor entries, four-element chunks and two job contexts (64 KiB heaps
# at different device bases) in either reference mode. The memory starts a
# line only into room, from the cycle its request is taken, unless the line
# is faulted or of an aborting slot, and presents its beats in the next two
# cycles.
#
# bmc (the default task): any entries of either slot, readies, memory order,
# faults and contents, the split level free, and slot 1 aborting at any time
# and staying aborted until a load, which may come once its reads have
# returned and after which it gets no entries. Bounded (BMC, depth 19 cycles
# from reset).
#
# deep: every ready high, the memory starting a waiting read whenever its
# kind has room, one object entry of slot 0 in 1 KiB of the heap, no abort or
# fault, four descriptor words of fixed content (the first with a free
# reference type and referent granule) and a free descriptor cache hit. The
# address checks are left to bmc. The tags are checked here: none without
# discovery, the referent given to its own line only, the soft clock
# compare, and the popped object as the holder of at most one tag. Bounded
# (BMC, depth 35 cycles from reset).
#
# cover: the model of deep. The last beat of a header line is reached at step
# 9, the first dispatch at step 20, the first slot of a header line at step 24
# and the first slot of a slot line at step 35, and a tagged referent of a
# header line at step 24 and of a slot line at step 35. The second stage of the read
# translation delays the header read by one cycle and the slot read by one
# more.
#
# cover_design: as cover, with two object entries and the descriptor cache
# hit as the design computes it. The first slot of a header line is reached
# at step 34 and the first slot of a slot line at step 39, because the first
# hit waits for a descriptor fill (figures of the one-slot scanner, not run
# again for two slots). It is not a row of the formal list, to keep CI short.

[tasks]
bmc: default
deep
cover
cover_design

[options]
bmc: mode bmc
bmc: depth 19
deep: mode bmc
deep: depth 35
cover: mode cover
cover: depth 36
cover_design: mode cover
cover_design: depth 40

[engines]
bmc: abc bmc3
deep: abc bmc3
cover: smtbmc yices
cover_design: smtbmc yices

[script]
bmc: read_slang -DSYNTHESIS sbg_pkg.sv sbg_fifo.sv sbg_ram_1r1w.sv fakeregfile_64x64.sv sbg_scanner_pkg.sv sbg_scanner_queue.sv sbg_scanner_desc.sv sbg_scanner_store.sv sbg_scanner_object.sv sbg_scanner_gen.sv sbg_scanner_list.sv sbg_scanner.sv fv_scanner.sv --top fv_scanner
deep: read_slang -DSYNTHESIS -DFV_DEEP sbg_pkg.sv sbg_fifo.sv sbg_ram_1r1w.sv fakeregfile_64x64.sv sbg_scanner_pkg.sv sbg_scanner_queue.sv sbg_scanner_desc.sv sbg_scanner_store.sv sbg_scanner_object.sv sbg_scanner_gen.sv sbg_scanner_list.sv sbg_scanner.sv fv_scanner.sv --top fv_scanner
cover: read_slang -DSYNTHESIS -DFV_DEEP -DFV_COVER sbg_pkg.sv sbg_fifo.sv sbg_ram_1r1w.sv fakeregfile_64x64.sv sbg_scanner_pkg.sv sbg_scanner_queue.sv sbg_scanner_desc.sv sbg_scanner_store.sv sbg_scanner_object.sv sbg_scanner_gen.sv sbg_scanner_list.sv sbg_scanner.sv fv_scanner.sv --top fv_scanner
cover_design: read_slang -DSYNTHESIS -DFV_DEEP -DFV_COVER -DFV_TWO_ENTRIES sbg_pkg.sv sbg_fifo.sv sbg_ram_1r1w.sv fakeregfile_64x64.sv sbg_scanner_pkg.sv sbg_scanner_queue.sv sbg_scanner_desc.sv sbg_scanner_store.sv sbg_scanner_object.sv sbg_scanner_gen.sv sbg_scanner_list.sv sbg_scanner.sv fv_scanner.sv --top fv_scanner
prep -top fv_scanner
async2sync
flatten
bmc: cutpoint w:u_dut.u_store.ram_rdata w:u_dut.u_object.desc_data
cover_design: cutpoint w:u_dut.u_store.ram_rdata w:u_dut.u_object.desc_data
# A free hit is a superset of the cache's behaviour, so a pass still holds
# for the design, and the first lookup can dispatch without a fill.
deep: cutpoint w:u_dut.u_store.ram_rdata w:u_dut.u_object.desc_data w:u_dut.u_object.s2_found_q
cover: cutpoint w:u_dut.u_store.ram_rdata w:u_dut.u_object.desc_data w:u_dut.u_object.s2_found_q
# The AIGER model takes no undefined bits, so reads past the end of arrays
# whose depth is not a power of two are left free after mapping.
memory_map
opt -full
techmap
opt -fast
setundef -undriven -anyseq
setundef -anyseq
opt_clean

[files]
rtl/sbg_pkg.sv
rtl/common/sbg_fifo.sv
rtl/common/sbg_ram_1r1w.sv
rtl/models/fakeregfile_64x64.sv
rtl/sbg_scanner_pkg.sv
rtl/sbg_scanner_queue.sv
rtl/sbg_scanner_desc.sv
rtl/sbg_scanner_store.sv
rtl/sbg_scanner_object.sv
rtl/sbg_scanner_gen.sv
rtl/sbg_scanner_list.sv
rtl/sbg_scanner.sv
formal/scanner/fv_scanner.sv
