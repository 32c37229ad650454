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
close $out

# Worst paths, for a layout that misses
report_checks -path_delay max -group_path_count 3 -format full_clock_expanded
report_checks -path_delay min -group_path_count 3 -format full_clock_expanded
