# Two slots: every ingest read lies in its own slot's root array, SATB ring
# or SATB window, widened to the read size, and is made only after its
# slot's go and never while the slot aborts. References leave only after
# their slot's go, a faulted beat gives its read's address in the next
# cycle, and a SATB fault names a slot that has gone. Any line or entry
# contents, faulted beats, any response order, and loads, goes, aborts and
# SATB_PROD moves of each slot at any time. No entry is read once a
# slot's ring has drained, until its next load, the drain needs the ring
# closed, SATB_CONS equal to SATB_PROD and no entry read open, and a slot
# is never idle with an entry read open or behind. Bounded proof, depth 16
# cycles from reset. The cover task shows a SATB buffer line of slot 1
# requested at step 11.

[tasks]
prove
cover

[options]
prove: mode bmc
cover: mode cover
depth 16

[engines]
prove: abc bmc3
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL sbg_pkg.sv sbg_fifo.sv sbg_flop_ram.sv sbg_ingest_stream.sv sbg_ingest.sv fv_ingest.sv --top fv_ingest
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
