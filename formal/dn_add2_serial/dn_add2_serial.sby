[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 30

[engines]
smtbmc yices

[script]
# dn_add2_serial has no parameters and is built only from INV_II = 64 on, which is the layout
# size alone, so one proof covers both of its instances there. Its inputs are left free.
read_slang --top dn_add2_serial dn_pkg.sv dn_inv_pkg.sv dn_inv_snorm.sv dn_add2_serial.sv dn_add2_serial_formal.sv dn_add2_serial_bind.sv
prep -flatten -top dn_add2_serial

[files]
../../rtl/dn_pkg.sv
../../rtl/dn_inv_pkg.sv
../../rtl/dn_inv_snorm.sv
../../rtl/dn_add2_serial.sv
dn_add2_serial_formal.sv
dn_add2_serial_bind.sv
