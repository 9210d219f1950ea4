# A granule is never reported newly set twice unless it was cleared in
# between, every request is answered once, memory sees only whole bitmap
# lines, no line is valid in two ways of a set, and every returned beat
# finds stage 3 empty on its way to the RAM. Two sets of two ways, two
# MSHRs, four pool entries, five lines, up to four requests, any latency,
# order and backpressure, and the RAM reduced to bit 37 of each word, which
# holds the symbolic granule. Bounded proof of 24 cycles from reset with the
# bit-level engine. The first mark can be reported at cycle 17.

[options]
mode bmc
depth 24

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS sbg_pkg.sv sbg_fifo.sv sbg_bypass.sv fv_ram_sp.sv sbg_markbit_miss.sv sbg_markbit_wb.sv sbg_markbit_tags.sv sbg_markbit_data.sv sbg_markbit_flush.sv sbg_markbit.sv fv_markbit.sv --top fv_markbit
prep -top fv_markbit
async2sync

[files]
rtl/sbg_pkg.sv
rtl/common/sbg_fifo.sv
rtl/common/sbg_bypass.sv
formal/markbit/fv_ram_sp.sv
rtl/sbg_markbit_miss.sv
rtl/sbg_markbit_wb.sv
rtl/sbg_markbit_tags.sv
rtl/sbg_markbit_data.sv
rtl/sbg_markbit_flush.sv
rtl/sbg_markbit.sv
formal/markbit/fv_markbit.sv
