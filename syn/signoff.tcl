# =============================================================================
# signoff.tcl : routed nets and timing of the final layout by corner
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set spef $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef]} {
  error "no extracted parasitics in $spef"
}
read_spef $spef
set_propagated_clock [all_clocks]

set out [open $::env(SIGNOFF_FILE) w]

# -----------------------------------------------------------------------------
# Routing
# -----------------------------------------------------------------------------

# A signal net with two or more pins and no wire is open
set block    [ord::get_db_block]
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
    puts "unrouted net [$net getName]"
  }
}
puts $out "unrouted_nets       $unrouted"

# Every shape of each supply joined to the grid
set open_supplies 0
foreach supply {VDD VSS} {
  if {[catch {check_power_grid -net $supply} joined] || $joined != 1} {
    incr open_supplies
    puts "supply $supply not joined: $joined"
  }
}
puts $out "open_supplies       $open_supplies"

# -----------------------------------------------------------------------------
# Constraints
# -----------------------------------------------------------------------------

# Ports without a minimum or maximum delay, unclocked registers, untimed
# endpoints and loops, each kind a warning in the gaps file
set gaps_file $::env(SIGNOFF_FILE).gaps
check_setup -verbose -no_input_delay -no_output_delay -no_clock -unconstrained_endpoints -loops > $gaps_file
set gaps_channel [open $gaps_file]
set gaps [llength [lsearch -all -regexp [split [read $gaps_channel] "\n"] {^Warning}]]
close $gaps_channel
puts $out "constraint_gaps     $gaps"

# -----------------------------------------------------------------------------
# Cells and area
# -----------------------------------------------------------------------------

set physical [find_physical_only_masters]
set cells    0
set area     0.0
set units    [[ord::get_db_tech] getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getName] in $physical} {
    continue
  }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $units / $units}]
}
set core        [$block getCoreArea]
set core_area   [expr {double([$core dx]) * [$core dy] / $units / $units}]
puts $out "cells               $cells"
puts $out [format "cell_area_um2       %.1f" $area]
puts $out [format "utilization_pct     %.1f" [expr {100.0 * $area / $core_area}]]

# -----------------------------------------------------------------------------
# Timing by corner
# -----------------------------------------------------------------------------

foreach corner $::env(CORNERS) {
  puts $out [format "%-6s setup_ws    %.3f" $corner [worst_slack -max -scene $corner]]
  puts $out [format "%-6s setup_tns   %.3f" $corner [total_negative_slack -max -scene $corner]]
  puts $out [format "%-6s hold_ws     %.3f" $corner [worst_slack -min -scene $corner]]
  puts $out [format "%-6s hold_tns    %.3f" $corner [total_negative_slack -min -scene $corner]]
}

# -----------------------------------------------------------------------------
# Clock crossings
# -----------------------------------------------------------------------------

proc pin_names {pins} {
  set names {}
  foreach pin $pins {
    lappend names [get_full_name $pin]
  }
  return $names
}

# Receive clocks by name
set rx_clocks {}
foreach clock [all_clocks] {
  if {[string match rx_clk* [get_name $clock]]} {
    lappend rx_clocks $clock
  }
}
puts $out [format "rx_clocks           %d" [llength $rx_clocks]]

# Crossing endpoints found from the netlist alone, so that a crossing which
# the constraints leave out still counts: pins that a register of a receive
# clock reaches outside its domain, and data pins of the domain that a
# register of another clock reaches. Paths from ports are found by timing only.
set crossings [dict create]
set rx_period inf
foreach clock $rx_clocks {
  set rx_period [expr {min($rx_period, [get_property $clock period])}]
  set own_data  [dict create]
  set own_clock [dict create]
  set capture   [all_registers -clock $clock -data_pins]
  set launch    [all_registers -clock $clock -output_pins]
  foreach name [pin_names $capture] {
    dict set own_data $name 1
  }
  foreach name [pin_names [all_registers -clock $clock -clock_pins]] {
    dict set own_clock $name 1
  }

  # Out of the domain
  if {[llength $launch] > 0} {
    foreach name [pin_names [get_fanout -from $launch -endpoints_only]] {
      if {![dict exists $own_data $name] && ![dict exists $own_clock $name]} {
        dict set crossings $name 1
      }
    }
  }

  # Into the domain
  set foreign {}
  if {[llength $capture] > 0} {
    foreach pin [get_fanin -to $capture -startpoints_only] {
      if {[get_property $pin is_register_clock] && ![dict exists $own_clock [get_full_name $pin]]} {
        lappend foreign {*}[get_pins -of_objects [get_cells -of_objects $pin] -filter "direction == output"]
      }
    }
  }
  if {[llength $foreign] > 0} {
    foreach name [pin_names [get_fanout -from $foreign -endpoints_only]] {
      if {[dict exists $own_data $name]} {
        dict set crossings $name 1
      }
    }
  }
}

# Each corner gives the endpoints of paths between a receive clock and any
# other clock that the crossing bound times, their worst slack, the largest
# bound, and the crossing endpoints that no bound reaches. The bound of a path
# is its required time plus the setup time, which is the delay of
# set_max_delay where clock latency is left out.
if {[llength $rx_clocks] > 0} {
  puts $out [format "rx_period           %.3f" $rx_period]
  foreach corner $::env(CORNERS) {
    set bounded [dict create]
    set open    [dict create]
    set slack   inf
    set bound   0.0
    foreach clock $rx_clocks {
      set others {}
      foreach other [all_clocks] {
        if {[get_name $other] ne [get_name $clock]} {
          lappend others $other
        }
      }
      if {[llength $others] == 0} {
        continue
      }
      foreach {from to} [list $clock $others $others $clock] {
        foreach end [find_timing_paths -from $from -to $to -path_delay max -scenes $corner \
                       -group_path_count 1000000 -endpoint_path_count 1] {
          set name [get_full_name [$end pin]]
          if {![$end is_path_delay]} {
            dict set open $name 1
            continue
          }
          dict set bounded $name 1
          set slack [expr {min($slack, [sta::time_sta_ui [$end slack]])}]
          set limit [sta::time_sta_ui [expr {[$end data_required_time] + [$end margin]}]]
          set bound [expr {max($bound, $limit)}]
        }
      }
    }
    foreach name [dict keys $crossings] {
      if {![dict exists $bounded $name]} {
        dict set open $name 1
      }
    }
    foreach name [dict keys $open] {
      puts "$corner crossing without bound: $name"
    }

    puts $out [format "%-6s cross_ends  %d" $corner [dict size $bounded]]
    puts $out [format "%-6s cross_open  %d" $corner [dict size $open]]
    if {[dict size $bounded] > 0} {
      puts $out [format "%-6s cross_ws    %.3f" $corner $slack]
      puts $out [format "%-6s cross_bound %.3f" $corner $bound]
    } else {
      puts $out [format "%-6s cross_ws    none" $corner]
      puts $out [format "%-6s cross_bound none" $corner]
    }
  }
}
close $out

# Worst paths, for a layout that misses
report_checks -path_delay max -group_path_count 3 -format full_clock_expanded
report_checks -path_delay min -group_path_count 3 -format full_clock_expanded
