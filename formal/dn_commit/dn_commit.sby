[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 46

[engines]
smtbmc yices

[script]
read_slang --top dn_commit_formal dn_pkg.sv dn_cfg_if.sv dn_commit_if.sv dn_stat_if.sv dn_abort_if.sv dn_cfg_axil.sv dn_cfg.sv dn_slot.sv dn_seq.sv dn_commit_formal.sv
prep -top dn_commit_formal

[files]
../../rtl/dn_pkg.sv
../../rtl/dn_cfg_if.sv
../../rtl/dn_commit_if.sv
../../rtl/dn_stat_if.sv
../../rtl/dn_abort_if.sv
../../rtl/dn_cfg_axil.sv
../../rtl/dn_cfg.sv
../../rtl/dn_slot.sv
../../rtl/dn_seq.sv
dn_commit_formal.sv
