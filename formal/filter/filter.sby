# Decoding of every reference against the reference decode in the harness
# with the context of its own slot, in order through the stages and the
# output queue, the admission bound and the work balance per slot. Free loads
# and aborts of either slot: a killed slot's references leave without output
# or work event, and the other slot's references are untouched. Tagged
# referents: listed exactly while the list has room, each index below the
# room, given once and taken in order from 0 after a load, entries and
# overflows counted per slot and list. Unbounded (k-induction, depth 8).

[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS sbg_pkg.sv sbg_filter_list.sv sbg_filter.sv fv_filter.sv --top fv_filter
prep -top fv_filter
async2sync

[files]
rtl/sbg_pkg.sv
rtl/sbg_filter_list.sv
rtl/sbg_filter.sv
formal/filter/fv_filter.sv
