// 2x2 complex block multiplier

module dn_mul2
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

  localparam int P_W = 2 * MANT_W;
  localparam int T_W = P_W + 1;
  localparam int S_W = P_W + 2;
  localparam int HALF_W = MANT_W / 2;
  localparam int LO_W = MANT_W + HALF_W + 1;
  localparam int HI_W = MANT_W + HALF_W;
  localparam int NORM_STAGE = 5;

  // Stage 1: routed operands per entry and term, {xr, xi, yr, yi}
  logic signed [MANT_W-1:0] op1_q[4][2][4];
  logic conj_x1_q;
  logic conj_y1_q;
  logic neg1_q;

  // Stage 2: partial products of the real products {xr yr, xi yi, xr yi, xi yr}
  logic signed [LO_W-1:0] lo2_q[4][2][4];
  logic signed [HI_W-1:0] hi2_q[4][2][4];
  logic conj_x2_q;
  logic conj_y2_q;
  logic neg2_q;

  // Stage 3: real products
  logic signed [P_W-1:0] prod3_q[4][2][4];
  logic conj_x3_q;
  logic conj_y3_q;
  logic neg3_q;

  // Stages 4 and 5: complex products and entry sums
  logic signed [T_W-1:0] term4_q[4][2][2];
  logic [7:0][S_W-1:0] sum5_q;

  logic [MUL2_LAT:1] valid_q;
  logic signed [XEXP_W-1:0] exp_q[1:MUL2_LAT-1];

  logic [7:0][MANT_W-1:0] norm_val;
  logic signed [7:0] norm_shift;
  logic norm_zero;

  function automatic logic [ENT_W-1:0] entry(input logic [3:0][ENT_W-1:0] ent, input int r,
                                             input int c);
    return ent[2*r+c];
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[MUL2_LAT-1:1], in_valid};
    end
  end

  // Stage 1: pick entries, transposed where the op asks for it
  always_ff @(posedge clk) begin
    for (int i = 0; i < 2; i++) begin
      for (int j = 0; j < 2; j++) begin
        for (int k = 0; k < 2; k++) begin
          logic [ENT_W-1:0] xe;
          logic [ENT_W-1:0] ye;
          xe = in_opx[0] ? entry(in_x.ent, k, i) : entry(in_x.ent, i, k);
          ye = in_opy[0] ? entry(in_y.ent, j, k) : entry(in_y.ent, k, j);
          op1_q[2*i+j][k][0] <= xe[MANT_W-1:0];
          op1_q[2*i+j][k][1] <= xe[ENT_W-1:MANT_W];
          op1_q[2*i+j][k][2] <= ye[MANT_W-1:0];
          op1_q[2*i+j][k][3] <= ye[ENT_W-1:MANT_W];
        end
      end
    end
    conj_x1_q <= in_opx[0];
    conj_y1_q <= in_opy[0];
    neg1_q <= in_opx[1] ^ in_opy[1];
    exp_q[1] <= XEXP_W'(in_x.exp) + XEXP_W'(in_y.exp);
    for (int i = 2; i < MUL2_LAT; i++) begin
      exp_q[i] <= exp_q[i-1];
    end
  end

  // Stage 2: split each multiply at the middle of the y operand
  always_ff @(posedge clk) begin
    for (int e = 0; e < 4; e++) begin
      for (int k = 0; k < 2; k++) begin
        for (int m = 0; m < 4; m++) begin
          logic signed [MANT_W-1:0] a;
          logic signed [MANT_W-1:0] b;
          a = op1_q[e][k][m%2];
          b = (m == 0 || m == 3) ? op1_q[e][k][2] : op1_q[e][k][3];
          lo2_q[e][k][m] <= LO_W'(a) * $signed({1'b0, b[HALF_W-1:0]});
          hi2_q[e][k][m] <= HI_W'(a) * HI_W'($signed(b[MANT_W-1:HALF_W]));
        end
      end
    end
    conj_x2_q <= conj_x1_q;
    conj_y2_q <= conj_y1_q;
    neg2_q <= neg1_q;
  end

  // Stage 3: sum the partial products
  always_ff @(posedge clk) begin
    for (int e = 0; e < 4; e++) begin
      for (int k = 0; k < 2; k++) begin
        for (int m = 0; m < 4; m++) begin
          prod3_q[e][k][m] <= (P_W'(hi2_q[e][k][m]) <<< HALF_W) + P_W'(lo2_q[e][k][m]);
        end
      end
    end
    conj_x3_q <= conj_x2_q;
    conj_y3_q <= conj_y2_q;
    neg3_q <= neg2_q;
  end

  // Stage 4: complex products, with conjugation and negation folded into the signs
  always_ff @(posedge clk) begin
    for (int e = 0; e < 4; e++) begin
      for (int k = 0; k < 2; k++) begin
        logic signed [T_W-1:0] rr;
        logic signed [T_W-1:0] ii;
        logic signed [T_W-1:0] ri;
        logic signed [T_W-1:0] ir;
        rr = T_W'(prod3_q[e][k][0]);
        ii = T_W'(prod3_q[e][k][1]);
        ri = T_W'(prod3_q[e][k][2]);
        ir = T_W'(prod3_q[e][k][3]);
        if (conj_x3_q ^ conj_y3_q) begin
          term4_q[e][k][0] <= neg3_q ? -rr - ii : rr + ii;
        end else begin
          term4_q[e][k][0] <= neg3_q ? ii - rr : rr - ii;
        end
        term4_q[e][k][1] <= ((conj_y3_q ^ neg3_q) ? -ri : ri) + ((conj_x3_q ^ neg3_q) ? -ir : ir);
      end
    end
  end

  // Stage 5: sum the two terms of each entry
  always_ff @(posedge clk) begin
    for (int e = 0; e < 4; e++) begin
      for (int c = 0; c < 2; c++) begin
        sum5_q[2*e+c] <= S_W'(term4_q[e][0][c]) + S_W'(term4_q[e][1][c]);
      end
    end
  end

  dn_inv_bnorm #(
      .IN_W (S_W),
      .N    (8),
      .OUT_W(MANT_W)
  ) u_norm (
      .clk      (clk),
      .in_val   (sum5_q),
      .out_val  (norm_val),
      .out_shift(norm_shift),
      .out_zero (norm_zero)
  );

  // Exponent and range clamp
  always_ff @(posedge clk) begin
    logic [3:0][ENT_W-1:0] ent;
    for (int e = 0; e < 4; e++) begin
      ent[e] = {norm_val[2*e+1], norm_val[2*e]};
    end
    out_blk <= exp_clamp(ent, exp_q[NORM_STAGE+4] + XEXP_W'(norm_shift), norm_zero);
  end

  assign out_valid = valid_q[MUL2_LAT];

endmodule
