// Serial block normalization and range clamp

module dn_inv_snorm
  import dn_pkg::*;
  import dn_inv_pkg::*;
#(
    parameter int IN_W = 50,
    parameter int N = 8,
    parameter int VAL_W = MANT_W,
    parameter int SH_W = 8,
    localparam int IDX_W = $clog2(N)
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     in_valid,
    input  logic        [  IN_W-1:0] in_val,
    input  logic signed [XEXP_W-1:0] in_exp,
    input  logic                     in_clear,
    output logic                     out_valid,
    output logic        [ IDX_W-1:0] out_idx,
    output logic        [ VAL_W-1:0] out_val,
    output logic signed [BEXP_W-1:0] out_exp
);

  localparam int Y_W = VAL_W + 1;
  localparam logic [VAL_W-1:0] FULL_SCALE = {1'b0, {(VAL_W - 1) {1'b1}}};

  typedef enum logic [1:0] {
    RANGE_IN   = 2'd0,
    RANGE_ZERO = 2'd1,
    RANGE_OVER = 2'd2
  } range_e;

  // Input register, then the gathered magnitudes of one block
  logic [IN_W-1:0] in_q;
  logic in_valid_q;
  logic [IDX_W-1:0] wr_idx_q;
  logic [N-1:0][IN_W-1:0] mag_q;
  logic [N-1:0] neg_q;
  logic [IN_W-1:0] any_q;
  logic last_q;

  // Block shift and range, then one component per cycle
  logic signed [SH_W-1:0] shift_q;
  range_e range_q;
  logic rd_on_q;
  logic [IDX_W-1:0] rd_idx_q;
  logic [Y_W-1:0] y_q;
  logic y_neg_q;
  logic y_valid_q;
  logic [IDX_W-1:0] y_idx_q;

  function automatic logic [SH_W-1:0] bitlen(input logic [IN_W-1:0] v);
    logic [SH_W-1:0] n;
    n = '0;
    for (int b = 0; b < IN_W; b++) begin
      if (v[b]) begin
        n = SH_W'(b + 1);
      end
    end
    return n;
  endfunction

  // Register each value, then take its magnitude. Value i of a block is read
  // out i + 3 cycles after the last value, so the next block must leave at
  // least one idle cycle after that last value.
  always_ff @(posedge clk) begin
    in_q <= in_val;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
      wr_idx_q   <= '0;
      last_q     <= 1'b0;
    end else begin
      in_valid_q <= in_valid;
      last_q <= in_valid_q && wr_idx_q == IDX_W'(N - 1);
      if (in_valid_q) begin
        wr_idx_q <= (wr_idx_q == IDX_W'(N - 1)) ? '0 : wr_idx_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid_q) begin
      logic [IN_W-1:0] mag;
      mag = in_q[IN_W-1] ? -in_q : in_q;
      mag_q[wr_idx_q] <= mag;
      neg_q[wr_idx_q] <= in_q[IN_W-1];
      any_q <= ((wr_idx_q == '0) ? '0 : any_q) | mag;
    end
  end

  // Find the shift from the widest value and the range of the exponent.
  // in_exp and in_clear are read here, two cycles after the last value.
  always_ff @(posedge clk) begin
    if (last_q) begin
      logic signed [  SH_W-1:0] shift;
      logic signed [XEXP_W-1:0] e;
      shift = (any_q == '0) ? '0 : $signed(bitlen(any_q)) - SH_W'(VAL_W - 1);
      e = in_exp + XEXP_W'(shift);
      shift_q <= shift;
      if (in_clear || any_q == '0 || int'(e) < int'(BEXP_MIN) + 1) begin
        range_q <= RANGE_ZERO;
        out_exp <= BEXP_MIN;
      end else if (int'(e) > int'(BEXP_MAX)) begin
        range_q <= RANGE_OVER;
        out_exp <= BEXP_MAX;
      end else begin
        range_q <= RANGE_IN;
        out_exp <= BEXP_W'(e);
      end
    end
  end

  // Step through the components
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_on_q  <= 1'b0;
      rd_idx_q <= '0;
    end else if (last_q) begin
      rd_on_q  <= 1'b1;
      rd_idx_q <= '0;
    end else if (rd_on_q) begin
      rd_on_q  <= rd_idx_q != IDX_W'(N - 1);
      rd_idx_q <= rd_idx_q + 1'b1;
    end
  end

  // Shift, keeping one bit below the result for rounding
  always_ff @(posedge clk) begin
    logic [IN_W-1:0] mag;
    mag = mag_q[rd_idx_q];
    if (shift_q > 0) begin
      y_q <= Y_W'(mag >> (shift_q - 1));
    end else begin
      y_q <= Y_W'(mag << (1 - shift_q));
    end
    y_neg_q <= neg_q[rd_idx_q];
    y_idx_q <= rd_idx_q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      y_valid_q <= 1'b0;
    end else begin
      y_valid_q <= rd_on_q;
    end
  end

  // Round half away from zero, saturate, restore the sign and clamp
  always_comb begin
    logic [  Y_W-1:0] r;
    logic [VAL_W-1:0] m;
    r = (y_q + Y_W'(1)) >> 1;
    m = (r > Y_W'(FULL_SCALE)) ? FULL_SCALE : r[VAL_W-1:0];
    case (range_q)
      RANGE_ZERO: out_val = '0;
      RANGE_OVER: out_val = (m == '0) ? '0 : (y_neg_q ? -FULL_SCALE : FULL_SCALE);
      default: out_val = y_neg_q ? -m : m;
    endcase
  end

  assign out_valid = y_valid_q;
  assign out_idx   = y_idx_q;

endmodule
