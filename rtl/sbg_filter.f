rtl/sbg_filter_list.sv
rtl/sbg_filter.sv
