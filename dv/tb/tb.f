dv/tb/sbg_tb_pkg.sv
dv/tb/sbg_axil_master.sv
dv/tb/sbg_axi_mem.sv
dv/tb/sbg_host.sv
dv/tb/sbg_cover_inst.sv
dv/tb/sbg_cover_ring.sv
dv/tb/sbg_cover_slots.sv
dv/tb/sbg_cover_disc.sv
dv/tb/sbg_perf_inst.sv
dv/tb/tb_top.sv
