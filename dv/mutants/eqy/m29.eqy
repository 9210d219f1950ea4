# Proves sbg_livebytes unchanged by mutant 29, since read_onehot is only compared with zero.
# The gate side applies the mutant to a copy of the unit. The changed vector
# itself differs, so it is left unmatched and only its users are compared.
# Run from the repository root:
#   eqy -f -j 4 -d build/mutants_eqy/m29 dv/mutants/eqy/m29.eqy

[gold]
read_slang -D SYNTHESIS rtl/sbg_pkg.sv rtl/common/sbg_fifo.sv rtl/common/sbg_rr_arb.sv rtl/common/sbg_skid.sv rtl/sbg_livebytes.sv --top sbg_livebytes
prep -top sbg_livebytes
async2sync

[gate]
! sed -e "566s/read_onehot    = '0;/read_onehot    = '1;/" rtl/sbg_livebytes.sv > build/mutants_eqy/m29_livebytes.sv
read_slang -D SYNTHESIS rtl/sbg_pkg.sv rtl/common/sbg_fifo.sv rtl/common/sbg_rr_arb.sv rtl/common/sbg_skid.sv build/mutants_eqy/m29_livebytes.sv --top sbg_livebytes
prep -top sbg_livebytes
async2sync

[strategy sat]
use sat
depth 10

[match sbg_livebytes]
gold-nomatch read_onehot
gate-nomatch read_onehot
