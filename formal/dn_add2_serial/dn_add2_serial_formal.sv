// Serial adder operand index properties

module dn_add2_serial_formal #(
    parameter int NOP = 3,
    parameter int NCOMP = 8,
    parameter int OPERAND_W = 2,
    parameter int COMPONENT_W = 3
) (
    input logic clk,
    input logic rst_n,
    input logic [OPERAND_W-1:0] operand,
    input logic [COMPONENT_W-1:0] component
);

  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  // Start in reset
  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // Check from the cycle after the first reset on, also through later resets. Before the
  // first reset the operand index holds any value, and no valid flag is set yet.
  p_operand_range :
  assert property (@(posedge clk) !started_q || (int'(operand) < NOP));

  // Reachability
  c_last_operand :
  cover property (@(posedge clk) started_q && rst_n && (operand == OPERAND_W'(NOP - 1)));

  c_last_phase :
  cover property (@(posedge clk) started_q && rst_n && (operand == OPERAND_W'(NOP - 1))
      && (component == COMPONENT_W'(NCOMP - 1)));

endmodule
