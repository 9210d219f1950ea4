rtl/common/sbg_fifo.sv
rtl/common/sbg_skid.sv
rtl/common/sbg_rr_arb.sv
rtl/common/sbg_rst_sync.sv
dv/unit/common/tb_common.sv
