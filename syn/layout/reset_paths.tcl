# ============================================================================
# reset_paths.tcl : internal reset paths after routing
# ============================================================================

# Sourced at the end of gate_enable.tcl, on the design it has loaded. Clear
# and preset arcs are switched on only for the last section, so every other
# figure here and in 6_gates.txt is taken with the default settings.
set reset_file $::env(REPORTS_DIR)/6_reset.txt
file delete -force $reset_file
set lines {}

# ----------------------------------------------------------------------------
# Clear and preset pins of every register
# ----------------------------------------------------------------------------

set async_pins [all_registers -async_pins]
set async_full_names [dict create]
foreach pin $async_pins {
  dict set async_full_names [get_full_name $pin] 1
}

# ----------------------------------------------------------------------------
# Path figures
# ----------------------------------------------------------------------------

# A path counts only where it enters a clear or preset pin and leaves by an
# output of the same register, so a clock-to-output path is never counted.
proc passes_async_arc { path async_full_names } {
  set points [get_property $path points]
  for { set index 0 } { $index < [llength $points] - 1 } { incr index } {
    set pin [get_property [lindex $points $index] pin]
    if { ![dict exists $async_full_names [get_full_name $pin]] } {
      continue
    }
    set next_pin [get_property [lindex $points [expr {$index + 1}]] pin]
    if { [get_property $next_pin direction] eq "output"
         && [get_full_name [get_cells -of_objects $next_pin]]
            eq [get_full_name [get_cells -of_objects $pin]] } {
      return 1
    }
  }
  return 0
}

# Returns the paths counted, the worst slack and the endpoint of that slack.
proc worst_of { paths role_name test_arc async_full_names } {
  set timed 0
  set worst none
  set endpoint none
  foreach path $paths {
    if { $role_name ne "" && [$path check_role] ne $role_name } {
      continue
    }
    if { $test_arc && ![passes_async_arc $path $async_full_names] } {
      continue
    }
    incr timed
    set slack [get_property $path slack]
    if { $worst eq "none" || $slack < $worst } {
      set worst $slack
      set endpoint [get_full_name [get_property $path endpoint]]
    }
  }
  if { $worst ne "none" } {
    set worst [format "%.2f" $worst]
  }
  return [list $timed $worst $endpoint]
}

# ----------------------------------------------------------------------------
# Recovery and removal at every clear pin
# ----------------------------------------------------------------------------

set async_count [llength $async_pins]
foreach corner_name $::env(CORNERS) {
  set line "clear $corner_name"
  foreach {check delay} {recovery max removal min} {
    set paths [find_timing_paths -to $async_pins -path_delay $delay \
      -corner $corner_name -group_path_count $async_count -endpoint_path_count 1]
    lassign [worst_of $paths $check 0 $async_full_names] timed worst
    append line " $check timed $timed worst $worst"
  }
  lappend lines $line
  report_check_types -recovery -removal -corner $corner_name -verbose \
    > $::env(REPORTS_DIR)/6_clear_$corner_name.rpt
}

# ----------------------------------------------------------------------------
# Synchronizer and ring link flops
# ----------------------------------------------------------------------------

proc register_cells { pattern } {
  set registers {}
  foreach cell [get_cells -quiet $pattern] {
    if { [llength [get_pins -quiet -of_objects $cell -filter "is_register_clock"]] == 1 } {
      lappend registers $cell
    }
  }
  return $registers
}

set sync_cells [register_cells {u_rst_sync/sync_q\[1\]$*}]
if { [llength $sync_cells] != 1 } {
  error "reset_paths.tcl: no single register for the last synchronizer flop"
}
set sync_clock_pins [get_pins -of_objects $sync_cells -filter "is_register_clock"]

# These flops drive the link levels and take the internal reset at D.
set link_cells {}
foreach pattern {
  {u_ring/out_valid_q$*}
  {u_ring/out_up_q$*}
  {u_ring/link_up_q$*}
  {u_ring/g_channel\[*\].u_ingress.credit_q$*}
} {
  set cells [register_cells $pattern]
  if { [llength $cells] == 0 } {
    error "reset_paths.tcl: no register matches $pattern"
  }
  lappend link_cells {*}$cells
}

set link_data_pins {}
foreach cell $link_cells {
  foreach pin [get_pins -of_objects $cell] {
    if { [get_property $pin direction] eq "input"
         && ![get_property $pin is_register_clock]
         && ![dict exists $async_full_names [get_full_name $pin]] } {
      lappend link_data_pins $pin
    }
  }
}
if { [llength $link_data_pins] != [llength $link_cells] } {
  error "reset_paths.tcl: [llength $link_data_pins] data pins on [llength $link_cells] ring link flops"
}
lappend lines "reset flops [llength $link_cells]"

# ----------------------------------------------------------------------------
# Synchronizer to the data pins of the ring link flops
# ----------------------------------------------------------------------------

set link_count [llength $link_data_pins]
foreach corner_name $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -from $sync_clock_pins -to $link_data_pins \
      -path_delay $delay -corner $corner_name \
      -group_path_count $link_count -endpoint_path_count 1]
    lassign [worst_of $paths $check 0 $async_full_names] timed worst
    lappend lines "reset flops $corner_name $check timed $timed worst $worst"
  }
  report_checks -from $sync_clock_pins -to $link_data_pins -path_delay min_max \
    -corner $corner_name -group_path_count $link_count -endpoint_path_count 1 \
    > $::env(REPORTS_DIR)/6_reset_flops_$corner_name.rpt
}

# ----------------------------------------------------------------------------
# Output ports by group
# ----------------------------------------------------------------------------

# Every output of the ring link is one group. The rest are grouped by
# interface (s_axil, m_axi) or by the first word of the name.
set port_groups [dict create]
foreach port [all_outputs] {
  set port_name [get_full_name $port]
  if { [string match ring_* $port_name] } {
    set group_name ring
  } elseif { ![regexp {^(s_axil|m_axi|[a-z]+)_} $port_name -> group_name] } {
    set group_name $port_name
  }
  dict lappend port_groups $group_name $port
}
if { ![dict exists $port_groups ring] } {
  error "reset_paths.tcl: no ring link ports"
}
set ring_ports [dict get $port_groups ring]
set other_groups [lsort [lsearch -all -inline -not -exact [dict keys $port_groups] ring]]
lappend lines "reset ring ports [llength $ring_ports]"
lappend lines "reset other groups [llength $other_groups]"

# ----------------------------------------------------------------------------
# Synchronizer through clear pins to the output ports
# ----------------------------------------------------------------------------

# The clear-to-output arcs are not timed by default. No ring link port may
# be reached through one, because the neighbours sample those levels at
# every edge. Unconstrained paths are counted as well, so a port without an
# output delay cannot hide a path. The other ports face the fabric and the
# register interconnect, which are reset with the instance, and their slack
# is reported only.
set arcs_enabled $::sta_preset_clear_arcs_enabled
set ::sta_preset_clear_arcs_enabled 1
set failed [catch {
  foreach corner_name $::env(CORNERS) {
    set paths [find_timing_paths -from $sync_clock_pins -through $async_pins \
      -to $ring_ports -path_delay max -corner $corner_name -unconstrained \
      -group_path_count [llength $ring_ports] -endpoint_path_count 1]
    lassign [worst_of $paths "" 1 $async_full_names] timed
    lappend lines "reset ring $corner_name clear_paths $timed"

    sta::redirect_file_begin $::env(REPORTS_DIR)/6_reset_$corner_name.rpt
    report_checks -from $sync_clock_pins -through $async_pins -to $ring_ports \
      -path_delay max -corner $corner_name -unconstrained \
      -group_path_count [llength $ring_ports] -endpoint_path_count 1
    foreach group_name $other_groups {
      set ports [dict get $port_groups $group_name]
      set paths [find_timing_paths -from $sync_clock_pins -through $async_pins \
        -to $ports -path_delay max -corner $corner_name \
        -group_path_count [llength $ports] -endpoint_path_count 1]
      lassign [worst_of $paths "" 1 $async_full_names] timed worst endpoint
      lappend lines "reset other $corner_name $group_name setup timed $timed worst $worst port $endpoint"
      report_checks -from $sync_clock_pins -through $async_pins -to $ports \
        -path_delay max -corner $corner_name
    }
    sta::redirect_file_end
  }
} message]
set ::sta_preset_clear_arcs_enabled $arcs_enabled
if { $failed } {
  catch { sta::redirect_file_end }
  error "reset_paths.tcl: $message"
}

set channel [open $reset_file w]
puts $channel [join $lines "\n"]
close $channel
