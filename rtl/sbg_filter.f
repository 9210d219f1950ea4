rtl/sbg_filter.sv
