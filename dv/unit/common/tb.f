rtl/common/sbg_fifo.sv
rtl/common/sbg_skid.sv
rtl/common/sbg_rr_arb.sv
dv/unit/common/tb_common.sv
