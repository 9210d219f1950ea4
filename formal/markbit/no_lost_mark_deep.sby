# No set bit is lost through eviction, refill or flush, checked past the
# depth of no_lost_mark. The properties and the watched granule are those of
# no_lost_mark. Requests follow a fixed order of lines on the ring input,
# marks of lines 0, 2, 4 and 0 again, each offered from the cycle after the
# one before was taken, at any bit 36 or 37 of either word. A free count of
# one to four ends the order early, and the flush may follow. Memory takes
# every request at once and starts a line as soon as one is open and room
# allows, in any order, and the stack backpressure stays free.
#
# Set 0 holds lines 0, 2 and 4, so the third mark evicts line 0 and the
# fourth reads it back. A dirty flush of line 0 completes at cycle 30 and a
# refill of line 0 holding the written-back bit reaches a RAM way at cycle 39
# (reach.sby, tasks flush and refill).
#
# Bounded proof of 40 cycles from reset with the bit-level engine.

[options]
mode bmc
depth 40

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS -DKEEP_SYMBOLIC -DSCRIPTED -DFAST_MEMORY sbg_pkg.sv sbg_fifo.sv sbg_bypass.sv fv_ram_sp.sv sbg_markbit_miss.sv sbg_markbit_wb.sv sbg_markbit_tags.sv sbg_markbit_data.sv sbg_markbit_flush.sv sbg_markbit.sv fv_markbit.sv --top fv_markbit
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
