rtl/sbg_pkg.sv
rtl/common/sbg_fifo.sv
rtl/sbg_filter.sv
dv/unit/filter/tb_filter.sv
