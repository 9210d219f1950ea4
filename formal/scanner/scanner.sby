# Scanner reads lie in the heap, are aligned and never reuse an id in flight,
# stored lines always find a free line and room in the write buffer, and the
# work count stays above zero while the scanner holds anything, with four
# header ids, two fill and two slot ids, 64 descriptor entries and
# four-element chunks, over any memory contents, entries and readies. One job
# context (64 KiB heap), both reference modes. The memory starts a line only
# into room, from the cycle its request is taken, and presents its beats in
# the next two cycles.
#
# bmc (the default task): bounded (BMC, depth 18 cycles from reset).
# cover: the last beat of a header line is reached at step 8 and the first
# dispatch at step 17, within the same depth.

[tasks]
bmc: default
cover

[options]
bmc: mode bmc
cover: mode cover
depth 18

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
bmc: read_slang -DSYNTHESIS sbg_pkg.sv sbg_fifo.sv sbg_ram_1r1w.sv fakeregfile_64x64.sv sbg_scanner_pkg.sv sbg_scanner_desc.sv sbg_scanner_store.sv sbg_scanner_object.sv sbg_scanner_gen.sv sbg_scanner_list.sv sbg_scanner.sv fv_scanner.sv --top fv_scanner
cover: read_slang -DSYNTHESIS -DFV_COVER sbg_pkg.sv sbg_fifo.sv sbg_ram_1r1w.sv fakeregfile_64x64.sv sbg_scanner_pkg.sv sbg_scanner_desc.sv sbg_scanner_store.sv sbg_scanner_object.sv sbg_scanner_gen.sv sbg_scanner_list.sv sbg_scanner.sv fv_scanner.sv --top fv_scanner
prep -top fv_scanner
async2sync
flatten
cutpoint w:u_dut.u_store.ram_rdata w:u_dut.u_object.desc_data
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
rtl/sbg_scanner_desc.sv
rtl/sbg_scanner_store.sv
rtl/sbg_scanner_object.sv
rtl/sbg_scanner_gen.sv
rtl/sbg_scanner_list.sv
rtl/sbg_scanner.sv
formal/scanner/fv_scanner.sv
