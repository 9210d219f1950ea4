rtl/sbg_stack_top.sv
rtl/sbg_stack.sv
