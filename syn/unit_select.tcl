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
