# Decoding of every reference against the reference decode in the harness
# with the context of its own slot, in order through the stages and the
# output queue, the admission bound and the work balance per slot. Free aborts
# of either slot: an aborting slot's references leave without output or work
# event, and the other slot's references are untouched. Unbounded
# (k-induction, depth 8).

[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS sbg_pkg.sv sbg_filter.sv fv_filter.sv --top fv_filter
prep -top fv_filter
async2sync

[files]
rtl/sbg_pkg.sv
rtl/sbg_filter.sv
formal/filter/fv_filter.sv
