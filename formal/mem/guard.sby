# ============================================================================
# guard.sby : range check pipeline equals the direct compare
# ============================================================================

# The three-stage check equals base <= addr and addr + size <= limit of the
# range of the request's slot and class, for any ranges of both slots at full
# width, with every class admitted and with the classes of the read and the
# write path. Unbounded proof by k-induction, depth 4, for each task.

[tasks]
all
reads
writes

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
all: read_slang --top fv_mem_guard sbg_pkg.sv sbg_mem_guard.sv fv_mem_guard.sv
reads: read_slang --top fv_mem_guard -G ClassMask=10'h1BF sbg_pkg.sv sbg_mem_guard.sv fv_mem_guard.sv
writes: read_slang --top fv_mem_guard -G ClassMask=10'h24E sbg_pkg.sv sbg_mem_guard.sv fv_mem_guard.sv
prep -top fv_mem_guard
async2sync
dffunmap

[files]
rtl/sbg_pkg.sv
rtl/sbg_mem_guard.sv
formal/mem/fv_mem_guard.sv
