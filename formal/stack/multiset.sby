# Mark stack, 16 entries, high mark 8, low mark 12, three spill blocks.
# A freely chosen watched entry is held in exactly one place from its push to
# its pop, so spill and fill keep the multiset of entries. Unbounded proof by
# 4-induction, helped by invariants on the pointers, counts, spill progress,
# fills in flight and the fill halves held for the RAM, proven with it. Fill
# beats are free inputs under the delivery rules 1 and 2 as assumptions. The
# RAM keeps bit 0 of each entry, the only bit the harness marks.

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
