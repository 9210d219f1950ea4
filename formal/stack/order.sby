# Mark stack, 16 entries, high mark 8, low mark 12, three spill blocks.
# No spill starts and no spill write is raised while a fill is outstanding,
# occupancy stays within capacity, a drain is held back for capacity only by
# a full deque, no fill beat meets a held half, requests stay inside the spill
# area and a fill id is never reused while outstanding. Fill beats are free
# inputs under the delivery rules 1 and 2 as assumptions. The RAM keeps bit 0
# of each entry. Unbounded proof by 4-induction with the harness invariants.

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
