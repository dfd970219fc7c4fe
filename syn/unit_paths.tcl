# Setup paths per unit after synthesis

source [file join [file dirname [info script]] sta_procs.tcl]

foreach lib $::env(DN_LIBS) {
  read_liberty $lib
}
read_verilog $::env(DN_NETLIST)
link_design dn_top
read_sdc $::env(DN_SDC)

# The flow merges dn_slot into the top level, so its cells and registers are
# counted with the top-level glue under "top".
set units {}
foreach unit $::env(DN_ALL_UNITS) {
  if {$unit ne "dn_slot"} {
    lappend units u_[string range $unit 3 end]
  }
}
lappend units top
set per_unit $::env(DN_PATHS_PER_UNIT)

# Collect the data pins of registers and the input pins of macros. Clock pins
# and reset fan-out are left out because there is no clock tree or reset buffer
# tree before placement.
set endpoints [all_registers -data_pins]
foreach macro [get_cells -hierarchical -filter "ref_name =~ fake*"] {
  foreach pin [get_pins -of_objects $macro -filter "direction == input"] {
    if {![string match "*clk*" [get_name $pin]]} {
      lappend endpoints $pin
    }
  }
}

# Sort the endpoints by unit
foreach unit $units {
  set unit_pins($unit) {}
}
foreach pin $endpoints {
  set path [split [get_full_name $pin] /]
  set unit [expr {[llength $path] > 2 ? [lindex $path 0] : "top"}]
  if {[info exists unit_pins($unit)]} {
    lappend unit_pins($unit) $pin
  }
}

proc report_ends {label path_ends} {
  foreach path_end $path_ends {
    set start [get_full_name [get_property $path_end startpoint]]
    set end [get_full_name [get_property $path_end endpoint]]
    puts [format "path %s slack %.0f levels %d start %s end %s" $label \
      [get_property $path_end slack] [path_levels $path_end] $start $end]
  }
}

# Count the leaf cells, flops and macros of each unit
foreach unit $units {
  set cell_count($unit) 0
  set flop_count($unit) 0
  set macro_count($unit) 0
  set unit_area($unit) 0.0
}
set flops [all_registers -cells]
foreach cell [get_cells -hierarchical *] {
  set path [split [get_full_name $cell] /]
  set unit [expr {[llength $path] > 1 ? [lindex $path 0] : "top"}]
  if {![info exists cell_count($unit)]} {
    continue
  }
  set ref [get_property $cell ref_name]
  if {![info exists ref_area($ref)]} {
    set lib_cell [lindex [get_lib_cells -quiet */$ref] 0]
    set ref_area($ref) [expr {$lib_cell == "" ? -1 : [get_property $lib_cell area]}]
  }
  if {$ref_area($ref) < 0} {
    continue
  }
  incr cell_count($unit)
  set unit_area($unit) [expr {$unit_area($unit) + $ref_area($ref)}]
  if {[string match "fake*" $ref]} {
    incr macro_count($unit)
  }
}
foreach cell $flops {
  set path [split [get_full_name $cell] /]
  set unit [expr {[llength $path] > 1 ? [lindex $path 0] : "top"}]
  if {[info exists flop_count($unit)]} {
    incr flop_count($unit)
  }
}
foreach unit $units {
  if {$cell_count($unit) > 0} {
    puts [format "cells %s %d flops %d macros %d area %.1f" $unit $cell_count($unit) \
      $flop_count($unit) $macro_count($unit) $unit_area($unit)]
  }
}

# Fail on a synthesized unit without cells. DN_UNITS names the units of a group
# run, and every other unit is a black box there.
set empty_units {}
set synthesized [expr {[info exists ::env(DN_UNITS)] && [string trim $::env(DN_UNITS)] ne "" ?
  $::env(DN_UNITS) : $::env(DN_ALL_UNITS)}]
foreach unit $synthesized {
  set instance u_[string range $unit 3 end]
  if {$unit ne "dn_slot" && (![info exists cell_count($instance)] || $cell_count($instance) == 0)} {
    puts "unit paths: FAIL: $unit has no cells in the netlist"
    lappend empty_units $unit
  }
}

# Report the worst endpoints of each unit, then of the output ports
foreach unit $units {
  puts "unit $unit: [llength $unit_pins($unit)] endpoints"
  if {[llength $unit_pins($unit)] == 0} {
    continue
  }
  report_ends $unit [find_timing_paths -path_delay max -to $unit_pins($unit) \
    -group_path_count $per_unit -endpoint_path_count 1 -sort_by_slack]
}
report_ends outputs [find_timing_paths -path_delay max -to [all_outputs] \
  -group_path_count $per_unit -endpoint_path_count 1 -sort_by_slack]

# Sort the start registers and macros by unit
foreach unit $units {
  set unit_starts($unit) {}
}
set starts [concat $flops [get_cells -hierarchical -filter "ref_name =~ fake*"]]
foreach cell $starts {
  set path [split [get_full_name $cell] /]
  set unit [expr {[llength $path] > 1 ? [lindex $path 0] : "top"}]
  if {[info exists unit_starts($unit)]} {
    lappend unit_starts($unit) $cell
  }
}

# Report the worst paths into each unit that start in another unit. A unit's own
# paths would hide them in the lists above.
set worst_between {}
foreach unit $units {
  if {[llength $unit_pins($unit)] == 0} {
    continue
  }
  set from {}
  foreach other $units {
    if {$other != $unit} {
      set from [concat $from $unit_starts($other)]
    }
  }
  if {[llength $from] == 0} {
    continue
  }
  set ends [find_timing_paths -path_delay max -from $from -to $unit_pins($unit) \
    -group_path_count $per_unit -endpoint_path_count 1 -sort_by_slack]
  report_ends "into_$unit" $ends

  # Keep the worst one as text, because the next search frees the path ends
  foreach path_end $ends {
    set slack [get_property $path_end slack]
    if {$worst_between == "" || $slack < [lindex $worst_between 0]} {
      set worst_between [list $slack [path_levels $path_end] \
        [get_full_name [get_property $path_end startpoint]] \
        [get_full_name [get_property $path_end endpoint]]]
    }
  }
}
if {$worst_between != ""} {
  puts [format "path between_units slack %.0f levels %d start %s end %s" {*}$worst_between]
}

# Report the worst path of every pair of units when asked, one search per pair
if {[info exists ::env(DN_UNIT_PAIRS)] && $::env(DN_UNIT_PAIRS) != ""} {
  foreach unit $units {
    if {[llength $unit_pins($unit)] == 0} {
      continue
    }
    foreach other $units {
      if {$other == $unit || [llength $unit_starts($other)] == 0} {
        continue
      }
      set ends [find_timing_paths -path_delay max -from $unit_starts($other) \
        -to $unit_pins($unit) -group_path_count 1 -endpoint_path_count 1]
      if {[llength $ends] == 0} {
        puts "pair $other to $unit: no path"
      } else {
        report_ends "${other}_to_$unit" $ends
      }
    }
  }
}
if {[llength $empty_units] > 0} {
  puts "unit paths: FAIL, [llength $empty_units] units without cells"
  exit 1
}
puts "unit paths: done"
