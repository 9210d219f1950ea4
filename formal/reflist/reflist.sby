# Reference list writer, both slots, a symbolic watched entry (slot, list,
# index), free list start points, flushes, aborts, holders and write
# backpressure.
# datapath: the holder address and the beat address of every entry in S2
#           equal the area layout for that entry, with free bases and list
#           sizes. Unbounded, by induction at depth 5.
# once:     the watched entry is written only after it is taken, with its
#           holder's address and full strobes on its word, at most once,
#           and before its slot's flush done.
# area:     every beat write is a beat of one of its slot's lists that lies
#           in the list, the header block is at the area base, and no write
#           of an aborted slot is offered.
# header:   the header block is written only at the flush of a discovering
#           slot that did not abort, with the counts and the tag.
# cover:    the watched entry in a full and in a partial beat, both
#           headers, a done slot beside an aborted one, and an abort while
#           the watched entry's full beat waits.
# once, area and header are bounded proofs with lists below 16 blocks and
# fixed bases (FIXED_BASES in the harness): depth 12 cycles from reset for
# once, 14 for area and 24 for header. Cover, depth 12. once and area assume the
# datapath property (ASSUME_DATAPATH), which the datapath task proves for
# free bases and sizes from any state.

[tasks]
datapath
once
area
header
cover

[options]
datapath: mode prove
datapath: depth 5
once: mode bmc
once: depth 12
area: mode bmc
area: depth 14
header: mode bmc
header: depth 24
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
datapath: read_slang -D SYNTHESIS -D CHECK_DATAPATH sbg_pkg.sv sbg_rr_arb.sv sbg_reflist.sv fv_reflist.sv --top fv_reflist
once: read_slang -D SYNTHESIS -D SMALL_LISTS -D FIXED_BASES -D ASSUME_DATAPATH -D CHECK_ONCE sbg_pkg.sv sbg_rr_arb.sv sbg_reflist.sv fv_reflist.sv --top fv_reflist
area: read_slang -D SYNTHESIS -D SMALL_LISTS -D FIXED_BASES -D ASSUME_DATAPATH -D CHECK_AREA sbg_pkg.sv sbg_rr_arb.sv sbg_reflist.sv fv_reflist.sv --top fv_reflist
header: read_slang -D SYNTHESIS -D SMALL_LISTS -D FIXED_BASES -D CHECK_HEADER sbg_pkg.sv sbg_rr_arb.sv sbg_reflist.sv fv_reflist.sv --top fv_reflist
cover: read_slang -D SYNTHESIS -D SMALL_LISTS -D FIXED_BASES -D CHECK_COVER sbg_pkg.sv sbg_rr_arb.sv sbg_reflist.sv fv_reflist.sv --top fv_reflist
prep -top fv_reflist
async2sync
setundef -anyseq

[files]
rtl/sbg_pkg.sv
rtl/common/sbg_rr_arb.sv
rtl/sbg_reflist.sv
formal/reflist/fv_reflist.sv
