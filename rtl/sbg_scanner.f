rtl/sbg_scanner_pkg.sv
rtl/sbg_scanner_queue.sv
rtl/sbg_scanner_desc.sv
rtl/sbg_scanner_store.sv
rtl/sbg_scanner_object.sv
rtl/sbg_scanner_gen.sv
rtl/sbg_scanner_list.sv
rtl/sbg_scanner.sv
