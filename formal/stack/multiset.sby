# Two-slot mark stack, 16 entries, top buffers of 4, high mark 12, split
# mark 8, low mark 12, three spill blocks per slot, free split input.
# A freely chosen watched entry of a freely chosen slot is held exactly once,
# only in places of its own slot (top buffer, pop register, refill landing,
# RAM words inside its own stack, spill pair and written pairs, spill area,
# fills in flight and their held halves), until it is popped with its slot.
# So spill and fill keep the multiset of each slot and no entry crosses into
# the other slot. Unbounded proof by 4-induction, helped by invariants on the
# top buffers, counts, spill progress, address pipeline, fill table, fill
# blocks and regions, and the held halves, proven with it. Fill beats are
# free inputs under the delivery rules 1 and 2 as assumptions. The RAM keeps
# bit 0 of each entry, the only bit the harness marks.

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D CHECK_MULTISET sbg_pkg.sv fv_ram_sp.sv sbg_stack_top.sv sbg_stack.sv fv_stack.sv --top fv_stack
prep -top fv_stack
async2sync

[files]
rtl/sbg_pkg.sv
formal/stack/fv_ram_sp.sv
rtl/sbg_stack_top.sv
rtl/sbg_stack.sv
formal/stack/fv_stack.sv
