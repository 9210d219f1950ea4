# Proves sbg_scanner unchanged by mutant 25, since read_extra_q only ever loads zero.
# The macro models are the same on both sides and are kept as black boxes.
# The parser refuses the mutant's reset polarity, so the gate side rebuilds it
# with the flop clocked only by clk_i, because the asynchronous event could
# only load zero as well. The matched read_extra_q flops are compared on their
# next state, which leaves out the mutant's old value held during reset.
# Run from the repository root:
#   eqy -f -j 7 -d build/mutants_eqy/m25 dv/mutants/eqy/m25.eqy

[gold]
read_slang -D SYNTHESIS rtl/sbg_pkg.sv rtl/models/fakeram7_256x256.sv rtl/models/fakeram_256x64.sv rtl/models/fakeregfile_64x64.sv rtl/common/sbg_fifo.sv rtl/common/sbg_rr_arb.sv rtl/common/sbg_ram_sp.sv rtl/common/sbg_ram_1r1w.sv rtl/sbg_scanner_pkg.sv rtl/sbg_scanner_req.sv rtl/sbg_scanner_desc.sv rtl/sbg_scanner_lines.sv rtl/sbg_scanner_list.sv rtl/sbg_scanner_step.sv rtl/sbg_scanner.sv --top sbg_scanner
blackbox fakeram7_256x256 fakeram_256x64 fakeregfile_64x64
prep -top sbg_scanner
async2sync

[gate]
! sed -e '432s/ or negedge rst_ni//' -e '433s/(!rst_ni)/(rst_ni)/' rtl/sbg_scanner_lines.sv > build/mutants_eqy/m25_lines.sv
read_slang -D SYNTHESIS rtl/sbg_pkg.sv rtl/models/fakeram7_256x256.sv rtl/models/fakeram_256x64.sv rtl/models/fakeregfile_64x64.sv rtl/common/sbg_fifo.sv rtl/common/sbg_rr_arb.sv rtl/common/sbg_ram_sp.sv rtl/common/sbg_ram_1r1w.sv rtl/sbg_scanner_pkg.sv rtl/sbg_scanner_req.sv rtl/sbg_scanner_desc.sv build/mutants_eqy/m25_lines.sv rtl/sbg_scanner_list.sv rtl/sbg_scanner_step.sv rtl/sbg_scanner.sv --top sbg_scanner
blackbox fakeram7_256x256 fakeram_256x64 fakeregfile_64x64
prep -top sbg_scanner
async2sync

[strategy sat]
use sat
depth 10
