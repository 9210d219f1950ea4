# No set bit is lost: a bit of the symbolic granule that the host left set
# or that a mark reported newly set, and that is never cleared, is held every
# cycle in memory, a RAM way owning its line, the stage 4 write or the full
# write-back buffer, and is in memory after the flush. Same configuration as
# no_double_mark, without clears of the symbolic granule and with the watched
# line fixed to line 0, one of the three lines of set 0. Bounded proof of 22
# cycles from reset with the bit-level engine. Within it the host's bit is
# filled into a way (cycle 14), its word is written in stage 4 (cycle 17)
# and the first mark is reported (cycle 19). An eviction or the flush of a
# dirty line is not reached.

[options]
mode bmc
depth 22

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS -DKEEP_SYMBOLIC sbg_pkg.sv sbg_fifo.sv sbg_bypass.sv fv_ram_sp.sv sbg_markbit_miss.sv sbg_markbit_wb.sv sbg_markbit_tags.sv sbg_markbit_data.sv sbg_markbit_flush.sv sbg_markbit.sv fv_markbit.sv --top fv_markbit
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
