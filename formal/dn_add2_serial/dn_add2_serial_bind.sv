// Serial adder property binding

// op_q is the only variable index into opnd_q, dist_q, used_q and neg_q
bind dn_add2_serial dn_add2_serial_formal #(
    .NOP        (NOP),
    .NCOMP      (NCOMP),
    .OPERAND_W  ($bits(op_q)),
    .COMPONENT_W($bits(comp_q))
) u_formal (
    .clk      (clk),
    .rst_n    (rst_n),
    .operand  (op_q),
    .component(comp_q)
);
