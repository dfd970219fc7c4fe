# Timing model of one unit

source [file join [file dirname [info script]] sta_procs.tcl]

set unit $::env(DN_UNIT)
set model $::env(DN_MODEL)
set ports [file rootname $model].ports
set cell_name "$unit\$dn_top.u_[string range $unit 3 end]"
set failures 0

proc fail {message} {
  global unit failures
  puts "synth-top: $unit FAIL: $message"
  incr failures
}

# Read the group netlist and link the unit's elaborated module as the top
foreach lib $::env(DN_LIBS) {
  read_liberty $lib
}
set start_time [clock seconds]
set link_lines [link_netlist $cell_name \
  "synth-top: $unit FAIL: no module $cell_name in $::env(DN_NETLIST)"]

# Check the link report. A black box inside the unit would hide its paths.
foreach line $link_lines {
  if {[regexp {^Warning 198: .* Creating black box for (\S+)\.$} $line -> instance]} {
    fail "black box $instance inside the unit"
  } else {
    fail "unparsed link line: $line"
  }
}

set cells [llength [get_cells -hierarchical *]]
puts "synth-top: $unit linked as $cell_name, $cells instances,\
  [llength [all_inputs]] input and [llength [all_outputs]] output bits"

# Extract the model at the flow's clock period. The port delays of the
# design constraints do not matter here, because write_timing_model sets them
# aside, and rst_n stays timed, because a false path would drop its checks
# from the model and with them the abort path through weight_rst_n.
create_clock -name clk -period $::env(DN_PERIOD) [get_ports clk]
write_timing_model -library_name ${unit}_model -cell_name $cell_name $model.partial
puts "synth-top: $unit model extracted after [expr {[clock seconds] - $start_time}] s"

# List the outputs that hold a constant. They have no arc in the model, so
# the top level must not count them as unclocked.
set ports_file [open $ports.partial w]
set ties 0
foreach port [all_outputs] {
  set net [get_nets -quiet [get_full_name $port]]
  if {$net eq ""} {
    fail "output [get_full_name $port] is not connected"
    continue
  }
  foreach driver [get_pins -quiet -of_objects $net -filter "direction == output"] {
    set value [sta::pin_sim_logic_value $driver]
    if {$value eq "0" || $value eq "1"} {
      puts $ports_file "tie [get_full_name $port] $value"
      incr ties
    }
  }
}

# Note the register behind each clocked output, for the start of a path at
# the top level
set_output_delay 0 -clock clk [all_outputs]
set outputs [llength [all_outputs]]
set clocked 0
foreach path_end [find_timing_paths -path_delay max -to [all_outputs] \
    -group_path_count $outputs -endpoint_path_count 1] {
  puts $ports_file [format "output %s start %s levels %d arrival %.0f" \
    [get_full_name [get_property $path_end endpoint]] \
    [get_full_name [get_property $path_end startpoint]] \
    [path_levels $path_end] [expr {$::env(DN_PERIOD) - [get_property $path_end slack]}]]
  incr clocked
}
close $ports_file
puts "synth-top: $unit $clocked clocked and $ties tied outputs of $outputs"

# Keep the model only when every check passed, so that make finds no model
# of a failed run
if {$failures > 0} {
  puts "synth-top: $unit model FAIL, $failures problems"
  exit 1
}
file rename -force $ports.partial $ports
file rename -force $model.partial $model
puts "synth-top: $unit model written to $model in [expr {[clock seconds] - $start_time}] s"
