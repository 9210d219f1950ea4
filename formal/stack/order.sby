# Two-slot mark stack, 16 entries, top buffers of 4, three spill blocks per
# slot, free split input. The two stacks never overlap, no spill write of a
# slot is raised while a fill of that slot is outstanding and no spill starts
# then, every fill block is reserved inside its own slot's stack, requests
# stay inside their slot's spill area, a written beat never meets a held half
# and a dropped beat is never written, and the fault address names the read
# of a faulted first beat. Unbounded proof by 4-induction with the harness
# invariants.

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D CHECK_ORDER sbg_pkg.sv fv_ram_sp.sv sbg_stack_top.sv sbg_stack.sv fv_stack.sv --top fv_stack
prep -top fv_stack
async2sync

[files]
rtl/sbg_pkg.sv
formal/stack/fv_ram_sp.sv
rtl/sbg_stack_top.sv
rtl/sbg_stack.sv
formal/stack/fv_stack.sv
