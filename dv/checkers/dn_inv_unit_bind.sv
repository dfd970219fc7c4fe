// Inverter arithmetic unit checker bindings

bind dn_inv2 dn_inv_unit_chk #(
    .NAME   ("dn_inv2"),
    .SPACING(INV_II),
    .LAT    (dn_inv_pkg::inv2_lat(INV_II))
) u_inv2_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .out_valid(out_valid)
);

bind dn_mul2 dn_inv_unit_chk #(
    .NAME   ("dn_mul2"),
    .SPACING(INV_II),
    .LAT    (dn_inv_pkg::mul2_lat(INV_II))
) u_mul2_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .out_valid(out_valid)
);

bind dn_add2 dn_inv_unit_chk #(
    .NAME   ("dn_add2"),
    .SPACING(INV_II),
    .LAT    (dn_inv_pkg::add2_lat(INV_II))
) u_add2_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .out_valid(out_valid)
);
