rtl/sbg_mem_guard.sv
rtl/sbg_mem_rd.sv
rtl/sbg_mem_wr.sv
rtl/sbg_mem.sv
