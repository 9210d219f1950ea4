rtl/sbg_scanner_pkg.sv
rtl/sbg_scanner_req.sv
rtl/sbg_scanner_desc.sv
rtl/sbg_scanner_lines.sv
rtl/sbg_scanner_list.sv
rtl/sbg_scanner_step.sv
rtl/sbg_scanner.sv
