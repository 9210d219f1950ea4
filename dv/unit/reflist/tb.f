rtl/sbg_pkg.sv
rtl/common/sbg_rr_arb.sv
rtl/sbg_reflist.sv
dv/unit/reflist/tb_reflist.sv
