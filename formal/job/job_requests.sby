# Every job unit read lies in its slot's job ring and window, every write in
# its slot's completion ring and window, the completion record of a slot is
# offered only after that slot's flush (bitmap lines, live bytes and lists)
# is reported done with its writes idle, or after its abort drain, no
# abort is requested or raised once DONE is taken, and STATUS shows no abort
# from a job's completion to the next load. The management side is
# assumed to move a window only while both slots are idle. Bounded at 20
# cycles, which CI finishes within its limit: enough for a window write, a
# ring base write and a doorbell, the window check of the rings (a fetch
# after a failed check is caught at cycle 13) and a rejection. A job's load
# comes at about cycle 38, past this depth, so the ranges checked at load are
# proved by desc_window.sby, and the STATUS property meets no aborted job here
# (tb_job checks STATUS after every kind of abort).

[options]
mode bmc
depth 20

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL sbg_pkg.sv sbg_job_add.sv sbg_job_check.sv sbg_job_window.sv sbg_job_page.sv sbg_job_regs.sv sbg_job_count.sv sbg_job_slot.sv sbg_job.sv fv_job.sv --top fv_job
prep -top fv_job
async2sync

[files]
rtl/sbg_pkg.sv
rtl/sbg_job_add.sv
rtl/sbg_job_check.sv
rtl/sbg_job_window.sv
rtl/sbg_job_page.sv
rtl/sbg_job_regs.sv
rtl/sbg_job_count.sv
rtl/sbg_job_slot.sv
rtl/sbg_job.sv
formal/job/fv_job.sv
