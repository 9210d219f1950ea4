# ============================================================================
# grt_hold.tcl : hold margin for the repair after global route
# ============================================================================

# The repair after global route meets hold on estimated wires only, and the
# extracted routing then lost about 10 ps of hold at the fast corner. Repair
# hold here to 20 ps above zero, so that the routed layout keeps about 10 ps.
# The repair after clock tree synthesis keeps no margin, because it already
# finds the rows packed where its hold buffers are wanted.
set ::env(HOLD_SLACK_MARGIN) 20
