# =============================================================================
# synth.tcl : gatesyn synthesis of zt_top at the slow corner
# =============================================================================

# -----------------------------------------------------------------------------
# Arguments
# -----------------------------------------------------------------------------

# Words are key=value. lib may repeat and keeps its order: the first library
# sets the time unit, so the standard cells come first and the macros last.
set libs {}
foreach word $argv {
  if {![regexp {^([a-z_]+)=(.*)$} $word -> key value]} {
    error "synth.tcl: malformed argument '$word'"
  }
  if {$key eq "lib"} {
    lappend libs $value
  } else {
    set arg($key) $value
  }
}

foreach key {top flist sdc lef out threads dont_use units} {
  if {![info exists arg($key)]} {
    error "synth.tcl: missing argument $key="
  }
}
if {[llength $libs] == 0} {
  error "synth.tcl: no lib= given"
}

set out $arg(out)
file mkdir $out

# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------

proc read_file_list {path} {
  set files {}
  set channel [open $path r]
  set text [read $channel]
  close $channel
  foreach line [split $text "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
      continue
    }
    if {[lindex $line 0] eq "-f"} {
      set files [concat $files [read_file_list [lindex $line 1]]]
    } else {
      lappend files $line
    }
  }
  return $files
}

proc slurp {path} {
  set channel [open $path r]
  set text [read $channel]
  close $channel
  return $text
}

# Splits a report of report_checks into paths. Each path gives its start, end,
# slack and logic depth (cells between the launching pin and the endpoint).
proc parse_paths {path} {
  set paths {}
  set current {}
  foreach line [split [slurp $path] "\n"] {
    if {[regexp {^Endpoint (\S+), slack (\S+)} $line -> end slack]} {
      if {[dict size $current] > 0} {
        lappend paths $current
      }
      set current [dict create end $end slack $slack start "" depth 0 launch 0]
    } elseif {[regexp {^Startpoint (\S+),} $line -> start]} {
      dict set current start $start
      dict set current launch [string match "*/*" $start]
    } elseif {[regexp {/\S+ -> \S+ \(} $line]} {
      dict incr current depth
    }
  }
  if {[dict size $current] > 0} {
    lappend paths $current
  }
  foreach item $paths {
    if {[dict get $item start] eq "" || ![string is double -strict [dict get $item slack]]} {
      error "synth.tcl: unparsed path in $path: $item"
    }
  }
  set result {}
  foreach item $paths {
    # A register or macro start counts its clock-to-output arc, not a level
    if {[dict get $item launch]} {
      dict incr item depth -1
    }
    lappend result $item
  }
  return $result
}

proc row {channel args} {
  puts $channel [join $args "\t"]
}

# -----------------------------------------------------------------------------
# Libraries and sources
# -----------------------------------------------------------------------------

foreach lib $libs {
  read_liberty -dont_use $arg(dont_use) $lib
}
read_lef $arg(lef)

set files [read_file_list $arg(flist)]
read_rtl -top $arg(top) {*}$files

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------

# Every module is kept for its name only: logic is optimised across the
# borders and then grouped, so the cells can be counted per unit.
set_design_rules -same_polarity -no_loops
set_keep_hierarchy -all -across
set_thread_count $arg(threads)

read_sdc $arg(sdc)

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------

synthesize

# -----------------------------------------------------------------------------
# Netlist
# -----------------------------------------------------------------------------

write_netlist -flat -paths $out/$arg(top).v

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------

report_results               > $out/results.txt
report_estimate              > $out/estimate.txt
report_memories              > $out/memories.txt
report_cell_usage -flat      > $out/cells.txt
report_check_types           > $out/limits.txt
report_self_check            > $out/self_check.txt
report_checks -path_count 20 > $out/paths.txt

set results [slurp $out/results.txt]
foreach key {cells registers area} {
  if {![regexp -line "^$key (\\S+)\$" $results -> figure($key)]} {
    error "synth.tcl: no '$key' in results.txt"
  }
}

# The estimate of the layout, whose slack is the one that counts. report_checks
# below times unsized cells under an ideal clock, so its slack only ranks paths.
set estimate {}
foreach line [split [slurp $out/estimate.txt] "\n"] {
  if {[regexp {^Path from (\S+) to (\S+): starts at \S+, arrives at \S+, is needed at \S+, slack (\S+)$} \
         $line -> start end slack]} {
    if {![string is double -strict $slack]} {
      error "synth.tcl: unparsed estimate path: $line"
    }
    lappend estimate [list $slack $start $end]
  } elseif {[string match "Path from *" $line]} {
    error "synth.tcl: unparsed estimate path: $line"
  }
}
if {[llength $estimate] == 0} {
  error "synth.tcl: no path in estimate.txt"
}

set worst [parse_paths $out/paths.txt]
if {[llength $worst] == 0} {
  error "synth.tcl: no timed path in paths.txt"
}

# Worst setup path per clock
set clock_rows {}
foreach clock [all_clocks] {
  set name [get_name $clock]
  report_checks -to $clock -path_count 1 > $out/clock_$name.txt
  set found [parse_paths $out/clock_$name.txt]
  if {[llength $found] != 1} {
    error "synth.tcl: no path captured by $name"
  }
  lappend clock_rows [list $name [lindex $found 0]]
}

# Worst path and cells per unit, by the path of the kept unit in cell names
set unit_rows {}
foreach {unit pattern} $arg(units) {
  set cells [get_cells -quiet $pattern]
  set area 0.0
  foreach cell $cells {
    set area [expr {$area + [get_property $cell area]}]
  }
  report_checks -to $cells -path_count 1 > $out/unit_$unit.txt
  set found [parse_paths $out/unit_$unit.txt]
  if {[llength $found] != 1} {
    error "synth.tcl: no path ends in $unit"
  }
  lappend unit_rows [list $unit [llength $cells] $area [lindex $found 0]]
}

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------

set channel [open $out/summary.txt w]

puts $channel "# design"
row $channel top       $arg(top)
row $channel cells     $figure(cells)
row $channel registers $figure(registers)
row $channel area      $figure(area)

puts $channel "# estimate"
row $channel slack start end
foreach item $estimate {
  row $channel {*}$item
}

puts $channel "# clocks"
row $channel clock slack start end depth
foreach item $clock_rows {
  lassign $item name path
  row $channel $name [dict get $path slack] [dict get $path start] [dict get $path end] [dict get $path depth]
}

puts $channel "# units"
row $channel unit cells area slack start end depth
foreach item $unit_rows {
  lassign $item unit count area path
  row $channel $unit $count [format %.1f $area] [dict get $path slack] \
      [dict get $path start] [dict get $path end] [dict get $path depth]
}

puts $channel "# paths"
row $channel rank slack start end depth
set rank 0
foreach path $worst {
  incr rank
  row $channel $rank [dict get $path slack] [dict get $path start] [dict get $path end] [dict get $path depth]
}

close $channel
