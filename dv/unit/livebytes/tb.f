rtl/sbg_pkg.sv
rtl/common/sbg_fifo.sv
rtl/common/sbg_rr_arb.sv
rtl/common/sbg_skid.sv
rtl/sbg_livebytes.sv
dv/unit/livebytes/tb_livebytes.sv
