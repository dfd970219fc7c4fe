// Waivers for Verilator in test builds

`verilator_config

// Unit benches
lint_off -rule UNUSEDSIGNAL -file "*rtl/dn_*_if.sv"  // A unit bench connects one side of each interface, so the other modports stay unused. make lint checks the whole design with every side connected.
lint_off -rule UNDRIVEN -file "*rtl/dn_*_if.sv"  // A unit bench connects one side of each interface, so the other modports stay undriven. make lint checks the whole design with every side connected.
lint_off -rule UNUSEDPARAM -file "*rtl/dn_*_if.sv"  // Interface parameters serve modports that a unit bench leaves unconnected.

// Testbench idioms
lint_off -rule PROCASSINIT -file "*dv/*"  // Bench variables take a declaration value and are then driven procedurally. Nothing in the RTL relies on an initial value.
