# No set bit is lost through eviction or flush. The symbolic granule is bit
# 37 of either word of line 0, and it is never cleared. A bit of it that the
# host left set or that a mark reported newly set is held every cycle in
# memory, a RAM way owning its line, the stage 4 write or the full
# write-back buffer. Every write of its line carries it, and after the flush
# it is in memory. No line is valid in two ways of a set, and every returned
# beat finds stage 3 empty on its way to the RAM.
#
# Configuration: two sets of two ways, two MSHRs, four pool entries, five
# lines, up to four requests on the ring and clear inputs, any stack
# backpressure, reads answered after any delay in any order, writes accepted
# after any delay. The RAM keeps bit 37 of each word, and requests hit bit 36
# or 37 of either word. Set 0 holds lines 0, 2 and 4, so the third of them
# evicts one of the first two.
#
# Bounded proof of 26 cycles from reset with the bit-level engine, about 13
# minutes. The host's bit is filled into a way at cycle 10 and written in
# stage 4 at cycle 15, and line 0 is evicted dirty and written to memory with
# the bit at cycle 24 (reach.sby, task evict). The refill of line 0 after that
# and a dirty flush of it lie deeper, and no_lost_mark_deep.sby checks them
# with the requests in a fixed order of lines.

[options]
mode bmc
depth 26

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
