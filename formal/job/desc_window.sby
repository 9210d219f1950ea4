# The window check of the rings before a fetch passes each ring exactly when
# it lies inside the slot's window, and the window check at load passes
# exactly when every range of a descriptor that passed the descriptor check
# lies inside the window (full-width sums from the descriptor itself and the
# discovery registers, an empty root array, an empty SATB buffer window and
# the discovery area of a job that does not discover passing). Each phase
# ends within a fixed number of cycles. Bounded at 24 cycles, which covers a
# five-cycle check and the thirteen-cycle window check of the job started in
# any of the first five cycles after reset.

[options]
mode bmc
depth 24

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL sbg_pkg.sv sbg_job_add.sv sbg_job_check.sv sbg_job_window.sv fv_job_window.sv --top fv_job_window
prep -top fv_job_window
async2sync

[files]
rtl/sbg_pkg.sv
rtl/sbg_job_add.sv
rtl/sbg_job_check.sv
rtl/sbg_job_window.sv
formal/job/fv_job_window.sv
