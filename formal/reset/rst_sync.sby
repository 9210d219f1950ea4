# The reset synchronizer alone. clk_i and rst_ni are free inputs of the
# global clock, each level of clk_i lasts one or two steps, and rst_ni may
# change in any step, so a low of one step between two rising edges is
# included. In the step of a rising edge a flop clocked by clk_i takes the
# value its input had in the step before, while an asynchronous clear acts
# in its own step. Proved:
# edge_only:  rst_no changes only in the step of a rising edge.
# low:        after any step with rst_ni low, rst_no is low from the step of
#             the second rising edge after it until the step of the fourth,
#             so it is sampled low at the third and fourth edges.
# two_cycles: once rst_no falls, it is still low in the step of the next
#             rising edge, so every internal reset lasts two cycles at least.
# release:    rst_no rises only at the fourth edge of a release, with rst_ni
#             high from the first of the four edges, that step included,
#             until the third.
# port_en_low:     port_en_o is low in every step with rst_ni low, the
#                   first step included, so it falls in the step in which
#                   rst_ni falls and not at the next edge.
# port_en_edge:    port_en_o rises only in the step of a rising edge.
# port_en_release: port_en_o rises only in the step in which rst_no rises.
# port_en_reset:   port_en_o is low in every step with rst_no low.
# port_en:         port_en_o equals the second catch flop ANDed with
#                   rst_no in every step.
# The flops start unknown, and the start state alone can make rst_no fall
# or rise at any of the first three edges, so two_cycles and release judge
# an edge of rst_no only from the fourth rising edge on. A low at or after
# the third edge of a release does not stop the release at the fourth, and
# rst_no then falls again one cycle later at the earliest. The start state
# can also hold port_en_o high with rst_no low until the first rising edge,
# and apart from the catch flop and rst_no until the third. port_en_reset
# therefore holds from the step of the first rising edge, and
# port_en_release and port_en from the step of the third, or each from the
# first step with rst_ni low where that comes earlier. The catch flop
# reaches the harness through a wrapper read by read_slang, because the
# Verilog front end takes no hierarchical names. Unbounded proof by PDR.

[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS sbg_rst_sync.sv fv_rst_sync_tap.sv --top fv_rst_sync_tap
# the harness runs on the global clock, which read_slang does not take
read_verilog -formal -sv fv_rst_sync.sv
prep -top fv_rst_sync

[files]
rtl/common/sbg_rst_sync.sv
formal/reset/fv_rst_sync_tap.sv
formal/reset/fv_rst_sync.sv
