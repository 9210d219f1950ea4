# Decoding of every reference against the reference decode in the harness,
# in order through the stages and the output queue, the admission bound and
# the work balance. Unbounded (k-induction, depth 8).

[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS sbg_pkg.sv sbg_fifo.sv sbg_filter.sv fv_filter.sv --top fv_filter
prep -top fv_filter
async2sync

[files]
rtl/sbg_pkg.sv
rtl/common/sbg_fifo.sv
rtl/sbg_filter.sv
formal/filter/fv_filter.sv
