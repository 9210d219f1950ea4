# Mark stack, 16 entries, high mark 8, low mark 12, three spill blocks.
# No spill starts and no spill write is raised while a fill is outstanding,
# occupancy stays within capacity, requests stay inside the spill area and a
# fill id is never reused while outstanding. Bounded proof, depth 50 cycles
# from reset.

[options]
mode bmc
depth 50

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D CHECK_ORDER sbg_pkg.sv sbg_fifo.sv sbg_ram_sp.sv sbg_stack_top.sv sbg_stack.sv fv_stack.sv --top fv_stack
prep -top fv_stack
async2sync

[files]
rtl/sbg_pkg.sv
rtl/common/sbg_fifo.sv
rtl/common/sbg_ram_sp.sv
rtl/sbg_stack_top.sv
rtl/sbg_stack.sv
formal/stack/fv_stack.sv
