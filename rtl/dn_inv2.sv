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
  localparam int RECIP_STAGE = 7;
  localparam int NORM_STAGE = 13;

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

  // Stages 3 to 7: determinant
  logic [2*MANT_W-1:0] pad3_q;
  logic [2*MANT_W-1:0] pbr3_q;
  logic [2*MANT_W-1:0] pbi3_q;
  logic [2*MANT_W-1:0] fdet3_q;
  logic [2*MANT_W-1:0] fdet4_q;
  logic signed [DET_W-1:0] det4_q;
  logic [DET_W-1:0] det5_q;
  logic [DET_W-1:0] det6_q;
  logic signed [K_W-1:0] k6_q;
  logic [MANT_W-1:0] dn7_q;

  // Stage 13: products with the reciprocal
  logic [3:0][PROD_W-1:0] prod13_q;

  // Sideband delay lines, indexed by stage
  logic [INV2_LAT:1] valid_q;
  logic [INV2_LAT:2] flag_q;
  logic signed [BEXP_W-1:0] exp_q[1:INV2_LAT-1];
  logic signed [K_W-1:0] k_q[7:INV2_LAT-1];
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

  function automatic logic [2*MANT_W-1:0] square(input logic signed [MANT_W-1:0] v);
    logic signed [2*MANT_W-1:0] w;
    w = (2 * MANT_W)'(v);
    return w * w;
  endfunction

  function automatic logic [PROD_W-1:0] scale(input logic signed [MANT_W-1:0] v,
                                              input logic [RECIP_W-1:0] r, input logic neg);
    logic signed [PROD_W-1:0] w;
    logic signed [PROD_W-1:0] p;
    w = PROD_W'(v);
    p = w * $signed(PROD_W'(r));
    return neg ? -p : p;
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
    k_q[7] <= k6_q;
    for (int i = 8; i < INV2_LAT; i++) begin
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

  // Stage 3: squares and the pivot product
  always_ff @(posedge clk) begin
    pad3_q  <= ap2_q * dp2_q;
    pbr3_q  <= square(br2_q);
    pbi3_q  <= square(bi2_q);
    fdet3_q <= (2 * MANT_W)'(fm2_q) << (MANT_W - 1);
  end

  // Stage 4: determinant
  always_ff @(posedge clk) begin
    det4_q  <= $signed({1'b0, pad3_q}) - $signed({1'b0, pbr3_q}) - $signed({1'b0, pbi3_q});
    fdet4_q <= fdet3_q;
  end

  // Stage 5: replace a determinant below the floor
  always_ff @(posedge clk) begin
    if (det4_q < $signed({1'b0, fdet4_q})) begin
      det5_q <= {1'b0, fdet4_q};
    end else begin
      det5_q <= det4_q;
    end
  end

  // Stages 6 and 7: normalize to [2^23, 2^24)
  always_ff @(posedge clk) begin
    det6_q <= det5_q;
    k6_q   <= $signed(bitlen(det5_q)) - K_W'(MANT_W);
    dn7_q  <= MANT_W'(det6_q >> k6_q);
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
    flag_q[5] <= flag_q[4] || (det4_q < $signed({1'b0, fdet4_q}));
    for (int i = 6; i <= INV2_LAT; i++) begin
      flag_q[i] <= flag_q[i-1];
    end
  end

  dn_recip u_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_q[RECIP_STAGE]),
      .in_x     (dn7_q),
      .in_tag   (1'b0),
      .out_valid(recip_valid),
      .out_y    (recip_y),
      .out_tag  (recip_tag)
  );

  // Stage 13: scaled adjugate, d' r, -b r, a' r
  always_ff @(posedge clk) begin
    prod13_q[0] <= scale($signed({1'b0, dp_q[NORM_STAGE-1][MANT_W-2:0]}), recip_y, 1'b0);
    prod13_q[1] <= scale(br_q[NORM_STAGE-1], recip_y, 1'b1);
    prod13_q[2] <= scale(bi_q[NORM_STAGE-1], recip_y, 1'b1);
    prod13_q[3] <= scale($signed({1'b0, ap_q[NORM_STAGE-1][MANT_W-2:0]}), recip_y, 1'b0);
  end

  dn_inv_bnorm #(
      .IN_W (PROD_W),
      .N    (4),
      .OUT_W(MANT_W)
  ) u_norm (
      .clk      (clk),
      .in_val   (prod13_q),
      .out_val  (norm_val),
      .out_shift(norm_shift),
      .out_zero (norm_zero)
  );

  // Stage 18: exponent and Hermitian output block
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
