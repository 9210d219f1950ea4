# Two-slot mark stack, 16 entries, top buffers of 4, three spill blocks per
# slot. The slot that is not watched may abort at any time (held while its
# reads are out) and its reads may fault. Its beats come without room at any
# time. The watched slot's entry is still held exactly once until popped with
# its slot, and the watched slot is never stopped. Unbounded proof by
# 4-induction with the harness invariants.

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D CHECK_ISOLATION sbg_pkg.sv fv_ram_sp.sv sbg_stack_top.sv sbg_stack.sv fv_stack.sv --top fv_stack
prep -top fv_stack
async2sync

[files]
rtl/sbg_pkg.sv
formal/stack/fv_ram_sp.sv
rtl/sbg_stack_top.sv
rtl/sbg_stack.sv
formal/stack/fv_stack.sv
