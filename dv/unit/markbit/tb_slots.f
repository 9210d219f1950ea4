rtl/sbg_pkg.sv
rtl/common/sbg_fifo.sv
rtl/common/sbg_bypass.sv
rtl/common/sbg_ram_sp.sv
rtl/common/sbg_ram_1r1w.sv
rtl/models/fakeram7_256x256.sv
rtl/models/fakeregfile_64x64.sv
rtl/sbg_markbit_miss.sv
rtl/sbg_markbit_wb.sv
rtl/sbg_markbit_tags.sv
rtl/sbg_markbit_data.sv
rtl/sbg_markbit_flush.sv
rtl/sbg_markbit.sv
dv/unit/markbit/tb_markbit_slots.sv
