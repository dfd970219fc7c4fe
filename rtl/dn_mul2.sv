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
  localparam int NORM_STAGE = 4;

  // Stage 1: routed operands per entry and term, {xr, xi, yr, yi}
  logic signed [MANT_W-1:0] op1_q[4][2][4];
  logic conj_x1_q;
  logic conj_y1_q;
  logic neg1_q;

  // Stage 2: real products {xr yr, xi yi, xr yi, xi yr}
  logic signed [P_W-1:0] prod2_q[4][2][4];
  logic conj_x2_q;
  logic conj_y2_q;
  logic neg2_q;

  // Stages 3 and 4: complex products and entry sums
  logic signed [T_W-1:0] term3_q[4][2][2];
  logic [7:0][S_W-1:0] sum4_q;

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

  // Stage 2: multiply
  always_ff @(posedge clk) begin
    for (int e = 0; e < 4; e++) begin
      for (int k = 0; k < 2; k++) begin
        prod2_q[e][k][0] <= P_W'(op1_q[e][k][0]) * P_W'(op1_q[e][k][2]);
        prod2_q[e][k][1] <= P_W'(op1_q[e][k][1]) * P_W'(op1_q[e][k][3]);
        prod2_q[e][k][2] <= P_W'(op1_q[e][k][0]) * P_W'(op1_q[e][k][3]);
        prod2_q[e][k][3] <= P_W'(op1_q[e][k][1]) * P_W'(op1_q[e][k][2]);
      end
    end
    conj_x2_q <= conj_x1_q;
    conj_y2_q <= conj_y1_q;
    neg2_q <= neg1_q;
  end

  // Stage 3: complex products, with conjugation and negation folded into the signs
  always_ff @(posedge clk) begin
    for (int e = 0; e < 4; e++) begin
      for (int k = 0; k < 2; k++) begin
        logic signed [T_W-1:0] rr;
        logic signed [T_W-1:0] ii;
        logic signed [T_W-1:0] ri;
        logic signed [T_W-1:0] ir;
        rr = T_W'(prod2_q[e][k][0]);
        ii = T_W'(prod2_q[e][k][1]);
        ri = T_W'(prod2_q[e][k][2]);
        ir = T_W'(prod2_q[e][k][3]);
        if (conj_x2_q ^ conj_y2_q) begin
          term3_q[e][k][0] <= neg2_q ? -rr - ii : rr + ii;
        end else begin
          term3_q[e][k][0] <= neg2_q ? ii - rr : rr - ii;
        end
        term3_q[e][k][1] <= ((conj_y2_q ^ neg2_q) ? -ri : ri) + ((conj_x2_q ^ neg2_q) ? -ir : ir);
      end
    end
  end

  // Stage 4: sum the two terms of each entry
  always_ff @(posedge clk) begin
    for (int e = 0; e < 4; e++) begin
      for (int c = 0; c < 2; c++) begin
        sum4_q[2*e+c] <= S_W'(term3_q[e][0][c]) + S_W'(term3_q[e][1][c]);
      end
    end
  end

  dn_inv_bnorm #(
      .IN_W (S_W),
      .N    (8),
      .OUT_W(MANT_W)
  ) u_norm (
      .clk      (clk),
      .in_val   (sum4_q),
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
