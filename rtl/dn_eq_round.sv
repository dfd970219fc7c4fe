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
  localparam logic [MAG_W-1:0] MAG_MAX = '1;

  // Split sign and magnitude
  logic sign_1;
  logic [ACC_W-1:0] mag_1;
  logic signed [SHIFT_W-1:0] shift_1;

  always_ff @(posedge clk) begin
    sign_1  <= acc[ACC_W-1];
    mag_1   <= acc[ACC_W-1] ? ACC_W'(-acc) : ACC_W'(acc);
    shift_1 <= shift;
  end

  // Add the rounding half, or shift left for a negative shift
  logic right_1;
  logic [ACC_W:0] half_1;
  logic [ACC_W+MAG_W:0] left_wide_1;
  logic [SHIFT_W-1:0] left_amount_1;

  assign right_1 = (shift_1 > 0);
  assign left_amount_1 = SHIFT_W'(-shift_1);

  always_comb begin
    half_1 = '0;
    if (right_1 && (shift_1 <= SHIFT_W'(ACC_W + 1))) begin
      half_1[shift_1-1] = 1'b1;
    end
    left_wide_1 = (ACC_W + MAG_W + 1)'(mag_1) << left_amount_1[3:0];
  end

  logic sign_2;
  logic right_2;
  logic [ACC_W:0] sum_2;
  logic [SHIFT_W-1:0] shift_2;
  logic left_over_2;
  logic [MAG_W-1:0] left_2;

  always_ff @(posedge clk) begin
    sign_2 <= sign_1;
    right_2 <= right_1;
    sum_2 <= {1'b0, mag_1} + half_1;
    shift_2 <= shift_1;
    left_over_2 <= (mag_1 != '0)
        && ((left_amount_1 >= SHIFT_W'(MAG_W + 1)) || (left_wide_1[ACC_W+MAG_W:MAG_W] != '0));
    left_2 <= left_wide_1[MAG_W-1:0];
  end

  // Shift right and saturate
  logic [ACC_W:0] right_val_2;
  assign right_val_2 = (shift_2 > SHIFT_W'(ACC_W)) ? '0 : (sum_2 >> shift_2);

  logic sign_3;
  logic [MAG_W-1:0] mag_3;

  always_ff @(posedge clk) begin
    sign_3 <= sign_2;
    if (right_2) begin
      mag_3 <= (right_val_2 > (ACC_W + 1)'(MAG_MAX)) ? MAG_MAX : right_val_2[MAG_W-1:0];
    end else begin
      mag_3 <= left_over_2 ? MAG_MAX : left_2;
    end
  end

  // Restore the sign
  always_ff @(posedge clk) begin
    result <= sign_3 ? -OUT_W'(mag_3) : OUT_W'(mag_3);
  end

endmodule
