// Equalizer output rounding

module dn_eq_round
  import dn_pkg::*;
#(
    parameter int ACC_W   = 40,
    parameter int SHIFT_W = 10
) (
    input  logic                      clk,
    input  logic signed [  ACC_W-1:0] acc,
    input  logic signed [SHIFT_W-1:0] shift,
    output logic signed [  OUT_W-1:0] result
);

  localparam int MAG_W = OUT_W - 1;
  localparam int WIDE_W = ACC_W + 1 + OUT_W;
  localparam int AMOUNT_W = $clog2(WIDE_W);
  localparam logic signed [OUT_W-1:0] OUT_MAX = OUT_W'(2 ** MAG_W - 1);
  localparam logic signed [SHIFT_W-1:0] RIGHT_LIMIT = SHIFT_W'(ACC_W);
  localparam logic signed [SHIFT_W-1:0] LEFT_LIMIT = -SHIFT_W'(OUT_W);

  // Add the rounding offset of a right shift
  // Adding 2^(s-1) - 1, and one more unless the value is negative, makes the arithmetic
  // shift below round half away from zero on the two's complement value.
  logic right;
  logic far_left;
  logic [ACC_W-1:0] offset;
  logic carry;

  assign right = shift > 0;
  assign far_left = shift < LEFT_LIMIT;
  assign carry = right && !acc[ACC_W-1];

  always_comb begin
    for (int i = 0; i < ACC_W; i++) begin
      offset[i] = right && ($signed(SHIFT_W'(i + 1)) < shift);
    end
  end

  logic signed [ACC_W:0] sum_1;
  logic [AMOUNT_W-1:0] amount_1;
  logic sign_1;
  logic zero_1;
  logic over_1;

  always_ff @(posedge clk) begin
    sum_1 <= (ACC_W + 1)'(acc) + (ACC_W + 1)'(offset) + (ACC_W + 1)'(carry);
    amount_1 <= far_left ? '0 : AMOUNT_W'(shift - LEFT_LIMIT);
    sign_1 <= acc[ACC_W-1];
    zero_1 <= shift > RIGHT_LIMIT;
    over_1 <= far_left && (acc != '0);
  end

  // Shift the sum placed above OUT_W zero bits, which also covers left shifts up to OUT_W
  logic signed [WIDE_W-1:0] wide;
  logic fits;

  assign wide = $signed({sum_1, OUT_W'(0)}) >>> amount_1;
  assign fits = (wide[WIDE_W-1:MAG_W] == '0)
      || ((wide[WIDE_W-1:MAG_W] == '1) && (wide[MAG_W-1:0] != '0));

  logic [OUT_W-1:0] low_2;
  logic sign_2;
  logic zero_2;
  logic over_2;

  always_ff @(posedge clk) begin
    low_2  <= wide[OUT_W-1:0];
    sign_2 <= sign_1;
    zero_2 <= zero_1;
    over_2 <= over_1 || !fits;
  end

  // Saturate symmetrically
  always_ff @(posedge clk) begin
    if (zero_2) begin
      result <= '0;
    end else if (over_2) begin
      result <= sign_2 ? -OUT_MAX : OUT_MAX;
    end else begin
      result <= low_2;
    end
  end

endmodule
