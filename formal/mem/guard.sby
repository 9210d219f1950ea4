# ============================================================================
# guard.sby : range check pipeline equals the direct compare
# ============================================================================

# The three-stage check equals base <= addr and addr + size <= limit of the
# range of the request's slot and class, for any ranges of both slots at full
# width. Unbounded proof by k-induction, depth 4.

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang --top fv_mem_guard sbg_pkg.sv sbg_mem_guard.sv fv_mem_guard.sv
prep -top fv_mem_guard
async2sync
dffunmap

[files]
rtl/sbg_pkg.sv
rtl/sbg_mem_guard.sv
formal/mem/fv_mem_guard.sv
