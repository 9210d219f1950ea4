# The descriptor check accepts exactly the rule list, and the range ends it
# gives match full-width sums. Bounded at 16 cycles, which covers the
# ten-cycle check started in any of the first cycles after reset; the check
# holds no state from one descriptor to the next.

[options]
mode bmc
depth 16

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
