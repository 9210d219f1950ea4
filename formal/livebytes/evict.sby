# Live-byte accumulator, two entries, four regions in one table beat.
# No eviction picks an entry that is pinned, has a read needed or
# outstanding or has its count write pending, no read is issued while a
# write-back is queued, and a write-back takes the count port only when it is
# free and only while no other write-back is queued. Unbounded proof.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D CHECK_EVICT sbg_pkg.sv sbg_fifo.sv sbg_rr_arb.sv sbg_skid.sv sbg_livebytes.sv fv_livebytes.sv --top fv_livebytes
prep -top fv_livebytes
async2sync
setundef -anyseq

[files]
rtl/sbg_pkg.sv
rtl/common/sbg_fifo.sv
rtl/common/sbg_rr_arb.sv
rtl/common/sbg_skid.sv
rtl/sbg_livebytes.sv
formal/livebytes/fv_livebytes.sv
