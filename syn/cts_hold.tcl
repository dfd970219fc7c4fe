# Port hold after clock tree synthesis

# Build the clock tree of a placed run, without timing repair
source $::env(SCRIPTS_DIR)/load.tcl
load_design 3_place.odb 3_place.sdc
set_dont_use $::env(DONT_USE_CELLS)
repair_clock_inverters
clock_tree_synthesis -sink_clustering_enable -repair_clock_nets
estimate_parasitics -placement
report_clock_latency

# Count the hold violations per corner, and those that start at an input
proc report_hold {label} {
  foreach corner $::env(CORNERS) {
    set paths [find_timing_paths -path_delay min -scenes $corner \
      -group_path_count 1000000 -endpoint_path_count 1 -slack_max 0]
    set from_inputs 0
    foreach path $paths {
      if {[get_property [get_property $path startpoint] direction] eq "input"} {
        incr from_inputs
      }
    }
    set worst none
    if {[llength $paths] > 0} {
      set worst [format %.1f [get_property [lindex $paths 0] slack]]
    }
    puts "cts hold: $label $corner endpoints [llength $paths] from_inputs $from_inputs worst $worst"
  }
}

# Set the port delays of constraint.sdc, from the ideal clock edge or from a flop clock pin
proc set_port_delays {reference} {
  set data_inputs [all_inputs -no_clocks]
  set_input_delay -max 600 -clock clk {*}$reference $data_inputs
  set_input_delay -min 50 -clock clk {*}$reference $data_inputs
  set_output_delay -max 600 -clock clk {*}$reference [all_outputs]
  set_output_delay -min 50 -clock clk {*}$reference [all_outputs]
}

set_port_delays {}
report_hold ideal_edge

set reference_pin [lindex [all_registers -edge_triggered -clock_pins] 0]
puts "cts hold: reference pin [get_full_name $reference_pin]"
set_port_delays [list -reference_pin $reference_pin]
report_hold reference_pin
report_worst_slack -max
report_worst_slack -min
