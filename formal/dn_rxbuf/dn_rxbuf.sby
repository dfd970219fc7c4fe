[tasks]
prove_one
prove_two
cover

[options]
prove_one: mode prove
prove_one: depth 2
prove_two: mode prove
prove_two: depth 2
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
# Every property is proven by 2-induction, with no bound on the run, at one beat per RE
# (8 antennas, the layout build) and at two (32 antennas, the full build)
prove_one: read_slang -G NANT=8 --top dn_rxbuf_formal dn_pkg.sv dn_cfg_if.sv dn_stat_if.sv dn_abort_if.sv dn_deadline_if.sv dn_bank_if.sv dn_re_if.sv dn_ram_1p.sv dn_rx.sv dn_rxbuf_formal.sv
prove_two: read_slang -G NANT=32 --top dn_rxbuf_formal dn_pkg.sv dn_cfg_if.sv dn_stat_if.sv dn_abort_if.sv dn_deadline_if.sv dn_bank_if.sv dn_re_if.sv dn_ram_1p.sv dn_rx.sv dn_rxbuf_formal.sv
cover: read_slang -G NANT=32 --top dn_rxbuf_formal dn_pkg.sv dn_cfg_if.sv dn_stat_if.sv dn_abort_if.sv dn_deadline_if.sv dn_bank_if.sv dn_re_if.sv dn_ram_1p.sv dn_rx.sv dn_rxbuf_formal.sv
prep -flatten -top dn_rxbuf_formal

[files]
../../rtl/dn_pkg.sv
../../rtl/dn_cfg_if.sv
../../rtl/dn_stat_if.sv
../../rtl/dn_abort_if.sv
../../rtl/dn_deadline_if.sv
../../rtl/dn_bank_if.sv
../../rtl/dn_re_if.sv
../../rtl/dn_ram_1p.sv
../../rtl/dn_rx.sv
dn_rxbuf_formal.sv
