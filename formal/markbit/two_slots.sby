# Two slots in the configuration of no_lost_mark. Ring and clear requests
# carry a free slot, the split may change in any cycle, and the slot that
# does not hold the watched granule may flush, load or abort in any cycle.
# The watched slot's set bit is held every cycle and reaches memory with
# every write of its line, a request reads and writes only a way filled
# with its own slot's line, a write-back is counted from its victim choice
# to its hand-over, and every read and write goes to its own slot's bitmap.
# With two ways a slot owns one way while split.
#
# Bounded proof from reset with the bit-level engine (depth below). The
# cover task shows an eviction of the other slot's line and an abort clear
# held off by a lock within the depth.

[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 22
cover: mode cover
cover: depth 22

[engines]
prove: abc bmc3
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -DKEEP_SYMBOLIC -DTWO_SLOTS sbg_pkg.sv sbg_fifo.sv sbg_bypass.sv fv_ram_sp.sv sbg_markbit_miss.sv sbg_markbit_wb.sv sbg_markbit_tags.sv sbg_markbit_data.sv sbg_markbit_flush.sv sbg_markbit.sv fv_markbit.sv --top fv_markbit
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
