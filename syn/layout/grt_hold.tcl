# ============================================================================
# grt_hold.tcl : hold margin for the repair after global route
# ============================================================================

# The repair after global route meets hold on estimated wires only, and the
# extracted routing then left up to 2 ps of hold short at the fast corner.
# Repair hold here to 10 ps above zero, so that detailed routing has room.
# The repair after clock tree synthesis keeps no margin, because it already
# finds the rows packed where its hold buffers are wanted.
set ::env(HOLD_SLACK_MARGIN) 10
