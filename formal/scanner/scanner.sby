# Scanner reads stay inside the heap, one live add per live allocation, and
# continuation work events balance, with four objects, four descriptor
# entries and four-element chunks, over any memory contents, entries and
# response order. Unbounded (k-induction, depth 3).

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS sbg_pkg.sv sbg_fifo.sv sbg_rr_arb.sv sbg_ram_1r1w.sv fakeregfile_64x64.sv sbg_scanner_pkg.sv sbg_scanner_req.sv sbg_scanner_desc.sv sbg_scanner_lines.sv sbg_scanner_list.sv sbg_scanner_step.sv sbg_scanner.sv fv_scanner.sv --top fv_scanner
prep -top fv_scanner
async2sync
flatten
cutpoint w:u_dut.u_lines.ram_rdata w:u_dut.u_desc.data_o w:u_dut.u_list.walk_value
opt_clean

[files]
rtl/sbg_pkg.sv
rtl/common/sbg_fifo.sv
rtl/common/sbg_rr_arb.sv
rtl/common/sbg_ram_1r1w.sv
rtl/models/fakeregfile_64x64.sv
rtl/sbg_scanner_pkg.sv
rtl/sbg_scanner_req.sv
rtl/sbg_scanner_desc.sv
rtl/sbg_scanner_lines.sv
rtl/sbg_scanner_list.sv
rtl/sbg_scanner_step.sv
rtl/sbg_scanner.sv
formal/scanner/fv_scanner.sv
