# ============================================================================
# lanes.sby : a slot's reads never wait on the other slot
# ============================================================================

# A read that has passed its range check, with room in the AR queue and no
# push in the cycle, stays in its slot's lane only while a write of its own
# slot to its line is tracked, so a write or response of the other slot never
# holds it. Three cycles into an abort the slot's lane is empty. The write
# environment answers B at any time or never.
# Bounded model check, depth 16 cycles from reset (four tags, two writes).
# SYNTHESIS leaves out the concurrent assertions of the RTL, which are
# checked in simulation.

[options]
mode bmc
depth 16

[engines]
abc bmc3

[script]
read_slang -DSYNTHESIS -DFV_LANES --top fv_mem sbg_pkg.sv sbg_fifo.sv sbg_rr_arb.sv sbg_ram_sp.sv sbg_ram_1r1w.sv sbg_flop_ram.sv fakeram7_256x256.sv fakeram_256x64.sv fakeregfile_64x64.sv sbg_mem_guard.sv sbg_mem_rd.sv sbg_mem_wr.sv sbg_mem.sv fv_mem.sv
prep -flatten -top fv_mem
memory_map
opt -full
opt_clean
async2sync
dffunmap

[files]
rtl/sbg_pkg.sv
rtl/common/sbg_fifo.sv
rtl/common/sbg_rr_arb.sv
rtl/common/sbg_ram_sp.sv
rtl/common/sbg_ram_1r1w.sv
rtl/common/sbg_flop_ram.sv
rtl/models/fakeram7_256x256.sv
rtl/models/fakeram_256x64.sv
rtl/models/fakeregfile_64x64.sv
rtl/sbg_mem_guard.sv
rtl/sbg_mem_rd.sv
rtl/sbg_mem_wr.sv
rtl/sbg_mem.sv
formal/mem/fv_mem.sv
