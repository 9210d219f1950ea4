# One ring port between an abstract upstream sender that obeys credits and
# an abstract downstream receiver with a buffer of the same depth (3 slots,
# 2-entry REF queue). Upstream sends REFs for this port, REFs passing
# through and DONE, each numbered per stream. The port adds its own REFs and
# control messages, with free backpressure everywhere.
# order: every stream arrives in order and once only, the sender never sends
#        without a credit, credits never exceed the depth, and after
#        injection stops everything arrives and all credits are back within
#        20 cycles. Injection stops within 8 cycles of reset. Bounded: depth 33.
# abort: upstream may also send one ABORT for the job, and the port one of its
#        own. The job stand-in registers the entry report once (the
#        detector) and once more (the job unit). The job is aborting by the
#        third cycle after the ABORT arrives, the ABORT reaches the detector
#        within 6 cycles of its arrival whatever the mark-bit unit takes, and
#        nothing is delivered during the abort. Bounded: depth 24.
# Both tasks check the credit rule of every message sent: one for ABORT, two
# for a passing REF, three for every other message.

[tasks]
order
abort

[options]
mode bmc
order: depth 33
abort: depth 24

[engines]
abc bmc3

[script]
order: read_slang -D SYNTHESIS sbg_pkg.sv sbg_fifo.sv sbg_ring_ingress.sv sbg_ring.sv fv_ring.sv --top fv_ring
abort: read_slang -D SYNTHESIS -D CHECK_ABORT sbg_pkg.sv sbg_fifo.sv sbg_ring_ingress.sv sbg_ring.sv fv_ring.sv --top fv_ring
prep -top fv_ring
memory_map
opt -fast
async2sync

[files]
rtl/sbg_pkg.sv
rtl/common/sbg_fifo.sv
rtl/sbg_ring_ingress.sv
rtl/sbg_ring.sv
formal/ring/fv_ring.sv
