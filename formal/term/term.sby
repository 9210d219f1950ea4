# Two nodes, each with the detectors of both slots, joined per slot by
# one-entry control links that may stall. Each slot runs its own job with
# abstract work per node: one root, items that retire or create a local
# child or a REF to the other node (two creations per slot), a REF queue and
# REFs in flight, with the work events fed to that slot's counters. The
# slots share only the nodes' link-up levels, and a link going down aborts
# both slots' jobs.
# safe: termination of a slot (declare or DONE at any node) only when no
#       item, root, queued REF or REF in flight of that slot is left
#       anywhere, whatever the other slot does. Bounded: depth 32, which
#       passes the earliest possible termination (cycle 24). safe and
#       safe_idle also run one non-leader detector with free messages,
#       requests, loads of any tag, aborts and work events: a recorded tag
#       never outlives the next load, a load or failed descriptor of tag t
#       keeps as sent only t - 1, a recorded t and the tag sent in that
#       cycle, a failed descriptor becomes the loaded and aborted job, a
#       send into a free entry 0 leaves entry 1 in place, the work count is
#       zero from the cycle after an abort starts, and no DONE pulse follows
#       the first cycle of an abort.
# live: with links that never stall, once every node has passed a slot's
#       second START pass and all its work is gone, that slot's termination
#       is declared within 45 cycles. Bounded: depth 62.
# safe_idle: safe with the ingest's idle a free input that may rise in the
#       cycle its last root enters the filter, while the work counter's
#       zero flag is four cycles behind. Bounded: depth 32.
# cover_idle: slot 0's last root enters the filter at node 1 as the token
#       arrives there, with the ingest idle and the zero flag still set.
#       Depth 32.

[tasks]
safe
live
safe_idle
cover_idle

[options]
safe: mode bmc
live: mode bmc
safe_idle: mode bmc
cover_idle: mode cover
safe: depth 32
live: depth 62
safe_idle: depth 32
cover_idle: depth 32

[engines]
safe: abc bmc3
live: abc bmc3
safe_idle: abc bmc3
cover_idle: smtbmc

[script]
safe: read_slang -D SYNTHESIS -D CHECK_SAFE sbg_pkg.sv sbg_term_work.sv sbg_term_slot.sv sbg_term.sv fv_term.sv --top fv_term
live: read_slang -D SYNTHESIS -D CHECK_LIVE sbg_pkg.sv sbg_term_work.sv sbg_term_slot.sv sbg_term.sv fv_term.sv --top fv_term
safe_idle: read_slang -D SYNTHESIS -D CHECK_SAFE -D FREE_IDLE sbg_pkg.sv sbg_term_work.sv sbg_term_slot.sv sbg_term.sv fv_term.sv --top fv_term
cover_idle: read_slang -D SYNTHESIS -D CHECK_COVER -D FREE_IDLE sbg_pkg.sv sbg_term_work.sv sbg_term_slot.sv sbg_term.sv fv_term.sv --top fv_term
prep -top fv_term
memory_map
opt -fast
async2sync

[files]
rtl/sbg_pkg.sv
rtl/sbg_term_work.sv
rtl/sbg_term_slot.sv
rtl/sbg_term.sv
formal/term/fv_term.sv
