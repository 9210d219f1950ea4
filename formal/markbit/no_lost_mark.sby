# No set bit is lost: a symbolic granule reported newly set and never
# cleared is held every cycle in memory, a RAM way owning its line, the
# stage 4 write or the full write-back buffer, and is in memory after the
# flush. Same configuration as no_double_mark, without clears of the
# symbolic granule. Bounded proof of 24 cycles from reset, which
# reaches the first mark (cycle 19) but not a flush or an eviction.

[options]
mode bmc
depth 24

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -DKEEP_SYMBOLIC sbg_pkg.sv sbg_fifo.sv sbg_ram_1r1w.sv fv_ram_sp.sv sbg_markbit_miss.sv sbg_markbit_wb.sv sbg_markbit_tags.sv sbg_markbit_data.sv sbg_markbit_flush.sv sbg_markbit.sv fv_markbit.sv --top fv_markbit
prep -top fv_markbit
async2sync

[files]
rtl/sbg_pkg.sv
rtl/common/sbg_fifo.sv
rtl/common/sbg_ram_1r1w.sv
formal/markbit/fv_ram_sp.sv
rtl/sbg_markbit_miss.sv
rtl/sbg_markbit_wb.sv
rtl/sbg_markbit_tags.sv
rtl/sbg_markbit_data.sv
rtl/sbg_markbit_flush.sv
rtl/sbg_markbit.sv
formal/markbit/fv_markbit.sv
