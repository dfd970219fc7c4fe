// Serial adder operand index check

module dn_add2_serial_chk #(
    parameter int NOP = 3,
    parameter int OPERAND_W = 2
) (
    input logic clk,
    input logic rst_n,
    input logic [OPERAND_W-1:0] operand
);

  // Keep the operand index inside the operand arrays
  a_operand_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(operand) < NOP)
  else $error("dn_add2_serial: operand index %0d, only %0d operands", operand, NOP);

  // Reach the last operand
  c_last_operand :
  cover property (@(posedge clk) disable iff (!rst_n) operand == OPERAND_W'(NOP - 1));

endmodule
