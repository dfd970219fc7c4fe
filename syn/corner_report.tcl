# Layout figures per corner

set report_file $::env(REPORTS_DIR)/6_corners.rpt
set report [open $report_file w]
set block [ord::get_db_block]

# Count the cells, leaving out taps and fillers
set physical_only [find_physical_only_masters]
set cell_count 0
foreach inst [$block getInsts] {
  if {[lsearch -exact $physical_only [[$inst getMaster] getName]] < 0} {
    incr cell_count
  }
}
puts $report "cells $cell_count"

# Measure the core area in square micrometers
set core [$block getCoreArea]
set dbu [$block getDbUnitsPerMicron]
puts $report [format "core_area %.1f" \
  [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]]

# Count the signal nets and those with more than one pin but no wire
set signal_nets 0
set unrouted_nets 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted_nets
  }
}
puts $report "nets $signal_nets"
puts $report "unrouted_nets $unrouted_nets"

# Read the parasitics again for each corner. Read once, they load every BC driver with the
# smaller input pin capacitances of the WC libraries.
foreach name $::env(CORNERS) {
  read_spef -corner $name $::env(RESULTS_DIR)/6_final.spef
}

# Give the worst setup and hold slack of each corner in picoseconds
foreach name $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -path_delay $delay -scenes $name \
      -group_path_count 1 -sort_by_slack]
    if {[llength $paths] == 0} {
      puts $report "slack $name $check none"
      continue
    }
    set slack [get_property [lindex $paths 0] slack]
    puts $report [format "slack %s %s %.1f" $name $check $slack]
  }
}
close $report
puts "corner report: $report_file"
