[tasks]
order
bound
cover

[options]
order: mode bmc
order: depth 20
bound: mode bmc
bound: depth 20
cover: mode cover
cover: depth 24

[engines]
order: abc bmc3
bound: abc bmc3
cover: smtbmc yices

[script]
# Both checks are bounded at 20 cycles after reset, which fills the 12-RE buffer and
# releases REs late. An unbounded PDR run did not finish in ten minutes.
order: read_slang -G CHECK_BOUND=0 --top dn_rxbuf_formal dn_pkg.sv dn_cfg_if.sv dn_stat_if.sv dn_abort_if.sv dn_deadline_if.sv dn_bank_if.sv dn_re_if.sv dn_ram_1p.sv dn_rx.sv dn_rxbuf_formal.sv
bound: read_slang -G CHECK_ORDER=0 --top dn_rxbuf_formal dn_pkg.sv dn_cfg_if.sv dn_stat_if.sv dn_abort_if.sv dn_deadline_if.sv dn_bank_if.sv dn_re_if.sv dn_ram_1p.sv dn_rx.sv dn_rxbuf_formal.sv
cover: read_slang --top dn_rxbuf_formal dn_pkg.sv dn_cfg_if.sv dn_stat_if.sv dn_abort_if.sv dn_deadline_if.sv dn_bank_if.sv dn_re_if.sv dn_ram_1p.sv dn_rx.sv dn_rxbuf_formal.sv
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
