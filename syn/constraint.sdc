# Dunite-MMSE timing constraints

current_design dn_top

# Clock, 333 MHz (ASAP7 units are picoseconds)
set clk_period 3000
create_clock -name clk -period $clk_period [get_ports clk]

# Port delays, with a maximum for setup and a minimum for hold
set io_max [expr {$clk_period * 0.2}]
set io_min 50
set data_inputs [all_inputs -no_clocks]

# Time the ports from the clock pin of one of the design's own flops. After
# clock tree synthesis the port delays then start from the propagated clock
# latency, as they would from a neighbouring flop on the same tree. Without
# it the clock tree latency counts against the 50 ps minimum input delay, and
# hold repair pads every short path from an input. The skew between that flop
# and the others still counts.
set io_ref {}
set registers [all_registers -edge_triggered -clock_pins]
if {[llength $registers] > 0} {
  set io_ref [list -reference_pin [lindex $registers 0]]
}
set_input_delay -max $io_max -clock clk {*}$io_ref $data_inputs
set_input_delay -min $io_min -clock clk {*}$io_ref $data_inputs
set_output_delay -max $io_max -clock clk {*}$io_ref [all_outputs]
set_output_delay -min $io_min -clock clk {*}$io_ref [all_outputs]

# The reset input fans out to every control flop with no buffer tree until
# placement, so it is timed only in the layout run (DN_TIME_RESET is set there).
if {![info exists ::env(DN_TIME_RESET)]} {
  set_false_path -from [get_ports rst_n]
}
