// Serial adder checker binding

bind dn_add2_serial dn_add2_serial_chk #(
    .NOP      (NOP),
    .OPERAND_W($bits(op_q))
) u_add2_serial_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .operand(op_q)
);
