# Proves sbg_livebytes unchanged by mutant 30, the reset value of held_q
# changed from zero to all ones. An entry's held counter is loaded with zero
# by its allocation, and this proof shows that it is never read before
# that. The counter is read only by the room check of an
# allocation hit and by an update in stage 1, so its reset value cannot reach
# any output. Read responses come only for an entry of their slot with its
# read outstanding, or for a slot that is clearing, as at the unit's ports. An equivalence check with free inputs
# cannot show this, because a stray response exposes the reset value.
# Two slots sharing two entries, unbounded proof.
# Run from the repository root:
#   sby -f -d build/mutants_eqy/m30 dv/mutants/eqy/m30.sby

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS sbg_pkg.sv sbg_fifo.sv sbg_rr_arb.sv sbg_skid.sv sbg_livebytes.sv m30_held.sv --top m30_held
prep -top m30_held
async2sync
setundef -anyseq

[files]
rtl/sbg_pkg.sv
rtl/common/sbg_fifo.sv
rtl/common/sbg_rr_arb.sv
rtl/common/sbg_skid.sv
rtl/sbg_livebytes.sv
dv/mutants/eqy/m30_held.sv
