# Two-slot mark stack, 16 entries, top buffers of 4, three spill blocks per
# slot. Cover run to depth 60: a fill of one slot lands and the other slot
# spills a block in one run, for each pair of slots, the two stacks meet,
# and a fill is outstanding while the split input changes.
# The proofs are therefore not met vacuously under the delivery assumptions.

[options]
mode cover
depth 60

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D CHECK_REACH sbg_pkg.sv fv_ram_sp.sv sbg_stack_top.sv sbg_stack.sv fv_stack.sv --top fv_stack
prep -top fv_stack
async2sync

[files]
rtl/sbg_pkg.sv
formal/stack/fv_ram_sp.sv
rtl/sbg_stack_top.sv
rtl/sbg_stack.sv
formal/stack/fv_stack.sv
