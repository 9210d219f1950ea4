# Reachability within the proofs' depths, so neither proof is vacuous.
#
# marks: a newly set mark of the symbolic granule, in the configuration of
# no_double_mark. The first one is reported at cycle 19.
#
# evict: in the configuration of no_lost_mark, the host's bit held in a RAM
# way and in the stage 4 write, and a dirty eviction of line 0 written to
# memory with the set bit. The refill of line 0 after its eviction and the
# flush of a dirty line 0 are compiled with DEEP_COVERS. With memory and the
# stack always ready they take 31 and 29 cycles.

[tasks]
marks
evict

[options]
mode cover
marks: depth 20
evict: depth 24

[engines]
smtbmc yices

[script]
marks: read_slang -D SYNTHESIS sbg_pkg.sv sbg_fifo.sv sbg_bypass.sv fv_ram_sp.sv sbg_markbit_miss.sv sbg_markbit_wb.sv sbg_markbit_tags.sv sbg_markbit_data.sv sbg_markbit_flush.sv sbg_markbit.sv fv_markbit.sv --top fv_markbit
evict: read_slang -D SYNTHESIS -DKEEP_SYMBOLIC sbg_pkg.sv sbg_fifo.sv sbg_bypass.sv fv_ram_sp.sv sbg_markbit_miss.sv sbg_markbit_wb.sv sbg_markbit_tags.sv sbg_markbit_data.sv sbg_markbit_flush.sv sbg_markbit.sv fv_markbit.sv --top fv_markbit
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
