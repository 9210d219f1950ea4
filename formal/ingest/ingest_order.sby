# Two slots, roots alone, lines tagged with their addresses: each slot's
# root references leave in order, each exactly once and with their slot,
# never before the slot's go, and a slot's idle is never raised before its
# last one. Up to 4 roots a slot in either mode, loads, goes and aborts of
# each slot at any time, any response order and any filter backpressure.
# Bounded proof, depth 21 cycles from reset. The cover task shows both
# slots idle after all their roots, one with 4, at step 20.

[tasks]
prove
cover

[options]
prove: mode bmc
cover: mode cover
depth 21

[engines]
prove: abc bmc3
cover: smtbmc yices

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
