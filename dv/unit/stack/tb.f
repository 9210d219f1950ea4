rtl/sbg_pkg.sv
rtl/common/sbg_ram_sp.sv
rtl/models/fakeram_256x64.sv
rtl/models/fakeram7_256x256.sv
rtl/sbg_stack_top.sv
rtl/sbg_stack.sv
dv/unit/stack/tb_stack.sv
