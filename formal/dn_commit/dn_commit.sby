[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 30

[engines]
smtbmc yices

[script]
# The cover search runs a 24-cycle validation, because one of 320 cycles puts the apply
# beyond the reach of the solver. The proof runs the full length.
prove: read_slang --top dn_commit_formal dn_pkg.sv dn_inv_pkg.sv dn_cfg_if.sv dn_commit_if.sv dn_stat_if.sv dn_abort_if.sv dn_cfg_axil.sv dn_cfg.sv dn_slot.sv dn_seq_est.sv dn_seq.sv dn_commit_formal.sv
cover: read_slang -G VAL_LENGTH=24 --top dn_commit_formal dn_pkg.sv dn_inv_pkg.sv dn_cfg_if.sv dn_commit_if.sv dn_stat_if.sv dn_abort_if.sv dn_cfg_axil.sv dn_cfg.sv dn_slot.sv dn_seq_est.sv dn_seq.sv dn_commit_formal.sv
prep -top dn_commit_formal

[files]
../../rtl/dn_pkg.sv
../../rtl/dn_inv_pkg.sv
../../rtl/dn_cfg_if.sv
../../rtl/dn_commit_if.sv
../../rtl/dn_stat_if.sv
../../rtl/dn_abort_if.sv
../../rtl/dn_cfg_axil.sv
../../rtl/dn_cfg.sv
../../rtl/dn_slot.sv
../../rtl/dn_seq_est.sv
../../rtl/dn_seq.sv
dn_commit_formal.sv
