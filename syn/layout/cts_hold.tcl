# ============================================================================
# cts_hold.tcl : hold repair past the default buffer cap
# ============================================================================

# The repair after clock tree synthesis stops at its default cap of 20 % of
# the instances in hold buffers (RSZ-0508) while RAM read data into flops is
# still up to 100 ps short at the fast corner. Repair hold once more with a
# higher cap, so that routing starts from a layout that meets hold.
set hold_buffer_percent 40

if { [worst_slack -min] < 0 } {
  repair_timing -hold -max_buffer_percent $hold_buffer_percent -verbose
  detailed_placement
  check_placement -verbose
}
