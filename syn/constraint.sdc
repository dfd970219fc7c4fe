# Dunite-MMSE timing constraints

current_design dn_top

# Clock, 333 MHz (ASAP7 units are picoseconds)
set clk_period 3000
create_clock -name clk -period $clk_period [get_ports clk]

# Port delays, with a maximum for setup and a minimum for hold
set io_max [expr {$clk_period * 0.2}]
set io_min 50
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $io_max -clock clk $data_inputs
set_input_delay -min $io_min -clock clk $data_inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]

# The reset input fans out to every control flop with no buffer tree until
# placement, so it is timed only in the layout run (DN_TIME_RESET is set there).
if {![info exists ::env(DN_TIME_RESET)]} {
  set_false_path -from [get_ports rst_n]
}
