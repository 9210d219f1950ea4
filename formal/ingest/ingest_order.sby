# With the roots alone and lines tagged with their addresses, the root
# references leave in order, each exactly once, and idle is never raised
# before the last one. Bounded at 19 cycles with up to 6 roots (two lines) in
# either mode, any response order and any filter backpressure. A job of 6
# roots can reach idle at step 17.

[options]
mode bmc
depth 19

[engines]
abc bmc3

[script]
read_slang -DSYNTHESIS -DFORMAL -DORDER sbg_pkg.sv sbg_fifo.sv sbg_flop_ram.sv sbg_ingest_stream.sv sbg_ingest.sv fv_ingest.sv --top fv_ingest
prep -top fv_ingest
memory_map
opt -fast
async2sync

[files]
rtl/sbg_pkg.sv
rtl/common/sbg_fifo.sv
rtl/common/sbg_flop_ram.sv
rtl/sbg_ingest_stream.sv
rtl/sbg_ingest.sv
formal/ingest/fv_ingest.sv
