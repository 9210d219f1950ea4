# Reachability within the proofs' depths, so no proof is vacuous.
#
# marks: a newly set mark of the symbolic granule, in the configuration of
# no_double_mark. The first one is reported at cycle 17.
#
# evict: in the configuration of no_lost_mark, the host's bit held in a RAM
# way and in the stage 4 write, and a dirty eviction of line 0 written to
# memory with the set bit.
#
# flush_free: in the configuration of no_lost_mark, with free requests and
# memory, a completed flush that wrote the set bit of line 0 back (cycle 29).
#
# refill_free: in the configuration of no_lost_mark with a memory that takes
# every request at once, the refill of line 0 after its dirty eviction
# (cycle 38 with the one-slot unit, whose read address had no register for
# the slot's base; not run since, so its depth of 41 is untried). Two runs
# took 590 s and 1,056 s on the shared machine, so it is not in the formal
# list.
#
# flush and refill: in the configuration of no_lost_mark_deep, the same
# flush (cycle 30), and the refill of line 0 after its dirty eviction,
# holding the bit in a RAM way (cycle 39).
#
# Each of the last four is an assertion that the bit-level engine is
# expected to break, and the trace it finds is the witness. The engine finds
# the first failing cycle, so no shorter path exists in its configuration.

[tasks]
marks
evict
flush_free
refill_free
flush
refill

[options]
marks: mode cover
marks: depth 22
evict: mode cover
evict: depth 26
flush_free: mode bmc
flush_free: depth 33
flush_free: expect fail
refill_free: mode bmc
refill_free: depth 41
refill_free: expect fail
flush: mode bmc
flush: depth 40
flush: expect fail
refill: mode bmc
refill: depth 40
refill: expect fail
vcd_sim on

# The evict task runs on boolector. Run both ways on the shared machine, it
# took 163 s of CPU time against 276 s with yices, and both reached the same
# cover statements at steps 15, 18 and 24.
[engines]
marks: smtbmc yices
evict: smtbmc boolector
flush_free: abc bmc3
refill_free: abc bmc3
flush: abc bmc3
refill: abc bmc3

[script]
marks: read_slang -D SYNTHESIS sbg_pkg.sv sbg_fifo.sv sbg_bypass.sv fv_ram_sp.sv sbg_markbit_miss.sv sbg_markbit_wb.sv sbg_markbit_tags.sv sbg_markbit_data.sv sbg_markbit_flush.sv sbg_markbit.sv fv_markbit.sv --top fv_markbit
evict: read_slang -D SYNTHESIS -DKEEP_SYMBOLIC sbg_pkg.sv sbg_fifo.sv sbg_bypass.sv fv_ram_sp.sv sbg_markbit_miss.sv sbg_markbit_wb.sv sbg_markbit_tags.sv sbg_markbit_data.sv sbg_markbit_flush.sv sbg_markbit.sv fv_markbit.sv --top fv_markbit
flush_free: read_slang -D SYNTHESIS -DKEEP_SYMBOLIC -DREACH_FLUSH sbg_pkg.sv sbg_fifo.sv sbg_bypass.sv fv_ram_sp.sv sbg_markbit_miss.sv sbg_markbit_wb.sv sbg_markbit_tags.sv sbg_markbit_data.sv sbg_markbit_flush.sv sbg_markbit.sv fv_markbit.sv --top fv_markbit
refill_free: read_slang -D SYNTHESIS -DKEEP_SYMBOLIC -DFAST_MEMORY -DREACH_REFILL sbg_pkg.sv sbg_fifo.sv sbg_bypass.sv fv_ram_sp.sv sbg_markbit_miss.sv sbg_markbit_wb.sv sbg_markbit_tags.sv sbg_markbit_data.sv sbg_markbit_flush.sv sbg_markbit.sv fv_markbit.sv --top fv_markbit
flush: read_slang -D SYNTHESIS -DKEEP_SYMBOLIC -DSCRIPTED -DFAST_MEMORY -DREACH_FLUSH sbg_pkg.sv sbg_fifo.sv sbg_bypass.sv fv_ram_sp.sv sbg_markbit_miss.sv sbg_markbit_wb.sv sbg_markbit_tags.sv sbg_markbit_data.sv sbg_markbit_flush.sv sbg_markbit.sv fv_markbit.sv --top fv_markbit
refill: read_slang -D SYNTHESIS -DKEEP_SYMBOLIC -DSCRIPTED -DFAST_MEMORY -DREACH_REFILL sbg_pkg.sv sbg_fifo.sv sbg_bypass.sv fv_ram_sp.sv sbg_markbit_miss.sv sbg_markbit_wb.sv sbg_markbit_tags.sv sbg_markbit_data.sv sbg_markbit_flush.sv sbg_markbit.sv fv_markbit.sv --top fv_markbit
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
