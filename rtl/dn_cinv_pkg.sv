// Covariance inverter definitions

package dn_cinv_pkg;

  // Working widths: one complex L, V or Q entry, an exact dot product, a pivot
  localparam int CPX_W = 48;
  localparam int HALF_W = 24;
  localparam int ACC_W = 56;
  localparam int PIVOT_W = 46;

  // Shift of an accumulator before its multiply, up to this width
  localparam int PRE_W = 28;

  // Post-processing modes
  typedef enum logic [1:0] {
    POST_CHOL = 2'd0,
    POST_TRI  = 2'd1,
    POST_QCOL = 2'd2
  } dn_post_mode_e;

  // Round half away from zero by k bits, exact left shift for k <= 0
  function automatic logic signed [63:0] rhaz(input logic signed [63:0] x, input int k);
    logic [63:0] mag;
    logic [63:0] rounded;
    if (k <= 0) begin
      return x <<< (-k);
    end
    mag = x[63] ? 64'(-x) : 64'(x);
    if (k > 62) begin
      return '0;
    end
    rounded = (mag + (64'd1 << (k - 1))) >> k;
    return x[63] ? -$signed(rounded) : $signed(rounded);
  endfunction

  // Symmetric saturation to width bits
  function automatic logic signed [63:0] sat(input logic signed [63:0] x, input int width);
    logic signed [63:0] top;
    top = (64'sd1 <<< (width - 1)) - 64'sd1;
    if (x > top) begin
      return top;
    end
    if (x < -top) begin
      return -top;
    end
    return x;
  endfunction

  function automatic bit clamps(input logic signed [63:0] x, input int width);
    logic signed [63:0] top;
    top = (64'sd1 <<< (width - 1)) - 64'sd1;
    return x > top || x < -top;
  endfunction

  // Halves of a packed complex entry, I low. Each helper reads part of its operand.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic signed [HALF_W-1:0] re_of(input logic [CPX_W-1:0] v);
    return v[HALF_W-1:0];
  endfunction

  function automatic logic signed [HALF_W-1:0] im_of(input logic [CPX_W-1:0] v);
    return v[CPX_W-1:HALF_W];
  endfunction

  function automatic logic [CPX_W-1:0] pack(input logic signed [63:0] re,
                                            input logic signed [63:0] im);
    return {im[HALF_W-1:0], re[HALF_W-1:0]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
