# Live-byte accumulator, two slots sharing two entries (share of one each),
# four regions in each slot's table beat, the other slot free to abort.
# No add is lost per slot: after the watched slot's flush the word of its
# checked region equals its start value plus the watched add, saturated at
# 0xFFFFFFFF, and every read and write goes to its own slot's table.
# Bounded proof, depth 16 cycles from reset.

[options]
mode bmc
depth 16

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS -D CHECK_TABLE sbg_pkg.sv sbg_fifo.sv sbg_rr_arb.sv sbg_skid.sv sbg_livebytes.sv fv_livebytes.sv --top fv_livebytes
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
