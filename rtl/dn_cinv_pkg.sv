// Covariance inverter definitions

package dn_cinv_pkg;

  // Working widths: one complex L, V or Q entry, an exact dot product, a pivot
  localparam int CPX_W = 48;
  localparam int HALF_W = 24;
  localparam int ACC_W = 56;
  localparam int PIVOT_W = 46;

  // Shift of an accumulator before its multiply, up to this width
  localparam int PRE_W = 28;

  // Lane index of any build
  localparam int LANE_W = 5;

  // Operands of one sweep
  typedef struct packed {
    logic word_v;
    logic scalar_v;
    logic [LANE_W-1:0] lane;
    logic conj_word;
    logic conj_scalar;
    logic own;
    logic neg;
    logic init_x;
  } dn_sweep_cfg_t;

  // Post-processing modes
  typedef enum logic [1:0] {
    POST_CHOL = 2'd0,
    POST_TRI  = 2'd1,
    POST_QCOL = 2'd2
  } dn_post_mode_e;

  // Round half away from zero by k bits, exact left shift for k <= 0. A negative x takes one less
  // in its bias, which rounds its ties away from zero with a single add.
  function automatic logic signed [63:0] rhaz(input logic signed [63:0] x, input int k);
    logic signed [63:0] bias;
    if (k <= 0) begin
      return x <<< (-k);
    end
    if (k > 62) begin
      return '0;
    end
    bias = (64'sd1 <<< (k - 1)) - (x[63] ? 64'sd1 : 64'sd0);
    return (x + bias) >>> k;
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
