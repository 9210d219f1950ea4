# ============================================================================
# gate_enable.tcl : clock gate enables and gated clocks after routing
# ============================================================================

# Runs on the routed layout with the parasitics of the final report. It
# writes 6_gates.txt: the number of clock gates, the worst setup and hold
# slack at their enables for each corner, and the registers that no clock
# reaches. check_layout.py reads that file and fails without it. The reset
# paths are reported last, by reset_paths.tcl on the same design.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]

set spef_file $::env(RESULTS_DIR)/6_final.spef
if { [file exists $spef_file] } {
  read_spef $spef_file
} else {
  estimate_parasitics -global_routing
}

set gate_file $::env(REPORTS_DIR)/6_gates.txt
file delete -force $gate_file

# ----------------------------------------------------------------------------
# Gates and their enables
# ----------------------------------------------------------------------------

set gate_count 0
set enable_pins {}
foreach inst [[ord::get_db_block] getInsts] {
  if { [string match "ICG*" [[$inst getMaster] getName]] } {
    incr gate_count
    lappend enable_pins [get_pins [$inst getName]/ENA]
  }
}

set lines [list "gates $gate_count"]

# ----------------------------------------------------------------------------
# Enable slack per corner
# ----------------------------------------------------------------------------

foreach corner_name $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set worst none
    set timed 0
    if { $gate_count > 0 } {
      set paths [find_timing_paths -to $enable_pins -path_delay $delay \
        -corner $corner_name -group_path_count $gate_count -endpoint_path_count 1]
      foreach path $paths {
        set slack [get_property $path slack]
        incr timed
        if { $worst eq "none" || $slack < $worst } {
          set worst $slack
        }
      }
    }
    if { $worst ne "none" } {
      set worst [format "%.2f" $worst]
    }
    lappend lines "enable $corner_name $check timed $timed worst $worst"
  }
  report_checks -to $enable_pins -path_delay min_max -corner $corner_name \
    > $::env(REPORTS_DIR)/6_gate_enable_$corner_name.rpt
}

# ----------------------------------------------------------------------------
# Registers without a clock
# ----------------------------------------------------------------------------

# check_setup counts the clock pins that no clock reaches or that are held
# constant, so a gate that breaks the tree shows here. It prints nothing when
# there are none. Any other text is written as unread, which fails the check.
set setup_file $::env(REPORTS_DIR)/6_gate_unclocked.rpt
sta::redirect_file_begin $setup_file
check_setup -no_clock -verbose
sta::redirect_file_end

set channel [open $setup_file r]
set setup_text [string trim [read $channel]]
close $channel
if { $setup_text eq "" } {
  set unclocked 0
} elseif { ![regexp {(\d+) unclocked} $setup_text -> unclocked] } {
  set unclocked unread
}
lappend lines "unclocked $unclocked"

set channel [open $gate_file w]
puts $channel [join $lines "\n"]
close $channel

# ----------------------------------------------------------------------------
# Reset paths
# ----------------------------------------------------------------------------

source [file join [file dirname [info script]] reset_paths.tcl]
