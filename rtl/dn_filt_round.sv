// Filter rounding and saturation

module dn_filt_round #(
    parameter int COUNT = 4,
    parameter int IN_W = 44,
    parameter int OUT_W = 24,
    parameter int SHIFT_W = 8
) (
    input  logic                          clk,
    input  logic [COUNT-1:0][   IN_W-1:0] in_value,
    input  logic [COUNT-1:0][SHIFT_W-1:0] in_shift,
    output logic [COUNT-1:0][  OUT_W-1:0] out_value
);

  localparam int MAG_W = (IN_W > OUT_W) ? IN_W : OUT_W;
  localparam logic [MAG_W-1:0] LIMIT = MAG_W'((2 ** (OUT_W - 1)) - 1);

  logic [COUNT-1:0][MAG_W-1:0] scaled_q;
  logic [COUNT-1:0] right_q;
  logic [COUNT-1:0] negative_q;

  // Shift the magnitude, keeping one bit below the result for rounding
  always_ff @(posedge clk) begin
    for (int i = 0; i < COUNT; i++) begin
      logic signed [IN_W-1:0] value;
      logic signed [SHIFT_W-1:0] shift;
      logic [MAG_W-1:0] magnitude;
      value = $signed(in_value[i]);
      shift = $signed(in_shift[i]);
      magnitude = value[IN_W-1] ? MAG_W'($unsigned(-value)) : MAG_W'($unsigned(value));
      negative_q[i] <= value[IN_W-1];
      if (shift > 0) begin
        right_q[i]  <= 1'b1;
        scaled_q[i] <= magnitude >> (shift - SHIFT_W'(1));
      end else begin
        right_q[i]  <= 1'b0;
        scaled_q[i] <= magnitude << (-shift);
      end
    end
  end

  // Round half away from zero, saturate, restore the sign
  always_ff @(posedge clk) begin
    for (int i = 0; i < COUNT; i++) begin
      logic [MAG_W-1:0] rounded;
      rounded = right_q[i] ? ((scaled_q[i] + MAG_W'(1)) >> 1) : scaled_q[i];
      if (rounded > LIMIT) begin
        rounded = LIMIT;
      end
      out_value[i] <= negative_q[i] ? OUT_W'(-rounded) : OUT_W'(rounded);
    end
  end

endmodule
