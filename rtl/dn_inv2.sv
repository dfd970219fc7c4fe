// Hermitian 2x2 inverter

module dn_inv2
  import dn_pkg::*;
  import dn_inv_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  in_valid,
    input  dn_blk_t               in_blk,
    input  logic    [FLOOR_W-1:0] in_floor,
    output logic                  out_valid,
    output dn_blk_t               out_blk,
    output logic                  out_flag
);

  localparam int DET_W = 2 * MANT_W + 1;
  localparam int K_W = 7;
  localparam int PROD_W = MANT_W + RECIP_W + 1;
  localparam int HALF_W = MANT_W / 2;
  localparam int R_LO_W = RECIP_W - HALF_W;
  localparam int RECIP_STAGE = 8;
  localparam int NORM_STAGE = 14;

  // Stage 1: operands and floor mantissa
  logic signed [MANT_W-1:0] a1_q;
  logic signed [MANT_W-1:0] br1_q;
  logic signed [MANT_W-1:0] bi1_q;
  logic signed [MANT_W-1:0] d1_q;
  logic [MANT_W-1:0] fm1_q;

  // Stage 2: floored pivots
  logic [MANT_W-1:0] ap2_q;
  logic [MANT_W-1:0] dp2_q;
  logic signed [MANT_W-1:0] br2_q;
  logic signed [MANT_W-1:0] bi2_q;
  logic [MANT_W-1:0] fm2_q;

  // Stages 3 to 8: determinant
  logic [MANT_W+HALF_W-1:0] pad_lo3_q;
  logic [MANT_W+HALF_W-1:0] pad_hi3_q;
  logic signed [MANT_W+HALF_W:0] pbr_lo3_q;
  logic signed [MANT_W+HALF_W-1:0] pbr_hi3_q;
  logic signed [MANT_W+HALF_W:0] pbi_lo3_q;
  logic signed [MANT_W+HALF_W-1:0] pbi_hi3_q;
  logic [2*MANT_W-1:0] fdet3_q;
  logic [2*MANT_W-1:0] pad4_q;
  logic [2*MANT_W-1:0] pbr4_q;
  logic [2*MANT_W-1:0] pbi4_q;
  logic [2*MANT_W-1:0] fdet4_q;
  logic [2*MANT_W-1:0] fdet5_q;
  logic signed [DET_W-1:0] det5_q;
  logic [DET_W-1:0] det6_q;
  logic [DET_W-1:0] det7_q;
  logic signed [K_W-1:0] k7_q;
  logic [MANT_W-1:0] dn8_q;

  // Stages 14 and 15: products with the reciprocal
  logic signed [MANT_W+R_LO_W:0] lo14_q[4];
  logic signed [MANT_W+HALF_W:0] hi14_q[4];
  logic [3:0][PROD_W-1:0] prod15_q;

  // Sideband delay lines, indexed by stage
  logic [INV2_LAT:1] valid_q;
  logic [INV2_LAT:2] flag_q;
  logic signed [BEXP_W-1:0] exp_q[1:INV2_LAT-1];
  logic signed [K_W-1:0] k_q[8:INV2_LAT-1];
  logic [MANT_W-1:0] ap_q[3:NORM_STAGE-1];
  logic [MANT_W-1:0] dp_q[3:NORM_STAGE-1];
  logic signed [MANT_W-1:0] br_q[3:NORM_STAGE-1];
  logic signed [MANT_W-1:0] bi_q[3:NORM_STAGE-1];

  // The reciprocal's own valid repeats valid_q and is left unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic recip_valid;
  logic recip_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [RECIP_W-1:0] recip_y;
  logic [3:0][MANT_W-1:0] norm_val;
  logic signed [7:0] norm_shift;
  logic norm_zero;

  function automatic logic [K_W-1:0] bitlen(input logic [DET_W-1:0] v);
    logic [K_W-1:0] n;
    n = '0;
    for (int b = 0; b < DET_W; b++) begin
      if (v[b]) begin
        n = K_W'(b + 1);
      end
    end
    return n;
  endfunction

  // Floor mantissa rhaz(F, E), limited to [1, full scale]
  function automatic logic [MANT_W-1:0] floor_mant(input logic [FLOOR_W-1:0] f,
                                                   input logic signed [BEXP_W-1:0] e);
    logic [2*MANT_W-1:0] m;
    logic [2*MANT_W-1:0] t;
    if (e > 0) begin
      if (e > 10'sd26) begin
        m = '0;
      end else begin
        t = (2 * MANT_W)'(f >> (e - 1));
        m = (t + 1'b1) >> 1;
      end
    end else if (e < -10'sd24) begin
      m = (f != '0) ? {(2 * MANT_W) {1'b1}} : '0;
    end else begin
      m = (2 * MANT_W)'(f) << (-e);
    end
    if (m == '0) begin
      return MANT_W'(1);
    end
    return (m > (2 * MANT_W)'(MANT_FS)) ? MANT_FS : m[MANT_W-1:0];
  endfunction

  // Valid and sideband pipelines
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[INV2_LAT-1:1], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    exp_q[1] <= in_blk.exp;
    for (int i = 2; i < INV2_LAT; i++) begin
      exp_q[i] <= exp_q[i-1];
    end
    k_q[8] <= k7_q;
    for (int i = 9; i < INV2_LAT; i++) begin
      k_q[i] <= k_q[i-1];
    end
    ap_q[3] <= ap2_q;
    dp_q[3] <= dp2_q;
    br_q[3] <= br2_q;
    bi_q[3] <= bi2_q;
    for (int i = 4; i < NORM_STAGE; i++) begin
      ap_q[i] <= ap_q[i-1];
      dp_q[i] <= dp_q[i-1];
      br_q[i] <= br_q[i-1];
      bi_q[i] <= bi_q[i-1];
    end
  end

  // Stage 1: unpack and scale the floor to the block exponent
  always_ff @(posedge clk) begin
    a1_q  <= in_blk.ent[0][MANT_W-1:0];
    br1_q <= in_blk.ent[1][MANT_W-1:0];
    bi1_q <= in_blk.ent[1][ENT_W-1:MANT_W];
    d1_q  <= in_blk.ent[3][MANT_W-1:0];
    fm1_q <= floor_mant(in_floor, in_blk.exp);
  end

  // Stage 2: raise the pivots to the floor
  always_ff @(posedge clk) begin
    ap2_q <= (a1_q < $signed({1'b0, fm1_q[MANT_W-2:0]})) ? fm1_q : a1_q;
    dp2_q <= (d1_q < $signed({1'b0, fm1_q[MANT_W-2:0]})) ? fm1_q : d1_q;
    br2_q <= br1_q;
    bi2_q <= bi1_q;
    fm2_q <= fm1_q;
  end

  // Stage 3: partial products of a' d' and |b|^2, split at the middle of the second factor
  always_ff @(posedge clk) begin
    pad_lo3_q <= ap2_q * dp2_q[HALF_W-1:0];
    pad_hi3_q <= ap2_q * dp2_q[MANT_W-1:HALF_W];
    pbr_lo3_q <= br2_q * $signed({1'b0, br2_q[HALF_W-1:0]});
    pbr_hi3_q <= br2_q * $signed(br2_q[MANT_W-1:HALF_W]);
    pbi_lo3_q <= bi2_q * $signed({1'b0, bi2_q[HALF_W-1:0]});
    pbi_hi3_q <= bi2_q * $signed(bi2_q[MANT_W-1:HALF_W]);
    fdet3_q   <= (2 * MANT_W)'(fm2_q) << (MANT_W - 1);
  end

  // Stage 4: sum the partial products
  always_ff @(posedge clk) begin
    pad4_q  <= ((2 * MANT_W)'(pad_hi3_q) << HALF_W) + (2 * MANT_W)'(pad_lo3_q);
    pbr4_q  <= ((2 * MANT_W)'(pbr_hi3_q) <<< HALF_W) + (2 * MANT_W)'(pbr_lo3_q);
    pbi4_q  <= ((2 * MANT_W)'(pbi_hi3_q) <<< HALF_W) + (2 * MANT_W)'(pbi_lo3_q);
    fdet4_q <= fdet3_q;
  end

  // Stage 5: determinant
  always_ff @(posedge clk) begin
    det5_q  <= $signed({1'b0, pad4_q}) - $signed({1'b0, pbr4_q}) - $signed({1'b0, pbi4_q});
    fdet5_q <= fdet4_q;
  end

  // Stage 6: replace a determinant below the floor
  always_ff @(posedge clk) begin
    if (det5_q < $signed({1'b0, fdet5_q})) begin
      det6_q <= {1'b0, fdet5_q};
    end else begin
      det6_q <= det5_q;
    end
  end

  // Stages 7 and 8: normalize to [2^23, 2^24)
  always_ff @(posedge clk) begin
    det7_q <= det6_q;
    k7_q   <= $signed(bitlen(det6_q)) - K_W'(MANT_W);
    dn8_q  <= MANT_W'(det7_q >> k7_q);
  end

  // Flag a raised pivot or a replaced determinant
  always_ff @(posedge clk) begin
    flag_q[2] <= (a1_q < $signed(
        {1'b0, fm1_q[MANT_W-2:0]}
    )) || (d1_q < $signed(
        {1'b0, fm1_q[MANT_W-2:0]}
    ));
    flag_q[3] <= flag_q[2];
    flag_q[4] <= flag_q[3];
    flag_q[5] <= flag_q[4];
    flag_q[6] <= flag_q[5] || (det5_q < $signed({1'b0, fdet5_q}));
    for (int i = 7; i <= INV2_LAT; i++) begin
      flag_q[i] <= flag_q[i-1];
    end
  end

  dn_recip u_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_q[RECIP_STAGE]),
      .in_x     (dn8_q),
      .in_tag   (1'b0),
      .out_valid(recip_valid),
      .out_y    (recip_y),
      .out_tag  (recip_tag)
  );

  // Stage 14: partial products of the scaled adjugate d' r, -b r, a' r
  always_ff @(posedge clk) begin
    logic signed [MANT_W-1:0] v[4];
    v[0] = $signed({1'b0, dp_q[NORM_STAGE-1][MANT_W-2:0]});
    v[1] = br_q[NORM_STAGE-1];
    v[2] = bi_q[NORM_STAGE-1];
    v[3] = $signed({1'b0, ap_q[NORM_STAGE-1][MANT_W-2:0]});
    for (int i = 0; i < 4; i++) begin
      lo14_q[i] <= v[i] * $signed({1'b0, recip_y[R_LO_W-1:0]});
      hi14_q[i] <= v[i] * $signed({1'b0, recip_y[RECIP_W-1:R_LO_W]});
    end
  end

  // Stage 15: sum the partial products, negate b r
  always_ff @(posedge clk) begin
    for (int i = 0; i < 4; i++) begin
      logic signed [PROD_W-1:0] p;
      p = (PROD_W'(hi14_q[i]) <<< R_LO_W) + PROD_W'(lo14_q[i]);
      prod15_q[i] <= (i == 1 || i == 2) ? -p : p;
    end
  end

  dn_inv_bnorm #(
      .IN_W (PROD_W),
      .N    (4),
      .OUT_W(MANT_W)
  ) u_norm (
      .clk      (clk),
      .in_val   (prod15_q),
      .out_val  (norm_val),
      .out_shift(norm_shift),
      .out_zero (norm_zero)
  );

  // Stage 20: exponent and Hermitian output block
  always_ff @(posedge clk) begin
    logic signed [XEXP_W-1:0] e;
    logic [3:0][ENT_W-1:0] ent;
    e = -XEXP_W'(47) - XEXP_W'(k_q[INV2_LAT-1]) - XEXP_W'(exp_q[INV2_LAT-1]) + XEXP_W'(norm_shift);
    ent[0] = {{MANT_W{1'b0}}, norm_val[0]};
    ent[1] = {norm_val[2], norm_val[1]};
    ent[2] = {-norm_val[2], norm_val[1]};
    ent[3] = {{MANT_W{1'b0}}, norm_val[3]};
    out_blk <= exp_clamp(ent, e, norm_zero);
  end

  assign out_valid = valid_q[INV2_LAT];
  assign out_flag  = flag_q[INV2_LAT];

endmodule
