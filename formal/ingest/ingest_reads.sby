# Every ingest read lies in the root array, the SATB ring or the SATB window,
# widened to the read size, with any line or entry contents, any response
# order, and loads, aborts and SATB_PROD moves at any time. Bounded at 16
# cycles, five past step 11, where the first SATB buffer line can be
# requested.

[options]
mode bmc
depth 16

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL sbg_pkg.sv sbg_fifo.sv sbg_flop_ram.sv sbg_ingest_stream.sv sbg_ingest.sv fv_ingest.sv --top fv_ingest
prep -top fv_ingest
async2sync

[files]
rtl/sbg_pkg.sv
rtl/common/sbg_fifo.sv
rtl/common/sbg_flop_ram.sv
rtl/sbg_ingest_stream.sv
rtl/sbg_ingest.sv
formal/ingest/fv_ingest.sv
