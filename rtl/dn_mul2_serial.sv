// 2x2 complex block multiplier on one partial-product multiplier

module dn_mul2_serial
  import dn_pkg::*;
  import dn_inv_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  logic          in_valid,
    input  dn_blk_t       in_x,
    input  logic    [1:0] in_opx,
    input  dn_blk_t       in_y,
    input  logic    [1:0] in_opy,
    output logic          out_valid,
    output dn_blk_t       out_blk
);

  localparam int HALF_W = MANT_W / 2;
  localparam int B_W = HALF_W + 1;
  localparam int PP_W = MANT_W + 1 + B_W;
  localparam int S_W = 2 * MANT_W + 2;
  localparam int NCOMP = 8;
  localparam int NPHASE = 64;
  localparam int PH_W = $clog2(NPHASE);

  // Operands held for the 64 phases of a granule
  logic [3:0][ENT_W-1:0] x_q;
  logic [3:0][ENT_W-1:0] y_q;
  logic [1:0] opx_q;
  logic [1:0] opy_q;
  logic signed [XEXP_W-1:0] exp_in_q;
  logic signed [XEXP_W-1:0] exp_q;
  logic run_q;
  logic [PH_W-1:0] phase_q;

  // Selected factor, negated where the term is subtracted, and half of the other factor
  logic signed [MANT_W:0] a_q;
  logic signed [B_W-1:0] b_q;
  logic [2:0] sel_q;
  logic sel_valid_q;

  // Partial product
  logic signed [PP_W-1:0] pp_q;
  logic [2:0] pp_sel_q;
  logic pp_valid_q;

  // Component sum
  logic signed [S_W-1:0] acc_q;
  logic signed [S_W-1:0] sum;
  logic sum_valid;

  logic norm_valid;
  logic [2:0] norm_idx;
  logic [MANT_W-1:0] norm_val;
  logic signed [BEXP_W-1:0] norm_exp;

  function automatic logic [ENT_W-1:0] entry(input logic [3:0][ENT_W-1:0] ent, input int r,
                                             input int c);
    return ent[2*r+c];
  endfunction

  // Hold the operands and count the phases
  always_ff @(posedge clk) begin
    if (in_valid) begin
      x_q <= in_x.ent;
      y_q <= in_y.ent;
      opx_q <= in_opx;
      opy_q <= in_opy;
      exp_in_q <= XEXP_W'(in_x.exp) + XEXP_W'(in_y.exp);
    end
    // Copy the exponent in the last phase. The next granule can replace
    // exp_in_q at the end of that cycle, before the normalizer reads it.
    if (run_q && phase_q == PH_W'(NPHASE - 1)) begin
      exp_q <= exp_in_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_q   <= 1'b0;
      phase_q <= '0;
    end else if (in_valid) begin
      run_q   <= 1'b1;
      phase_q <= '0;
    end else if (run_q) begin
      run_q   <= phase_q != PH_W'(NPHASE - 1);
      phase_q <= phase_q + 1'b1;
    end
  end

  // Pick the factors of one partial product. Phase bits are, from the top,
  // output component (entry, real or imaginary), k of Z[i][j] = sum_k
  // X[i][k] Y[k][j], which of the component's two real products, and the
  // half of the second factor.
  always_ff @(posedge clk) begin
    int e;
    int c;
    int i;
    int j;
    int k;
    int r;
    logic [ENT_W-1:0] xe;
    logic [ENT_W-1:0] ye;
    logic signed [MANT_W-1:0] a;
    logic signed [MANT_W-1:0] b;
    logic neg;
    logic sub;
    e  = int'(phase_q[5:4]);
    c  = int'(phase_q[3]);
    k  = int'(phase_q[2]);
    r  = int'(phase_q[1]);
    i  = e / 2;
    j  = e % 2;
    xe = opx_q[0] ? entry(x_q, k, i) : entry(x_q, i, k);
    ye = opy_q[0] ? entry(y_q, j, k) : entry(y_q, k, j);
    a  = (r == 1) ? xe[ENT_W-1:MANT_W] : xe[MANT_W-1:0];
    b  = (c != r) ? ye[ENT_W-1:MANT_W] : ye[MANT_W-1:0];
    b_q <= phase_q[0] ? B_W'($signed(b[MANT_W-1:HALF_W])) : $signed({1'b0, b[HALF_W-1:0]});

    // Signs of xr yr, xi yi, xr yi and xi yr, with conjugation and negation folded in
    neg = opx_q[1] ^ opy_q[1];
    case ({
      c[0], r[0]
    })
      2'b00:   sub = neg;
      2'b01:   sub = ~(neg ^ opx_q[0] ^ opy_q[0]);
      2'b10:   sub = neg ^ opy_q[0];
      default: sub = neg ^ opx_q[0];
    endcase
    a_q <= sub ? -(MANT_W + 1)'(a) : (MANT_W + 1)'(a);
    sel_q[2] <= phase_q[0];
    sel_q[1] <= phase_q[2:0] == 3'd0;
    sel_q[0] <= phase_q[2:0] == 3'd7;
  end

  // Multiply
  always_ff @(posedge clk) begin
    pp_q <= PP_W'(a_q) * PP_W'(b_q);
    pp_sel_q <= sel_q;
  end

  // Accumulate the eight partial products of a component. Bits of sel are
  // upper half, first and last.
  always_comb begin
    logic signed [S_W-1:0] term;
    term = pp_sel_q[2] ? (S_W'(pp_q) <<< HALF_W) : S_W'(pp_q);
    sum  = (pp_sel_q[1] ? '0 : acc_q) + term;
  end

  always_ff @(posedge clk) begin
    acc_q <= sum;
  end

  assign sum_valid = pp_valid_q && pp_sel_q[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sel_valid_q <= 1'b0;
      pp_valid_q  <= 1'b0;
    end else begin
      sel_valid_q <= run_q;
      pp_valid_q  <= sel_valid_q;
    end
  end

  dn_inv_snorm #(
      .IN_W(S_W),
      .N   (NCOMP)
  ) u_norm (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sum_valid),
      .in_val   (sum),
      .in_exp   (exp_q),
      .in_clear (1'b0),
      .out_valid(norm_valid),
      .out_idx  (norm_idx),
      .out_val  (norm_val),
      .out_exp  (norm_exp)
  );

  // Shift the components in as they come, so that all eight are in place in
  // the out_valid cycle
  always_ff @(posedge clk) begin
    out_blk.ent <= {norm_val, out_blk.ent[3:1], out_blk.ent[0][ENT_W-1:MANT_W]};
    out_blk.exp <= norm_exp;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= norm_valid && norm_idx == 3'(NCOMP - 1);
    end
  end

endmodule
