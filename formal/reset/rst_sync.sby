# The reset synchronizer alone. clk_i and rst_ni are free inputs of the
# global clock, each level of clk_i lasts one or two steps, and rst_ni may
# change in any step, so a low of one step between two rising edges is
# included. In the step of a rising edge a flop clocked by clk_i takes the
# value its input had in the step before, while an asynchronous clear acts
# in its own step. rst_no changes only in the step of a rising edge. After
# any step with rst_ni low, rst_no is low from the second rising edge after
# that step until the third. rst_no rises only at the third edge of a
# release, with rst_ni high from the first of the three edges, that step
# included, until the second, and no low step in between. The flops start
# unknown, so a release is judged only once two edges have passed. A low at
# or after the second edge does not stop the release at the third, and
# rst_no then falls again one cycle later. Unbounded proof by PDR.

[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS sbg_rst_sync.sv --top sbg_rst_sync
# the harness runs on the global clock, which read_slang does not take
read_verilog -formal -sv fv_rst_sync.sv
prep -top fv_rst_sync

[files]
rtl/common/sbg_rst_sync.sv
formal/reset/fv_rst_sync.sv
