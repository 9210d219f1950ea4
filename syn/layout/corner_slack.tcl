# ============================================================================
# corner_slack.tcl : worst setup and hold slack of each corner
# ============================================================================

# The final report gives the worst slack over both corners only. Write one
# line per corner beside it, from the extracted parasitics already loaded.
# A failure here must not stop the flow, so it is caught, and check_layout.py
# then fails on the missing file.
set corner_file $::env(REPORTS_DIR)/6_corners.txt
file delete -force $corner_file

if { [catch {
  set lines {}
  foreach corner_name $::env(CORNERS) {
    set setup [sta::worst_slack -corner $corner_name -max]
    set hold  [sta::worst_slack -corner $corner_name -min]
    lappend lines [format "corner %s setup %.2f hold %.2f" $corner_name $setup $hold]
  }
  set channel [open $corner_file w]
  puts $channel [join $lines "\n"]
  close $channel
} message] } {
  puts "corner_slack.tcl: no corner report: $message"
}
