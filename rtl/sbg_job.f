rtl/sbg_job_add.sv
rtl/sbg_job_check.sv
rtl/sbg_job_window.sv
rtl/sbg_job_page.sv
rtl/sbg_job_regs.sv
rtl/sbg_job_count.sv
rtl/sbg_job_slot.sv
rtl/sbg_job.sv
