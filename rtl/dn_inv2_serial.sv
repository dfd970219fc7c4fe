// Hermitian 2x2 inverter on one multiplier

module dn_inv2_serial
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
  localparam int A_W = RECIP_W + 1;
  localparam int B_W = RECIP_W + 2;
  localparam int LO_W = 13;
  localparam int HALF_W = B_W - LO_W;
  localparam int PP_W = A_W + HALF_W;
  localparam int COUNT_W = 6;

  // Schedule, in cycles after the input. A product takes two cycles on the
  // multiplier, the lower half of its second factor first, and is ready four
  // cycles after its operands are picked. It keeps its low PROD_W bits, which
  // hold every bit that a step reads.
  localparam int T_DET = 2;
  localparam int T_DET_SUM = T_DET + 4;
  localparam int T_FLOOR = T_DET_SUM + 5;
  localparam int T_SEED = T_FLOOR + 3;
  localparam int T_UPDATE_1 = T_SEED + 4;
  localparam int T_ERROR_2 = T_SEED + 8;
  localparam int T_UPDATE_2 = T_SEED + 12;
  localparam int T_RECIP = T_SEED + 16;
  localparam int T_SCALE = T_RECIP + 1;
  localparam int T_LAST = T_SCALE + 10;

  // Operands and floor mantissa, held for the whole granule
  logic signed [MANT_W-1:0] a1_q;
  logic signed [MANT_W-1:0] br1_q;
  logic signed [MANT_W-1:0] bi1_q;
  logic signed [MANT_W-1:0] d1_q;
  logic [MANT_W-1:0] fm1_q;
  logic signed [BEXP_W-1:0] exp1_q;
  logic valid1_q;

  // Floored pivots
  logic [MANT_W-2:0] ap2_q;
  logic [MANT_W-2:0] dp2_q;
  logic [2*MANT_W-1:0] fdet2_q;
  logic pivot_flag_q;

  // Step counter
  logic run_q;
  logic [COUNT_W-1:0] step_q;

  // The multiplier
  logic signed [A_W-1:0] mul_a_q;
  logic signed [B_W-1:0] mul_b_q;
  logic mul_hi_q;
  logic signed [PP_W-1:0] pp_q;
  logic signed [PP_W-1:0] pp_lo_q;
  logic signed [PROD_W-1:0] prod_q;

  // Determinant, floor and normalization
  logic signed [DET_W-1:0] det_q;
  logic [DET_W-1:0] det_floor_q;
  logic signed [K_W-1:0] k_q;
  logic [MANT_W-1:0] dn_q;
  logic flag_q;

  // Newton-Raphson iterates and the reciprocal
  logic [RECIP_W-1:0] y_q;
  logic [RECIP_W-1:0] recip_q;

  // Adjugate products into the normalizer
  logic norm_in_valid;

  logic [23:0] seed;
  logic norm_valid;
  logic [1:0] norm_idx;
  logic [MANT_W-1:0] norm_val;
  logic signed [BEXP_W-1:0] norm_exp;

  // Unpack and scale the floor to the block exponent
  always_ff @(posedge clk) begin
    if (in_valid) begin
      a1_q   <= in_blk.ent[0][MANT_W-1:0];
      br1_q  <= in_blk.ent[1][MANT_W-1:0];
      bi1_q  <= in_blk.ent[1][ENT_W-1:MANT_W];
      d1_q   <= in_blk.ent[3][MANT_W-1:0];
      fm1_q  <= floor_mant(in_floor, in_blk.exp);
      exp1_q <= in_blk.exp;
    end
  end

  // Raise the pivots to the floor
  always_ff @(posedge clk) begin
    if (valid1_q) begin
      logic [MANT_W-1:0] fm;
      fm = {1'b0, fm1_q[MANT_W-2:0]};
      ap2_q <= (a1_q < $signed(fm)) ? fm[MANT_W-2:0] : a1_q[MANT_W-2:0];
      dp2_q <= (d1_q < $signed(fm)) ? fm[MANT_W-2:0] : d1_q[MANT_W-2:0];
      fdet2_q <= (2 * MANT_W)'(fm1_q) << (MANT_W - 1);
      pivot_flag_q <= (a1_q < $signed(fm)) || (d1_q < $signed(fm));
    end
  end

  // Count the steps of a granule
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid1_q <= 1'b0;
      run_q    <= 1'b0;
      step_q   <= '0;
    end else begin
      valid1_q <= in_valid;
      if (in_valid) begin
        run_q  <= 1'b1;
        step_q <= COUNT_W'(1);
      end else if (run_q) begin
        run_q  <= step_q != COUNT_W'(T_LAST);
        step_q <= step_q + 1'b1;
      end
    end
  end

  dn_recip_seed u_seed (
      .index(dn_q[22:17]),
      .seed (seed)
  );

  // Pick the multiplier operands: a' d', re(b)^2 and im(b)^2, then x y and
  // y e for each Newton-Raphson iteration, then the adjugate d' r, -b r and
  // a' r. The operands stay for the upper half.
  always_ff @(posedge clk) begin
    logic [RECIP_W:0] error;
    error = (RECIP_W + 1)'(2 ** 25) - prod_q[MANT_W+RECIP_W-1:23];
    mul_hi_q <= 1'b1;
    if (run_q) begin
      mul_hi_q <= 1'b0;
      case (int'(step_q))
        T_DET: begin
          mul_a_q <= A_W'({1'b0, ap2_q});
          mul_b_q <= B_W'({1'b0, dp2_q});
        end
        T_DET + 2: begin
          mul_a_q <= A_W'(br1_q);
          mul_b_q <= B_W'(br1_q);
        end
        T_DET + 4: begin
          mul_a_q <= A_W'(bi1_q);
          mul_b_q <= B_W'(bi1_q);
        end
        T_SEED: begin
          mul_a_q <= A_W'({1'b0, dn_q});
          mul_b_q <= B_W'({1'b0, seed});
        end
        T_UPDATE_1, T_UPDATE_2: begin
          mul_a_q <= A_W'({1'b0, y_q});
          mul_b_q <= B_W'({1'b0, error});
        end
        T_ERROR_2: begin
          mul_a_q <= A_W'({1'b0, dn_q});
          mul_b_q <= B_W'({1'b0, prod_q[RECIP_W+23:24]});
        end
        T_SCALE: begin
          mul_a_q <= A_W'({1'b0, dp2_q});
          mul_b_q <= B_W'({1'b0, recip_q});
        end
        T_SCALE + 2: begin
          mul_a_q <= -A_W'(br1_q);
          mul_b_q <= B_W'({1'b0, recip_q});
        end
        T_SCALE + 4: begin
          mul_a_q <= -A_W'(bi1_q);
          mul_b_q <= B_W'({1'b0, recip_q});
        end
        T_SCALE + 6: begin
          mul_a_q <= A_W'({1'b0, ap2_q});
          mul_b_q <= B_W'({1'b0, recip_q});
        end
        default: mul_hi_q <= 1'b1;
      endcase
    end
  end

  // Multiply by one half of the second factor, then add the halves
  always_ff @(posedge clk) begin
    logic signed [HALF_W-1:0] half;
    half = mul_hi_q ? mul_b_q[B_W-1:LO_W] : $signed({1'b0, mul_b_q[LO_W-1:0]});
    pp_q <= PP_W'(mul_a_q) * PP_W'(half);
    pp_lo_q <= pp_q;
    prod_q <= (PROD_W'(pp_q) <<< LO_W) + PROD_W'(pp_lo_q);
  end

  // Keep each iterate as its update comes out
  always_ff @(posedge clk) begin
    if (run_q && int'(step_q) == T_SEED) begin
      y_q <= {1'b0, seed};
    end
    if (run_q && int'(step_q) == T_ERROR_2) begin
      y_q <= prod_q[RECIP_W+23:24];
    end
    if (run_q && int'(step_q) == T_RECIP) begin
      recip_q <= prod_q[RECIP_W+23:24];
    end
  end

  // Determinant a' d' - re(b)^2 - im(b)^2, floored and normalized to [2^23, 2^24)
  always_ff @(posedge clk) begin
    if (run_q) begin
      case (int'(step_q))
        T_DET_SUM: det_q <= DET_W'(prod_q);
        T_DET_SUM + 2, T_DET_SUM + 4: det_q <= det_q - DET_W'(prod_q);
        T_FLOOR: begin
          det_floor_q <= (det_q < $signed({1'b0, fdet2_q})) ? {1'b0, fdet2_q} : det_q;
          flag_q <= pivot_flag_q || (det_q < $signed({1'b0, fdet2_q}));
        end
        T_FLOOR + 1: k_q <= $signed(bit_length(64'(det_floor_q))) - K_W'(MANT_W);
        T_FLOOR + 2: dn_q <= MANT_W'(det_floor_q >> k_q);
        default: ;
      endcase
    end
  end

  // Pass the four adjugate products to the normalizer
  always_comb begin
    norm_in_valid = 1'b0;
    if (run_q) begin
      case (int'(step_q))
        T_SCALE + 4, T_SCALE + 6, T_SCALE + 8, T_SCALE + 10: norm_in_valid = 1'b1;
        default: ;
      endcase
    end
  end

  dn_inv_snorm #(
      .IN_W(PROD_W),
      .N   (4)
  ) u_norm (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (norm_in_valid),
      .in_val   (prod_q),
      .in_exp   (-XEXP_W'(47) - XEXP_W'(k_q) - XEXP_W'(exp1_q)),
      .in_clear (1'b0),
      .out_valid(norm_valid),
      .out_idx  (norm_idx),
      .out_val  (norm_val),
      .out_exp  (norm_exp)
  );

  // Place each normalized value in the Hermitian block
  always_ff @(posedge clk) begin
    if (norm_valid) begin
      case (norm_idx)
        2'd0: out_blk.ent[0] <= {{MANT_W{1'b0}}, norm_val};
        2'd1: begin
          out_blk.ent[1][MANT_W-1:0] <= norm_val;
          out_blk.ent[2][MANT_W-1:0] <= norm_val;
        end
        2'd2: begin
          out_blk.ent[1][ENT_W-1:MANT_W] <= norm_val;
          out_blk.ent[2][ENT_W-1:MANT_W] <= -norm_val;
        end
        default: out_blk.ent[3] <= {{MANT_W{1'b0}}, norm_val};
      endcase
      out_blk.exp <= norm_exp;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= norm_valid && norm_idx == 2'd3;
    end
  end

  assign out_flag = flag_q;

endmodule
