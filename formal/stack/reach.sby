# Mark stack, 16 entries, high mark 8, low mark 12, three spill blocks.
# Cover run to depth 40 with the multiset harness: a spill block is written
# and a fill of it later completes, the last pair drains into the deque with
# and without a spill in progress, and the deque holds all 16 entries. The
# two proofs are therefore not met vacuously under the delivery assumptions.

[options]
mode cover
depth 40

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
