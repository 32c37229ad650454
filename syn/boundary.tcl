# =============================================================================
# boundary.tcl : logic delay at each port of a synthesized unit
# =============================================================================

# Arguments come from the environment: UNIT, NETLIST, OUT and LIBS
foreach lib $::env(LIBS) {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design $::env(UNIT)

# -----------------------------------------------------------------------------
# Constraints
# -----------------------------------------------------------------------------

# The unit constraints first, then every core port delay set to 0, so that the
# slack of a path is the period less its logic
source [file join [file dirname [info script]] zt_unit.sdc]

set period      [get_property [get_clocks core_clk] period]
set uncertainty $core_uncertainty
set timed       [delete_from_list $unit_inputs $capture_inputs]

set_input_delay  0 {*}$port_clock $timed
set_output_delay 0 {*}$port_clock $unit_outputs

# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------

proc bus_name {name} {
  regsub {\[[0-9]+\]$} $name {} bus
  return $bus
}

# Pins of leaf cells and macros on the net of a port, through every level of
# the hierarchy. A kept submodule's own pin is no reader or driver, and an
# unread bit behind it would otherwise count with a slack of 0.
proc leaf_pin_count {port} {
  set net [get_nets -quiet [get_full_name $port]]
  if {$net eq ""} {
    return 0
  }
  set count 0
  set pins [$net connected_pin_iterator]
  while {[$pins has_next]} {
    if {[[$pins next] is_leaf]} {
      incr count
    }
  }
  $pins finish
  return $count
}

# Ports of each bus, in a dict from bus name to its ports
proc group_by_bus {ports} {
  set buses [dict create]
  foreach port $ports {
    dict lappend buses [bus_name [get_full_name $port]] $port
  }
  return $buses
}

# Logic delay in ns of the worst timed path between two sets of pins, or ""
proc worst_delay {from to} {
  global period uncertainty
  set worst ""
  foreach end [find_timing_paths -from $from -to $to -path_delay max -group_path_count 1 \
                 -endpoint_path_count 1] {
    set slack [sta::time_sta_ui [$end slack]]
    if {[string is double $slack] && abs($slack) < 1e20} {
      set worst [expr {$period - $uncertainty - $slack}]
    }
  }
  return $worst
}

set out [open $::env(OUT) w]

# -----------------------------------------------------------------------------
# Paths through the unit
# -----------------------------------------------------------------------------

# An input bus that reaches an output bus without a register is written as
# through, input bus, output bus and the logic delay of the worst such path
set in_buses  [group_by_bus $timed]
set out_buses [group_by_bus $unit_outputs]

dict for {out_bus out_ports} $out_buses {
  set reached [dict create]
  foreach pin [get_fanin -to $out_ports -flat -startpoints_only] {
    if {[$pin is_top_level_port]} {
      set in_bus [bus_name [get_full_name $pin]]
      if {[dict exists $in_buses $in_bus]} {
        dict set reached $in_bus 1
      }
    }
  }
  foreach in_bus [lsort [dict keys $reached]] {
    set delay [worst_delay [dict get $in_buses $in_bus] $out_ports]
    if {$delay eq ""} {
      puts $out "through\t$in_bus\t$out_bus\tunconstrained"
    } else {
      puts $out [format "through\t%s\t%s\t%.3f" $in_bus $out_bus $delay]
    }
  }
}

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------

# With the paths through the unit taken out, the slack at an input gives the
# logic to its registers and the slack at an output the logic from them. One
# line per bus, with the worst of its bits: direction, name, logic delay in
# ns. A bus with no timed bit is written as unconstrained.
set_false_path -from $timed -to $unit_outputs

foreach {direction ports} [list in $timed out $unit_outputs] {
  array unset worst
  foreach port $ports {
    set bus   [bus_name [get_full_name $port]]
    set slack [get_property $port slack_max]
    if {![info exists worst($bus)]} {
      set worst($bus) ""
    }

    # A bit that no cell reads or drives reports a slack of 0, so it is skipped
    set pins [leaf_pin_count $port]
    if {$pins > 0 && $slack ne "" && [string is double $slack] && abs($slack) < 1e20} {
      set delay [expr {$period - $uncertainty - $slack}]
      if {$worst($bus) eq "" || $delay > $worst($bus)} {
        set worst($bus) $delay
      }
    }
  }
  foreach bus [lsort [array names worst]] {
    if {$worst($bus) eq ""} {
      puts $out "$direction\t$bus\tunconstrained"
    } else {
      puts $out [format "%s\t%s\t%.3f" $direction $bus $worst($bus)]
    }
  }
}
close $out
