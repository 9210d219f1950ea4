# ============================================================================
# responses.sby : responses match open requests
# ============================================================================

# A response to a client, slot and id is delivered only while a request of
# that client, slot and id is open, to one client at a time, beat 0 then beat
# 1 on consecutive cycles with the same fault flags, with the data and slot of
# that request. A line that is not faulted and not of an aborting slot starts
# only after a cycle in which its class had room, and never overflows a client
# that keeps one or two lines, chosen at reset, and raises room by the room
# rule. A slot's abort ends only while its reads are idle.
# Bounded model check, depth 14 cycles from reset (four tags, two writes).
# SYNTHESIS leaves out the concurrent assertions of the RTL, which are
# checked in simulation.

[options]
mode bmc
depth 14

[engines]
abc bmc3

[script]
read_slang -DSYNTHESIS -DFV_RESPONSES --top fv_mem sbg_pkg.sv sbg_fifo.sv sbg_rr_arb.sv sbg_ram_sp.sv sbg_ram_1r1w.sv sbg_flop_ram.sv fakeram7_256x256.sv fakeram_256x64.sv fakeregfile_64x64.sv sbg_mem_guard.sv sbg_mem_rd.sv sbg_mem_wr.sv sbg_mem.sv fv_mem.sv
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
