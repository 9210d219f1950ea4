# With the roots alone and lines tagged with their addresses, the root
# references leave in order, each exactly once, and idle is never raised
# before the last one. Bounded at 24 cycles with up to 6 roots (two lines) in
# either mode, any response order and any filter backpressure; a job of 6
# roots can reach idle at step 20.

[options]
mode bmc
depth 24

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DFORMAL -DORDER sbg_pkg.sv sbg_fifo.sv sbg_ram_1r1w.sv sbg_ingest_stream.sv sbg_ingest.sv fv_ingest.sv --top fv_ingest
prep -top fv_ingest
async2sync

[files]
rtl/sbg_pkg.sv
rtl/common/sbg_fifo.sv
rtl/common/sbg_ram_1r1w.sv
rtl/sbg_ingest_stream.sv
rtl/sbg_ingest.sv
formal/ingest/fv_ingest.sv
