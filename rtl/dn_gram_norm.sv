// Gram entry rounding and saturation

module dn_gram_norm
  import dn_pkg::*;
#(
    parameter int IN_W = 64,
    parameter int SHIFT_W = 7
) (
    input logic clk,

    input  logic signed [   IN_W-1:0] in_x,
    input  logic signed [SHIFT_W-1:0] in_shift,
    output logic signed [ MANT_W-1:0] out_y
);

  localparam logic [MANT_W-1:0] FULL_SCALE = MANT_W'((2 ** (MANT_W - 1)) - 1);
  localparam int LSH_W = SHIFT_W - 1;

  logic sign_1;
  logic [IN_W-1:0] mag_1;
  logic right_1;
  logic [LSH_W-1:0] amount_1;
  logic sign_2;
  logic over_2;
  logic [MANT_W-1:0] half_2;
  logic sign_3;
  logic [MANT_W-1:0] mag_3;
  logic [IN_W:0] scaled;
  logic [MANT_W-1:0] raised;
  logic left_over;

  // Take the magnitude and split the shift into its direction and size
  always_ff @(posedge clk) begin
    sign_1   <= in_x[IN_W-1];
    mag_1    <= in_x[IN_W-1] ? IN_W'(-in_x) : IN_W'(in_x);
    right_1  <= !in_shift[SHIFT_W-1];
    amount_1 <= in_shift[SHIFT_W-1] ? LSH_W'(-in_shift) : LSH_W'(in_shift);
  end

  // Shift to half-LSB precision so that rounding is one increment
  assign scaled = {mag_1, 1'b0} >> amount_1;

  // A left shift is exact, and saturates once the magnitude reaches 2^(23 - amount)
  assign raised = MANT_W'({mag_1, 1'b0} << amount_1);
  assign left_over = (int'(amount_1) >= MANT_W - 1) ? (mag_1 != '0) :
      ((mag_1 >> (LSH_W'(MANT_W - 1) - amount_1)) != '0);

  always_ff @(posedge clk) begin
    sign_2 <= sign_1;
    if (right_1) begin
      over_2 <= (scaled[IN_W:MANT_W] != '0) || (&scaled[MANT_W-1:0]);
      half_2 <= scaled[MANT_W-1:0];
    end else begin
      over_2 <= left_over;
      half_2 <= raised;
    end
  end

  // Round half away from zero, then saturate
  always_ff @(posedge clk) begin
    sign_3 <= sign_2;
    mag_3  <= over_2 ? FULL_SCALE : MANT_W'(half_2[MANT_W-1:1]) + MANT_W'(half_2[0]);
  end

  // Restore the sign
  always_ff @(posedge clk) begin
    out_y <= sign_3 ? -$signed(mag_3) : $signed(mag_3);
  end

endmodule
