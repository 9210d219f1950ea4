# Live-byte accumulator, two slots sharing two entries (share of one each),
# four regions in each slot's table beat, the other slot free to abort.
# No eviction picks an entry that is pinned, has a read needed or
# outstanding or has its count write pending. While split, a slot at its
# share replaces its own entry and one below it takes a free entry or one of
# a slot above its share. A flush takes only an idle entry of a flushing
# slot. No read is issued while a write-back is queued, a write-back takes
# the count port only when it is free and only while no other write-back is
# queued, a write-back keeps its slot's idle flag low until the memory unit
# takes it, and an aborted slot keeps no entry and sends no request.
# Unbounded proof.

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
