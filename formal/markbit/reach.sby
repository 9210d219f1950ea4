# Reachability of a newly set mark of the symbolic granule within the
# proofs' depth. The first one is reported at cycle 19. The deeper covers (a
# second mark after a clear, a flush, a write-back and a refill of its line)
# are compiled with DEEP_COVERS.

[options]
mode cover
depth 20

[engines]
smtbmc yices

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
