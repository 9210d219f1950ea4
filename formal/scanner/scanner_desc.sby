# A hit in the descriptor cache returns the words of the looking slot's own
# descriptor, whichever index rule the entry was written under and however
# often the rule changes, and no entry of a slot hits after that slot's load
# until it is filled again. One descriptor of one slot is watched, and every
# fill of it returns the same words, word 0 in the form the cache keeps it
# (the code checked, the reference type and referent granule in its place).
# Loads, the split level, lookups, fill starts, cancels and fill data are
# free, and fills arrive only on ids in use, in the 64-entry cache with four
# fill ids that the scanner uses.
#
# bmc (the default task): bounded (BMC, depth 9 cycles from reset).
#
# cover: a hit on an entry written under the other index rule.

[tasks]
bmc: default
cover

[options]
bmc: mode bmc
bmc: depth 9
cover: mode cover
cover: depth 9

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
bmc: read_slang -DSYNTHESIS sbg_pkg.sv sbg_ram_1r1w.sv fakeregfile_64x64.sv sbg_scanner_pkg.sv sbg_scanner_desc.sv fv_scanner_desc.sv --top fv_scanner_desc
cover: read_slang -DSYNTHESIS -DFV_COVER sbg_pkg.sv sbg_ram_1r1w.sv fakeregfile_64x64.sv sbg_scanner_pkg.sv sbg_scanner_desc.sv fv_scanner_desc.sv --top fv_scanner_desc
prep -top fv_scanner_desc
async2sync
flatten
bmc: memory_map
bmc: opt -full
bmc: techmap
bmc: opt -fast
opt_clean

[files]
rtl/sbg_pkg.sv
rtl/common/sbg_ram_1r1w.sv
rtl/models/fakeregfile_64x64.sv
rtl/sbg_scanner_pkg.sv
rtl/sbg_scanner_desc.sv
formal/scanner/fv_scanner_desc.sv
