# Equivalence of one part against an earlier revision

# Elaborate the whole design as the layout flow does. syn/equiv/equiv.sh fills in the
# top-level parameters and the elaborated module of the part.
[gold]
read_slang -D SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions -F @GOLD_DIR@/dn_rtl.f --top dn_top @GOLD_PARAMS@

[gate]
read_slang -D SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions -F gate/dn_rtl.f --top dn_top @GATE_PARAMS@

# Keep the part, with its instance parameters, and flatten it. The RAM wrappers stay black
# boxes, so their inputs are compared and their outputs are cut points. The run script checks
# that both revisions hold the same wrappers.
[script]
hierarchy -top @MODULE@
rename @MODULE@ part
blackbox dn_ram_1r1w$* dn_ram_1p$*
flatten
prep -top part
check -assert

# Map the small arrays of the part to flops. An out-of-range read (opnd_q[3] in
# dn_add2_serial, which formal/dn_add2_serial proves unreachable) is left undriven. eqy makes it x,
# as the language does, and an x in the gold is a don't-care.
memory_map
opt -keepdc -fast

# Match only ports and registers, keep each register output on its register, and drive every
# output port through a kept buffer. An output port can be a plain copy of a register in one
# revision and logic in the other (hstore_beat of count_q in dn_filt_pass1). Without the buffer
# eqy merges the two names, or cuts the register feedback at the port, and the proof is wrong or
# fails.
rename -hide w:* x:* %d t:$*dff* %x:+[Q] t:$*dff* %d %d
setattr -set keep 1 t:$*dff* %x:+[Q] t:$*dff* %d
insbuf o:*
setattr -set keep 1 t:$_BUF_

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
