[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang --top dn_abort_formal dn_pkg.sv dn_cfg_if.sv dn_commit_if.sv dn_stat_if.sv dn_abort_if.sv dn_wbank_wr_if.sv dn_bank_if.sv dn_ram_1p.sv dn_slot.sv dn_wbank.sv dn_abort_formal.sv
prep -flatten -top dn_abort_formal

[files]
../../rtl/dn_pkg.sv
../../rtl/dn_cfg_if.sv
../../rtl/dn_commit_if.sv
../../rtl/dn_stat_if.sv
../../rtl/dn_abort_if.sv
../../rtl/dn_wbank_wr_if.sv
../../rtl/dn_bank_if.sv
../../rtl/dn_ram_1p.sv
../../rtl/dn_slot.sv
../../rtl/dn_wbank.sv
dn_abort_formal.sv
