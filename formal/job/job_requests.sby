# Every job unit read lies in the job ring range and every write in the
# completion ring range, the completion record is offered only after the
# flush is reported done with the writes idle, or after the abort drain, and
# no abort is requested or raised once DONE is taken. Bounded at 36 cycles,
# enough for a doorbell write, the fetch, the five-cycle check, a job and its
# record.

[options]
mode bmc
depth 36

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DFORMAL sbg_pkg.sv sbg_job_add.sv sbg_job_check.sv sbg_job_regs.sv sbg_job_count.sv sbg_job.sv fv_job.sv --top fv_job
prep -top fv_job
async2sync

[files]
rtl/sbg_pkg.sv
rtl/sbg_job_add.sv
rtl/sbg_job_check.sv
rtl/sbg_job_regs.sv
rtl/sbg_job_count.sv
rtl/sbg_job.sv
formal/job/fv_job.sv
