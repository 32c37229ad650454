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
# slack at a port is the period less the logic between it and a register
source [file join [file dirname [info script]] zt_unit.sdc]

set period      [get_property [get_clocks core_clk] period]
set uncertainty $core_uncertainty
set timed       [delete_from_list $unit_inputs $capture_inputs]

set_input_delay  0 {*}$port_clock $timed
set_output_delay 0 {*}$port_clock $unit_outputs

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------

# One line per bus, with the worst of its bits: direction, name, logic delay
# in ns. A bus with no timed bit is written as unconstrained.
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

set out [open $::env(OUT) w]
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
