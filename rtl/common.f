rtl/common/sbg_fifo.sv
rtl/common/sbg_rr_arb.sv
rtl/common/sbg_ram_sp.sv
rtl/common/sbg_ram_1r1w.sv
rtl/common/sbg_rst_sync.sv
