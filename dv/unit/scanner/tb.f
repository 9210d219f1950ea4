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
dv/unit/scanner/tb_scanner.sv
