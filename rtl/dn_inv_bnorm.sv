// Block normalization to 24-bit mantissas

module dn_inv_bnorm #(
    parameter int IN_W = 50,
    parameter int N = 8,
    parameter int OUT_W = 24,
    parameter int SH_W = 8,
    localparam int MAG_W = IN_W
) (
    input  logic                              clk,
    input  logic        [   N-1:0][ IN_W-1:0] in_val,
    output logic        [   N-1:0][OUT_W-1:0] out_val,
    output logic signed [SH_W-1:0]            out_shift,
    output logic                              out_zero
);

  localparam int Y_W = OUT_W + 1;
  localparam logic [OUT_W-1:0] FULL_SCALE = {1'b0, {(OUT_W - 1) {1'b1}}};

  logic [N-1:0][MAG_W-1:0] mag_q;
  logic [N-1:0] neg_q;
  logic signed [SH_W-1:0] shift_q;
  logic zero_q;
  logic [N-1:0][Y_W-1:0] y_q;
  logic [N-1:0] neg2_q;
  logic signed [SH_W-1:0] shift2_q;
  logic zero2_q;

  function automatic logic [SH_W-1:0] bitlen(input logic [MAG_W-1:0] v);
    logic [SH_W-1:0] n;
    n = '0;
    for (int b = 0; b < MAG_W; b++) begin
      if (v[b]) begin
        n = SH_W'(b + 1);
      end
    end
    return n;
  endfunction

  // Take magnitudes and find the shift from the widest of them
  always_ff @(posedge clk) begin
    logic [N-1:0][MAG_W-1:0] mag;
    logic [MAG_W-1:0] any;
    any = '0;
    for (int i = 0; i < N; i++) begin
      mag[i] = in_val[i][IN_W-1] ? MAG_W'(-in_val[i]) : in_val[i];
      any |= mag[i];
      neg_q[i] <= in_val[i][IN_W-1];
    end
    mag_q   <= mag;
    zero_q  <= (any == '0);
    shift_q <= (any == '0) ? '0 : $signed(bitlen(any)) - SH_W'(OUT_W - 1);
  end

  // Shift, keeping one bit below the result for rounding
  always_ff @(posedge clk) begin
    for (int i = 0; i < N; i++) begin
      if (shift_q > 0) begin
        y_q[i] <= Y_W'(mag_q[i] >> (shift_q - 1));
      end else begin
        y_q[i] <= Y_W'(mag_q[i] << (1 - shift_q));
      end
    end
    neg2_q   <= neg_q;
    shift2_q <= shift_q;
    zero2_q  <= zero_q;
  end

  // Round half away from zero, saturate, restore the sign
  always_ff @(posedge clk) begin
    for (int i = 0; i < N; i++) begin
      logic [  Y_W-1:0] r;
      logic [OUT_W-1:0] m;
      r = (y_q[i] + Y_W'(1)) >> 1;
      m = (r > Y_W'(FULL_SCALE)) ? FULL_SCALE : r[OUT_W-1:0];
      out_val[i] <= neg2_q[i] ? -m : m;
    end
    out_shift <= shift2_q;
    out_zero  <= zero2_q;
  end

endmodule
