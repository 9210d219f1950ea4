# Every ingest read lies in the root array, the SATB ring or the SATB window,
# widened to the read size, with any line or entry contents, any response
# order, and loads, aborts and SATB_PROD moves at any time. Bounded at 20
# cycles; the first SATB buffer line can be requested at step 15.

[options]
mode bmc
depth 20

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL sbg_pkg.sv sbg_fifo.sv sbg_ram_1r1w.sv sbg_ingest_stream.sv sbg_ingest.sv fv_ingest.sv --top fv_ingest
prep -top fv_ingest
async2sync

[files]
rtl/sbg_pkg.sv
rtl/common/sbg_fifo.sv
rtl/common/sbg_ram_1r1w.sv
rtl/sbg_ingest_stream.sv
rtl/sbg_ingest.sv
formal/ingest/fv_ingest.sv
