rtl/sbg_pkg.sv
rtl/common/sbg_fifo.sv
rtl/common/sbg_rr_arb.sv
rtl/common/sbg_ram_sp.sv
rtl/common/sbg_ram_1r1w.sv
rtl/common/sbg_flop_ram.sv
rtl/models/fakeram7_256x256.sv
rtl/models/fakeram_256x64.sv
rtl/models/fakeregfile_64x64.sv
rtl/sbg_mem_guard.sv
rtl/sbg_mem_rd.sv
rtl/sbg_mem_wr.sv
rtl/sbg_mem.sv
dv/tb/sbg_cover_inst.sv
dv/unit/mem/tb_mem_tags.sv
