# ============================================================================
# reset_paths.tcl : internal reset paths after routing
# ============================================================================

# Sourced at the end of gate_enable.tcl, on the design it has loaded. Clear
# and preset arcs are switched on only for the two sections that follow paths
# through them, so every other figure here and in 6_gates.txt is taken with
# the default settings.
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
# Synchronizer and edge flops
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

# The edge flops drive the outputs that face logic outside the instance's
# reset. They take the internal reset at D, so they change only at an edge.
set edge_cells {}
foreach pattern {
  {u_ring/out_valid_q$*}
  {u_ring/out_up_q$*}
  {u_ring/link_up_q$*}
  {u_ring/g_channel\[*\].u_ingress.credit_q$*}
  {irq_q\[*\]$*}
  {obs_mark_q\[*\]$*}
  {obs_work_idle_q\[*\]$*}
  {obs_term_q\[*\]$*}
} {
  set cells [register_cells $pattern]
  if { [llength $cells] == 0 } {
    error "reset_paths.tcl: no register matches $pattern"
  }
  lappend edge_cells {*}$cells
}

set edge_data_pins {}
foreach cell $edge_cells {
  foreach pin [get_pins -of_objects $cell] {
    if { [get_property $pin direction] eq "input"
         && ![get_property $pin is_register_clock]
         && ![dict exists $async_full_names [get_full_name $pin]] } {
      lappend edge_data_pins $pin
    }
  }
}
if { [llength $edge_data_pins] != [llength $edge_cells] } {
  error "reset_paths.tcl: [llength $edge_data_pins] data pins on [llength $edge_cells] edge flops"
}
lappend lines "reset edge flops [llength $edge_cells]"

# ----------------------------------------------------------------------------
# Synchronizer to the data pins of the edge flops
# ----------------------------------------------------------------------------

set edge_count [llength $edge_data_pins]
foreach corner_name $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -from $sync_clock_pins -to $edge_data_pins \
      -path_delay $delay -corner $corner_name \
      -group_path_count $edge_count -endpoint_path_count 1]
    lassign [worst_of $paths $check 0 $async_full_names] timed worst
    lappend lines "reset edge flops $corner_name $check timed $timed worst $worst"
  }
  report_checks -from $sync_clock_pins -to $edge_data_pins -path_delay min_max \
    -corner $corner_name -group_path_count $edge_count -endpoint_path_count 1 \
    > $::env(REPORTS_DIR)/6_reset_flops_$corner_name.rpt
}

# ----------------------------------------------------------------------------
# Output ports by group
# ----------------------------------------------------------------------------

# Edge ports face logic that is not reset with the instance (the ring
# neighbours, the interrupt controller and the activity monitor). The AXI4
# and register ports face interconnect that shares the reset. Any other
# output stops the script, because its group must be chosen first.
set edge_patterns {ring_* irq_o obs_mark_o obs_work_idle_o obs_term_o}
set edge_found [dict create]
set port_groups [dict create]
foreach port [all_outputs] {
  set port_name [get_full_name $port]
  regsub {\[[0-9]+\]$} $port_name {} base_name
  set group_name none
  foreach pattern $edge_patterns {
    if { [string match $pattern $base_name] } {
      set group_name edge
      dict set edge_found $pattern 1
    }
  }
  if { $group_name eq "none"
       && ![regexp {^(s_axil|m_axi)_} $port_name -> group_name] } {
    error "reset_paths.tcl: output $port_name is in no reset group"
  }
  dict lappend port_groups $group_name $port
}
foreach pattern $edge_patterns {
  if { ![dict exists $edge_found $pattern] } {
    error "reset_paths.tcl: no output port matches $pattern"
  }
}
set edge_ports [dict get $port_groups edge]
set other_groups [lsort [lsearch -all -inline -not -exact [dict keys $port_groups] edge]]
lappend lines "reset edge ports [llength $edge_ports]"
lappend lines "reset other groups [llength $other_groups]"

# Handshake ports gated by the port enable
set handshake_names [lsort {
  m_axi_arvalid_o
  m_axi_awvalid_o
  m_axi_wvalid_o
  m_axi_bready_o
  m_axi_rready_o
  s_axil_awready_o
  s_axil_wready_o
  s_axil_arready_o
  s_axil_bvalid_o
  s_axil_rvalid_o
}]
set handshake_ports {}
foreach port_name $handshake_names {
  set port [get_ports -quiet $port_name]
  if { [llength $port] != 1 || [get_property $port direction] ne "output" } {
    error "reset_paths.tcl: no output port $port_name"
  }
  lappend handshake_ports $port
}
lappend lines "reset handshake ports [join $handshake_names ,]"

set port_enable_cells [register_cells {u_rst_sync/port_en_q$*}]
if { [llength $port_enable_cells] != 1 } {
  error "reset_paths.tcl: no single register for the port enable"
}
set port_enable_pins [get_pins -of_objects $port_enable_cells -filter "direction == output"]
if { [llength $port_enable_pins] != 1 } {
  error "reset_paths.tcl: no single output on the port enable register"
}
# The register may keep only an inverted output, which is then held at 1.
set port_enable_pin_name [get_property $port_enable_pins lib_pin_name]
switch -- $port_enable_pin_name {
  Q { set port_enable_low 0 }
  QN { set port_enable_low 1 }
  default { error "reset_paths.tcl: port enable output $port_enable_pin_name is not Q or QN" }
}

# ----------------------------------------------------------------------------
# Synchronizer through clear pins to the output ports
# ----------------------------------------------------------------------------

# The clear-to-output arcs are not timed by default. No edge port may be
# reached through one, nor any handshake port while the port enable is held
# low. Unconstrained paths are counted as well, so a port without an output
# delay cannot hide a path. For the other AXI4 and register ports the slack
# is reported only.
set arcs_enabled $::sta_preset_clear_arcs_enabled
set ::sta_preset_clear_arcs_enabled 1
set port_enable_held 0
set failed [catch {
  foreach corner_name $::env(CORNERS) {
    set paths [find_timing_paths -from $sync_clock_pins -through $async_pins \
      -to $edge_ports -path_delay max -corner $corner_name -unconstrained \
      -group_path_count [llength $edge_ports] -endpoint_path_count 1]
    lassign [worst_of $paths "" 1 $async_full_names] timed
    lappend lines "reset edge $corner_name clear_paths $timed"

    report_checks -from $sync_clock_pins -through $async_pins -to $edge_ports \
      -path_delay max -corner $corner_name -unconstrained \
      -group_path_count [llength $edge_ports] -endpoint_path_count 1 \
      > $::env(REPORTS_DIR)/6_reset_$corner_name.rpt
  }

  # The synchronizer proof shows the port enable low while rst_no is asserted.
  set_case_analysis $port_enable_low $port_enable_pins
  set port_enable_held 1
  foreach corner_name $::env(CORNERS) {
    set paths [find_timing_paths -from $sync_clock_pins -through $async_pins \
      -to $handshake_ports -path_delay max -corner $corner_name -unconstrained \
      -group_path_count [llength $handshake_ports] -endpoint_path_count 1]
    lassign [worst_of $paths "" 1 $async_full_names] timed
    lappend lines "reset handshake $corner_name clear_paths $timed"

    sta::redirect_file_append_begin $::env(REPORTS_DIR)/6_reset_$corner_name.rpt
    report_checks -from $sync_clock_pins -through $async_pins -to $handshake_ports \
      -path_delay max -corner $corner_name -unconstrained \
      -group_path_count [llength $handshake_ports] -endpoint_path_count 1
    foreach group_name $other_groups {
      set ports {}
      foreach port [dict get $port_groups $group_name] {
        if { [lsearch -exact $handshake_names [get_full_name $port]] < 0 } {
          lappend ports $port
        }
      }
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
if { $port_enable_held } {
  unset_case_analysis $port_enable_pins
}
set ::sta_preset_clear_arcs_enabled $arcs_enabled
if { $failed } {
  catch { sta::redirect_file_end }
  error "reset_paths.tcl: $message"
}

# ----------------------------------------------------------------------------
# Reset input through clear pins to the output ports
# ----------------------------------------------------------------------------

# The port enable flop of the synchronizer is cleared by rst_ni itself, so
# the handshake ports are reached from the input through its clear pin. The
# false path on rst_ni hides such paths even when unconstrained ones are
# asked for, so it is lifted for this section and set again after it.
set reset_port [get_ports rst_ni]
set other_ports {}
foreach group_name $other_groups {
  lappend other_ports {*}[dict get $port_groups $group_name]
}

set ::sta_preset_clear_arcs_enabled 1
unset_path_exceptions -from $reset_port
set failed [catch {
  foreach corner_name $::env(CORNERS) {
    set paths [find_timing_paths -from $reset_port -through $async_pins \
      -to $edge_ports -path_delay max -corner $corner_name -unconstrained \
      -group_path_count [llength $edge_ports] -endpoint_path_count 1]
    lassign [worst_of $paths "" 1 $async_full_names] timed
    lappend lines "reset input $corner_name edge clear_paths $timed"

    set paths [find_timing_paths -from $reset_port -through $async_pins \
      -to $other_ports -path_delay max -corner $corner_name -unconstrained \
      -group_path_count [llength $other_ports] -endpoint_path_count 1]
    set reached {}
    foreach path $paths {
      if { [passes_async_arc $path $async_full_names] } {
        lappend reached [get_full_name [get_property $path endpoint]]
      }
    }
    lassign [worst_of $paths "" 1 $async_full_names] timed worst
    set reached [expr {[llength $reached] ? [join [lsort $reached] ,] : "none"}]
    lappend lines "reset input $corner_name other timed $timed worst $worst ports $reached"

    report_checks -from $reset_port -through $async_pins -to [concat $edge_ports $other_ports] \
      -path_delay max -corner $corner_name -unconstrained \
      -group_path_count [llength $other_ports] -endpoint_path_count 1 \
      > $::env(REPORTS_DIR)/6_reset_input_$corner_name.rpt
  }
} message]
set_false_path -from $reset_port
set ::sta_preset_clear_arcs_enabled $arcs_enabled
if { $failed } {
  error "reset_paths.tcl: $message"
}

set channel [open $reset_file w]
puts $channel [join $lines "\n"]
close $channel
