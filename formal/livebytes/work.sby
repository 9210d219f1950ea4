# Live-byte accumulator, two slots sharing two entries (share of one each),
# four regions in each slot's table beat, the other slot free to abort.
# The watched slot's work decrements equal its adds after its flush and
# never run ahead of them. Bounded proof, depth 17 cycles from reset.

[options]
mode bmc
depth 17

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS -D CHECK_WORK sbg_pkg.sv sbg_fifo.sv sbg_rr_arb.sv sbg_skid.sv sbg_livebytes.sv fv_livebytes.sv --top fv_livebytes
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
