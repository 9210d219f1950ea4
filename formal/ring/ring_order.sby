# One two-channel ring port between an abstract upstream sender that obeys
# the credits of each channel and an abstract downstream receiver with a
# buffer of the same depth per channel (3 entries, 2-entry REF queue per
# slot). Upstream sends REFs for this port, REFs passing through and DONE on
# either channel, each numbered per channel and stream. The port adds its
# own REFs and control messages of both slots, with free backpressure.
# order: every stream of every channel arrives in order and once only, the
#        sender never sends without a credit of the message's channel,
#        credits never exceed the depth, and after injection stops
#        everything arrives and all credits are back within 24 cycles.
#        Injection stops within 8 cycles of reset. Bounded: depth 33.
# abort: upstream may also send one ABORT per slot, and the port one of its
#        own per slot. The job stand-in of each slot registers the entry
#        report once (the detector) and once more (the job unit). The slot's
#        job is aborting by the third cycle after its ABORT arrives, the
#        ABORT reaches the slot's detector within 6 cycles of its arrival
#        whatever the mark-bit unit and the other channel take, and nothing
#        of the slot is delivered during its abort. Bounded: depth 24.
# reset: two ports drive each other, with free resets after the first
#        cycle (one-cycle resets included) and TOKENs of both slots from
#        each. The link flops reset at the edge that samples the reset, so
#        every link output of a port is low in each cycle after a cycle of
#        reset, while after a cycle out of reset sender-up is high and
#        link-up follows both senders' up of that cycle, also in the first
#        cycle of a reset. A message leaves only from a send decided out of
#        reset. Two cycles after a cycle of reset the next port's link-up is
#        low and the previous port's credits are cleared, and 12 cycles
#        after the last reset and the end of traffic both links are up with
#        full credits in every channel. Bounded: depth 30.
# The order and abort tasks check the credit rule of every message sent,
# counted in its own channel: one for ABORT, two for a passing REF, three
# for every other message.

[tasks]
order
abort
reset

[options]
mode bmc
order: depth 33
abort: depth 24
reset: depth 30

[engines]
abc bmc3

[script]
order: read_slang -D SYNTHESIS sbg_pkg.sv sbg_fifo.sv sbg_ring_ingress.sv sbg_ring.sv fv_ring.sv --top fv_ring
abort: read_slang -D SYNTHESIS -D CHECK_ABORT sbg_pkg.sv sbg_fifo.sv sbg_ring_ingress.sv sbg_ring.sv fv_ring.sv --top fv_ring
reset: read_slang -D SYNTHESIS sbg_pkg.sv sbg_fifo.sv sbg_ring_ingress.sv sbg_ring.sv fv_ring_reset.sv --top fv_ring_reset
order: prep -top fv_ring
abort: prep -top fv_ring
reset: prep -top fv_ring_reset
memory_map
opt -fast
async2sync

[files]
rtl/sbg_pkg.sv
rtl/common/sbg_fifo.sv
rtl/sbg_ring_ingress.sv
rtl/sbg_ring.sv
formal/ring/fv_ring.sv
formal/ring/fv_ring_reset.sv
