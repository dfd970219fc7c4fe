# Equivalence of one part against an earlier revision

# Elaborate the whole design as the layout flow does. syn/equiv/equiv.sh fills in the
# top-level parameters and the elaborated module of the part.
[gold]
read_slang -D SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions -F gold/dn_rtl.f --top dn_top @PARAMS@

[gate]
read_slang -D SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions -F gate/dn_rtl.f --top dn_top @PARAMS@

# Keep the part, with its instance parameters, and flatten it. The RAM wrappers stay black
# boxes, so their inputs are compared and their outputs are cut points. The run script checks
# that both revisions hold the same wrapper.
[script]
hierarchy -top @MODULE@
rename @MODULE@ part
blackbox dn_ram_1r1w$*
flatten
prep -top part
check -assert

# Map the small arrays of the part to flops. An out-of-range read (opnd_q[3] in
# dn_add2_serial) is left undriven, and eqy turns it into x, which is what it reads in the RTL.
memory_map
opt -keepdc -fast

# Aliased nets, such as a register that is also a field of a struct, must stay one net. With
# the default buffers between them, eqy cuts the aliases apart and equal logic fails to prove.
[options]
insbuf off

# Plain SAT proves most partitions in about a second. It times out on the multipliers of
# dn_filt_mac, and abc pdr proves those.
[strategy sat]
use sat
depth 5
timeout 20

[strategy pdr]
use sby
engine abc pdr
timeout 1800
