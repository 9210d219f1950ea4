# One ring port between an abstract upstream sender that obeys credits and
# an abstract downstream receiver with a buffer of the same depth (3 slots,
# 2-entry REF queue). Upstream sends REFs for this port, REFs passing
# through and control messages, each numbered per stream. The port adds
# its own REFs and control messages, with free backpressure everywhere.
# Checks: every stream arrives in order and once only, the sender never
# sends without a credit, credits never exceed the depth, and after
# injection stops everything arrives and all credits are back within 12
# cycles. Injection stops within 8 cycles of reset. Bounded: depth 30.

[options]
mode bmc
depth 30

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS sbg_pkg.sv sbg_fifo.sv sbg_ring_ingress.sv sbg_ring.sv fv_ring.sv --top fv_ring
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
