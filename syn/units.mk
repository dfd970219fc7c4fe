# Units of dn_top

# Every unit instance of rtl/dn_top.sv, as dn_<name> for instance u_<name>. The flow
# black-boxes, reports and models units by this list, and make synth, make synth-layout
# and make synth-top stop when it differs from the instances of rtl/dn_top.sv.
DN_ALL_UNITS := dn_cfg dn_slot dn_seq dn_hin dn_cinv dn_wht dn_gram dn_inv dn_filt dn_wbank dn_rx dn_eq dn_out
