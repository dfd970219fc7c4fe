// Three-operand 2x2 block adder

module dn_add2
  import dn_pkg::*;
  import dn_inv_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  logic          in_valid,
    input  dn_blk_t       in_x,
    input  logic    [1:0] in_sx,
    input  dn_blk_t       in_y,
    input  logic    [1:0] in_sy,
    input  dn_blk_t       in_w,
    input  logic    [1:0] in_sw,
    output logic          out_valid,
    output dn_blk_t       out_blk
);

  localparam int NOP = 3;
  localparam int NCOMP = 8;
  localparam int A_W = 2 * MANT_W;
  localparam int Y_W = A_W + 1;
  localparam int SUM_W = A_W + 3;
  localparam int D_W = 6;
  localparam int D_MAX = 50;
  localparam int NORM_STAGE = 5;

  // Stage 1: operands and which of them take part
  dn_blk_t opnd1_q[NOP];
  logic [NOP-1:0] used1_q;
  logic [NOP-1:0] neg1_q;
  logic [NOP-1:0] live1_q;

  // Stage 2: alignment shifts
  logic [NOP-1:0][NCOMP-1:0][MANT_W-1:0] mant2_q;
  logic [NOP-1:0] used2_q;
  logic [NOP-1:0] neg2_q;
  logic [D_W-1:0] dist2_q[NOP];
  logic signed [XEXP_W-1:0] emax2_q;
  logic live2_q;

  // Stages 3 to 5: aligned values and their sum
  logic [Y_W-1:0] y3_q[NOP][NCOMP];
  logic [NOP-1:0][NCOMP-1:0] sign3_q;
  logic signed [Y_W-1:0] v4_q[NOP][NCOMP];
  logic [NCOMP-1:0][SUM_W-1:0] sum5_q;

  logic [ADD2_LAT:1] valid_q;
  logic signed [XEXP_W-1:0] exp_q[3:ADD2_LAT-1];
  logic live_q[3:ADD2_LAT-1];

  logic [NCOMP-1:0][MANT_W-1:0] norm_val;
  logic signed [7:0] norm_shift;
  logic norm_zero;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[ADD2_LAT-1:1], in_valid};
    end
  end

  // Stage 1: register, find the operands that set the alignment
  always_ff @(posedge clk) begin
    opnd1_q[0] <= in_x;
    opnd1_q[1] <= in_y;
    opnd1_q[2] <= in_w;
    used1_q <= {in_sw[0], in_sy[0], in_sx[0]};
    neg1_q <= {in_sw[1], in_sy[1], in_sx[1]};
    live1_q <= {
      in_sw[0] && (in_w.ent != '0), in_sy[0] && (in_y.ent != '0), in_sx[0] && (in_x.ent != '0)
    };
  end

  // Stage 2: largest live exponent and each operand's distance below it
  always_ff @(posedge clk) begin
    logic signed [XEXP_W-1:0] em;
    em = XEXP_W'(BEXP_MIN);
    for (int o = 0; o < NOP; o++) begin
      if (live1_q[o] && XEXP_W'(opnd1_q[o].exp) > em) begin
        em = XEXP_W'(opnd1_q[o].exp);
      end
    end
    for (int o = 0; o < NOP; o++) begin
      logic signed [XEXP_W-1:0] gap;
      gap = em - XEXP_W'(opnd1_q[o].exp);
      dist2_q[o] <= (gap > XEXP_W'(D_MAX) || gap < 0) ? D_W'(D_MAX) : D_W'(gap);
      for (int c = 0; c < NCOMP; c++) begin
        mant2_q[o][c] <= opnd1_q[o].ent[c/2][(c%2)*MANT_W+:MANT_W];
      end
    end
    used2_q <= used1_q;
    neg2_q  <= neg1_q;
    emax2_q <= em;
    live2_q <= (live1_q != '0);
  end

  // Stage 3: align rhaz(m * 2^24, gap), keeping one bit below for rounding
  always_ff @(posedge clk) begin
    for (int o = 0; o < NOP; o++) begin
      for (int c = 0; c < NCOMP; c++) begin
        logic [MANT_W-1:0] mag;
        logic [A_W-1:0] wide;
        mag  = mant2_q[o][c][MANT_W-1] ? -mant2_q[o][c] : mant2_q[o][c];
        wide = {mag, {MANT_W{1'b0}}};
        if (!used2_q[o]) begin
          y3_q[o][c] <= '0;
        end else if (dist2_q[o] == '0) begin
          y3_q[o][c] <= {wide, 1'b0};
        end else begin
          y3_q[o][c] <= Y_W'(wide >> (dist2_q[o] - 1'b1));
        end
        sign3_q[o][c] <= mant2_q[o][c][MANT_W-1] ^ neg2_q[o];
      end
    end
    exp_q[3]  <= emax2_q;
    live_q[3] <= live2_q;
    for (int i = 4; i < ADD2_LAT; i++) begin
      exp_q[i]  <= exp_q[i-1];
      live_q[i] <= live_q[i-1];
    end
  end

  // Stage 4: round half away from zero and apply the sign
  always_ff @(posedge clk) begin
    for (int o = 0; o < NOP; o++) begin
      for (int c = 0; c < NCOMP; c++) begin
        logic [Y_W-1:0] r;
        r = (y3_q[o][c] + Y_W'(1)) >> 1;
        v4_q[o][c] <= sign3_q[o][c] ? -$signed(r) : $signed(r);
      end
    end
  end

  // Stage 5: exact sum
  always_ff @(posedge clk) begin
    for (int c = 0; c < NCOMP; c++) begin
      sum5_q[c] <= SUM_W'(v4_q[0][c]) + SUM_W'(v4_q[1][c]) + SUM_W'(v4_q[2][c]);
    end
  end

  dn_inv_bnorm #(
      .IN_W (SUM_W),
      .N    (NCOMP),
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
    out_blk <= exp_clamp(
        ent,
        exp_q[NORM_STAGE+4] - XEXP_W'(MANT_W) + XEXP_W'(norm_shift),
        norm_zero || !live_q[NORM_STAGE+4]
    );
  end

  assign out_valid = valid_q[ADD2_LAT];

endmodule
