# Mark stack, 16 entries, high mark 8, low mark 12, three spill blocks.
# A freely chosen watched entry is held in exactly one place from its push to
# its pop, so spill and fill keep the multiset of entries. The properties of
# order.sby are checked alongside. Bounded proof, depth 30 cycles from reset.

[options]
mode bmc
depth 30

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS -D CHECK_MULTISET -D CHECK_ORDER sbg_pkg.sv sbg_fifo.sv sbg_ram_sp.sv sbg_stack_top.sv sbg_stack.sv fv_stack.sv --top fv_stack
prep -top fv_stack
async2sync

[files]
rtl/sbg_pkg.sv
rtl/common/sbg_fifo.sv
rtl/common/sbg_ram_sp.sv
rtl/sbg_stack_top.sv
rtl/sbg_stack.sv
formal/stack/fv_stack.sv
