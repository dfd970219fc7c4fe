# Unit selection for unit runs

# Turn every unit not selected into a black box. The frontend cannot do this
# itself, because the units have interface ports. The hierarchy step needs a
# cost on every black box, so each gets a nominal one.
foreach unit $::env(DN_BLACKBOX_UNITS) {
  puts "unit run: $unit left as a black box"
  blackbox "$unit\$*"
  setattr -mod -set gate_cost_equivalent 1 "=$unit\$*"
}
hierarchy -top $::env(DESIGN_NAME)

# Make the unit of a layout run the top. Its elaborated module has flat ports
# where the RTL has interfaces, and it takes the design name so that every
# later step of the flow finds it.
if {[info exists ::env(DN_PNR_UNIT)] && $::env(DN_PNR_UNIT) ne ""} {
  set unit_modules [string trim [tee -q -s result.string select -list-mod "$::env(DN_PNR_UNIT)\$*"]]
  if {[llength $unit_modules] != 1} {
    error "unit run: expected one module for $::env(DN_PNR_UNIT), found [llength $unit_modules]"
  }
  set unit_module [lindex $unit_modules 0]
  puts "unit run: $unit_module laid out as $::env(DESIGN_NAME)"
  hierarchy -top $unit_module
  # Call rename through yosys, because the Tcl command of that name renames procedures
  yosys rename $unit_module $::env(DESIGN_NAME)
  hierarchy -check -top $::env(DESIGN_NAME)
}
