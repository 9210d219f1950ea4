# The descriptor check accepts exactly the rule list, and the range ends it
# gives match full-width sums. Bounded at 10 cycles, which covers the
# five-cycle check started in any of the first five cycles after reset. The
# check keeps no state from one descriptor to the next, because its sums
# follow the descriptor and settle within three cycles of the start.

[options]
mode bmc
depth 10

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DFORMAL sbg_pkg.sv sbg_job_add.sv sbg_job_check.sv fv_job_check.sv --top fv_job_check
prep -top fv_job_check
async2sync

[files]
rtl/sbg_pkg.sv
rtl/sbg_job_add.sv
rtl/sbg_job_check.sv
formal/job/fv_job_check.sv
