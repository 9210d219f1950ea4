# Live-byte accumulator, two slots sharing two entries (share of one each),
# four regions in each slot's table beat, the other slot free to abort.
# Shows that the bound of the table and work proofs reaches a flush of the
# watched slot that has taken the watched add and written it back (step 14).
# Cover, depth 16 cycles from reset.

[options]
mode cover
depth 16

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D CHECK_REACH sbg_pkg.sv sbg_fifo.sv sbg_rr_arb.sv sbg_skid.sv sbg_livebytes.sv fv_livebytes.sv --top fv_livebytes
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
