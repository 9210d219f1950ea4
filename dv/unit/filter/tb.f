rtl/sbg_pkg.sv
rtl/sbg_filter_list.sv
rtl/sbg_filter.sv
dv/unit/filter/tb_filter.sv
