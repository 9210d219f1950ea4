rtl/common/sbg_fifo.sv
rtl/common/sbg_skid.sv
rtl/common/sbg_bypass.sv
rtl/common/sbg_rr_arb.sv
rtl/common/sbg_ram_sp.sv
rtl/common/sbg_ram_1r1w.sv
rtl/common/sbg_flop_ram.sv
rtl/common/sbg_rst_sync.sv
