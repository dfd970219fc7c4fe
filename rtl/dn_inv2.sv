// Hermitian 2x2 inverter

module dn_inv2
  import dn_pkg::*;
  import dn_inv_pkg::*;
#(
    parameter int INV_II = 1
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  in_valid,
    input  dn_blk_t               in_blk,
    input  logic    [FLOOR_W-1:0] in_floor,
    output logic                  out_valid,
    output dn_blk_t               out_blk,
    output logic                  out_flag
);

  // Use the single-lane form where the issue interval allows it
  if (INV_II >= SERIAL_II) begin : g_single
    dn_inv2_serial u_serial (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(in_valid),
        .in_blk(in_blk),
        .in_floor(in_floor),
        .out_valid(out_valid),
        .out_blk(out_blk),
        .out_flag(out_flag)
    );
  end else begin : g_lanes
    localparam int DET_W = 2 * MANT_W + 1;
    localparam int K_W = 7;
    localparam int PROD_W = MANT_W + RECIP_W + 1;
    localparam int HALF_W = MANT_W / 2;
    localparam int R_LO_W = RECIP_W - HALF_W;
    localparam int LAT = inv2_lat(INV_II);

    // The three determinant products and the four adjugate products are each
    // spread over up to INV_II cycles. Every stage after the determinant
    // products moves by DET_SHIFT, and the output by the adjugate phases too.
    localparam int DET_PHASES = serial_phases(INV_II, 3);
    localparam int DET_LANES = (3 + DET_PHASES - 1) / DET_PHASES;
    localparam int SCALE_PHASES = serial_phases(INV_II, 4);
    localparam int SCALE_LANES = 4 / SCALE_PHASES;
    localparam int DET_SHIFT = DET_PHASES - 1;
    localparam int DET_STAGE = 5 + DET_SHIFT;
    localparam int RECIP_STAGE = 8 + DET_SHIFT;
    localparam int SCALE_STAGE = 14 + DET_SHIFT;
    localparam int K_LAST = LAT - 1 - DET_SHIFT;
    localparam int FLAG_LAST = LAT - DET_SHIFT;
    localparam int PH_W = 2;

    // Stage 1: operands and floor mantissa, held for the determinant phases
    logic signed [MANT_W-1:0] a1_q;
    logic signed [MANT_W-1:0] br1_q;
    logic signed [MANT_W-1:0] bi1_q;
    logic signed [MANT_W-1:0] d1_q;
    logic [MANT_W-1:0] fm1_q;

    // Stage 2: floored pivots
    logic [MANT_W-2:0] ap2_q;
    logic [MANT_W-2:0] dp2_q;
    logic signed [MANT_W-1:0] br2_q;
    logic signed [MANT_W-1:0] bi2_q;
    logic [MANT_W-1:0] fm2_q;

    // Stages 3 and 4: a' d', re(b)^2 and im(b)^2 as partial products, then gathered
    logic [PH_W-1:0] det_phase;
    logic signed [MANT_W+HALF_W:0] det_lo3_q[DET_LANES];
    logic signed [MANT_W+HALF_W-1:0] det_hi3_q[DET_LANES];
    logic [PH_W-1:0] det_ph3_q;
    logic det_act3_q;
    logic [2:0][2*MANT_W-1:0] det_prod_q;
    logic [2*MANT_W-1:0] fdet3_q;
    logic [2*MANT_W-1:0] fdet4_q;

    // Determinant, floor and normalization
    logic [2*MANT_W-1:0] fdet5_q;
    logic signed [DET_W-1:0] det5_q;
    logic [DET_W-1:0] det6_q;
    logic [DET_W-1:0] det7_q;
    logic signed [K_W-1:0] k7_q;
    logic [MANT_W-1:0] dn8_q;

    // Scale stages: products with the reciprocal, then gathered
    logic [PH_W-1:0] scale_phase;
    logic scale_active;
    logic signed [MANT_W+R_LO_W:0] scale_lo_q[SCALE_LANES];
    logic signed [MANT_W+HALF_W:0] scale_hi_q[SCALE_LANES];
    logic [PH_W-1:0] scale_ph_q;
    logic scale_act_q;
    logic [3:0][PROD_W-1:0] scale_prod_q;

    // Sideband delay lines, indexed by stage
    logic [LAT:1] valid_q;
    logic [FLAG_LAST:2] flag_q;
    logic signed [BEXP_W-1:0] exp_q[1:LAT-1];
    logic signed [K_W-1:0] k_q[8:K_LAST];

    // Floored pivots and b at the scale stage, {a', d', re(b), im(b)}
    logic [3:0][MANT_W-1:0] adj_ops;

    // The reciprocal's own valid repeats valid_q and is left unused
    /* verilator lint_off UNUSEDSIGNAL */
    logic recip_valid;
    logic recip_tag;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [RECIP_W-1:0] recip_y;
    logic [3:0][MANT_W-1:0] norm_val;
    logic signed [7:0] norm_shift;
    logic norm_zero;

    // Valid and sideband pipelines
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        valid_q <= '0;
      end else begin
        valid_q <= {valid_q[LAT-1:1], in_valid};
      end
    end

    always_ff @(posedge clk) begin
      exp_q[1] <= in_blk.exp;
      for (int i = 2; i < LAT; i++) begin
        exp_q[i] <= exp_q[i-1];
      end
      k_q[8] <= k7_q;
      for (int i = 9; i <= K_LAST; i++) begin
        k_q[i] <= k_q[i-1];
      end
    end

    // Carry a', d' and b to the scale stage. At one granule per cycle a shift
    // register does it. At INV_II > 1 a granule stays for all of its scale
    // phases, so a short queue of granules in flight replaces the shift
    // register, popped after the last phase.
    if (INV_II == 1) begin : g_adj_shift
      logic [3:0][MANT_W-1:0] adj_q[3:SCALE_STAGE-1];
      always_ff @(posedge clk) begin
        adj_q[3] <= {1'b0, ap2_q, 1'b0, dp2_q, br2_q, bi2_q};
        for (int i = 4; i < SCALE_STAGE; i++) begin
          adj_q[i] <= adj_q[i-1];
        end
      end
      assign adj_ops = adj_q[SCALE_STAGE-1];
    end else begin : g_adj_queue
      localparam int SPAN = SCALE_STAGE - 2 + SCALE_PHASES - 1;
      localparam int SLOTS = (SPAN + INV_II - 1) / INV_II + 1;
      localparam int PTR_W = $clog2(SLOTS);
      logic [3:0][MANT_W-1:0] adj_q[2**PTR_W];
      logic [PTR_W-1:0] wr_ptr_q;
      logic [PTR_W-1:0] rd_ptr_q;
      logic pop;

      assign pop = scale_active && scale_phase == PH_W'(SCALE_PHASES - 1);

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          wr_ptr_q <= '0;
          rd_ptr_q <= '0;
        end else begin
          wr_ptr_q <= wr_ptr_q + PTR_W'(valid_q[2]);
          rd_ptr_q <= rd_ptr_q + PTR_W'(pop);
        end
      end

      always_ff @(posedge clk) begin
        if (valid_q[2]) begin
          adj_q[wr_ptr_q] <= {1'b0, ap2_q, 1'b0, dp2_q, br2_q, bi2_q};
        end
      end
      assign adj_ops = adj_q[rd_ptr_q];
    end

    // Stage 1: unpack and scale the floor to the block exponent
    always_ff @(posedge clk) begin
      if (in_valid) begin
        a1_q  <= in_blk.ent[0][MANT_W-1:0];
        br1_q <= in_blk.ent[1][MANT_W-1:0];
        bi1_q <= in_blk.ent[1][ENT_W-1:MANT_W];
        d1_q  <= in_blk.ent[3][MANT_W-1:0];
        fm1_q <= floor_mant(in_floor, in_blk.exp);
      end
    end

    // Stage 2: raise the pivots to the floor
    always_ff @(posedge clk) begin
      if (valid_q[1]) begin
        ap2_q <= (a1_q < $signed({1'b0, fm1_q[MANT_W-2:0]})) ? fm1_q[MANT_W-2:0] : a1_q[MANT_W-2:0];
        dp2_q <= (d1_q < $signed({1'b0, fm1_q[MANT_W-2:0]})) ? fm1_q[MANT_W-2:0] : d1_q[MANT_W-2:0];
        br2_q <= br1_q;
        bi2_q <= bi1_q;
        fm2_q <= fm1_q;
      end
    end

    // Count the determinant and adjugate phases. Inputs come at least INV_II
    // cycles apart, and every register read in a phase holds that long.
    if (DET_PHASES > 1) begin : g_det_serial
      logic [PH_W-1:0] phase_q;
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          phase_q <= '0;
        end else if (valid_q[2]) begin
          phase_q <= PH_W'(1);
        end else if (phase_q != '0) begin
          phase_q <= (phase_q == PH_W'(DET_PHASES - 1)) ? '0 : phase_q + 1'b1;
        end
      end
      assign det_phase = valid_q[2] ? '0 : phase_q;
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          det_act3_q <= 1'b0;
        end else begin
          det_act3_q <= valid_q[2] || phase_q != '0;
        end
      end
    end else begin : g_det_parallel
      assign det_phase = '0;
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          det_act3_q <= 1'b0;
        end else begin
          det_act3_q <= valid_q[2];
        end
      end
    end

    if (SCALE_PHASES > 1) begin : g_scale_serial
      logic [PH_W-1:0] phase_q;
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          phase_q <= '0;
        end else if (valid_q[SCALE_STAGE-1]) begin
          phase_q <= PH_W'(1);
        end else if (phase_q != '0) begin
          phase_q <= (phase_q == PH_W'(SCALE_PHASES - 1)) ? '0 : phase_q + 1'b1;
        end
      end
      assign scale_phase  = valid_q[SCALE_STAGE-1] ? '0 : phase_q;
      assign scale_active = valid_q[SCALE_STAGE-1] || phase_q != '0;
    end else begin : g_scale_parallel
      assign scale_phase  = '0;
      assign scale_active = valid_q[SCALE_STAGE-1];
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        scale_act_q <= 1'b0;
      end else begin
        scale_act_q <= scale_active;
      end
    end

    // Stage 3: partial products of a' d', re(b)^2 and im(b)^2, split at the
    // middle of the second factor. The pivots are below 2^23, so they are
    // taken as signed.
    always_ff @(posedge clk) begin
      for (int l = 0; l < DET_LANES; l++) begin
        int q;
        logic signed [MANT_W-1:0] a;
        logic signed [MANT_W-1:0] b;
        q = int'(det_phase) * DET_LANES + l;
        case (q)
          0: begin
            a = $signed({1'b0, ap2_q});
            b = $signed({1'b0, dp2_q});
          end
          1: begin
            a = br2_q;
            b = br2_q;
          end
          default: begin
            a = bi2_q;
            b = bi2_q;
          end
        endcase
        det_lo3_q[l] <= a * $signed({1'b0, b[HALF_W-1:0]});
        det_hi3_q[l] <= a * $signed(b[MANT_W-1:HALF_W]);
      end
      det_ph3_q <= det_phase;
      fdet3_q   <= (2 * MANT_W)'(fm2_q) << (MANT_W - 1);
    end

    // Stage 4: sum the partial products into the product's gather register
    always_ff @(posedge clk) begin
      if (det_act3_q) begin
        for (int l = 0; l < DET_LANES; l++) begin
          int q;
          q = int'(det_ph3_q) * DET_LANES + l;
          if (q < 3) begin
            det_prod_q[q] <= ((2 * MANT_W)'(det_hi3_q[l]) <<< HALF_W) + (2 * MANT_W)'(det_lo3_q[l]);
          end
        end
      end
      fdet4_q <= fdet3_q;
    end

    // Determinant, from here on one step per granule. The steps hold their
    // result until the next granule, so the reciprocal input stays put for
    // every adjugate phase.
    always_ff @(posedge clk) begin
      if (valid_q[DET_STAGE-1]) begin
        det5_q <= $signed({1'b0, det_prod_q[0]}) - $signed({1'b0, det_prod_q[1]}) -
            $signed({1'b0, det_prod_q[2]});
      end
      fdet5_q <= fdet4_q;
    end

    // Replace a determinant below the floor
    always_ff @(posedge clk) begin
      if (valid_q[DET_STAGE]) begin
        det6_q <= (det5_q < $signed({1'b0, fdet5_q})) ? {1'b0, fdet5_q} : det5_q;
      end
    end

    // Normalize to [2^23, 2^24)
    always_ff @(posedge clk) begin
      if (valid_q[DET_STAGE+1]) begin
        det7_q <= det6_q;
        k7_q   <= $signed(bit_length(64'(det6_q))) - K_W'(MANT_W);
      end
      if (valid_q[DET_STAGE+2]) begin
        dn8_q <= MANT_W'(det7_q >> k7_q);
      end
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
      for (int i = 7; i <= FLAG_LAST; i++) begin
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

    // Scale stage: partial products of the adjugate d' r, -b r, a' r
    always_ff @(posedge clk) begin
      for (int l = 0; l < SCALE_LANES; l++) begin
        int q;
        logic signed [MANT_W-1:0] v;
        q = int'(scale_phase) * SCALE_LANES + l;
        case (q)
          0: v = $signed({1'b0, adj_ops[2][MANT_W-2:0]});
          1: v = adj_ops[1];
          2: v = adj_ops[0];
          default: v = $signed({1'b0, adj_ops[3][MANT_W-2:0]});
        endcase
        scale_lo_q[l] <= v * $signed({1'b0, recip_y[R_LO_W-1:0]});
        scale_hi_q[l] <= v * $signed({1'b0, recip_y[RECIP_W-1:R_LO_W]});
      end
      scale_ph_q <= scale_phase;
    end

    // Sum the partial products into the gather register, negate b r
    always_ff @(posedge clk) begin
      if (scale_act_q) begin
        for (int l = 0; l < SCALE_LANES; l++) begin
          int q;
          logic signed [PROD_W-1:0] p;
          q = int'(scale_ph_q) * SCALE_LANES + l;
          p = (PROD_W'(scale_hi_q[l]) <<< R_LO_W) + PROD_W'(scale_lo_q[l]);
          scale_prod_q[q] <= (q == 1 || q == 2) ? -p : p;
        end
      end
    end

    dn_inv_bnorm #(
        .IN_W (PROD_W),
        .N    (4),
        .OUT_W(MANT_W)
    ) u_norm (
        .clk      (clk),
        .in_val   (scale_prod_q),
        .out_val  (norm_val),
        .out_shift(norm_shift),
        .out_zero (norm_zero)
    );

    // Exponent and Hermitian output block
    always_ff @(posedge clk) begin
      logic signed [XEXP_W-1:0] e;
      logic [3:0][ENT_W-1:0] ent;
      e = -XEXP_W'(47) - XEXP_W'(k_q[K_LAST]) - XEXP_W'(exp_q[LAT-1]) + XEXP_W'(norm_shift);
      ent[0] = {{MANT_W{1'b0}}, norm_val[0]};
      ent[1] = {norm_val[2], norm_val[1]};
      ent[2] = {-norm_val[2], norm_val[1]};
      ent[3] = {{MANT_W{1'b0}}, norm_val[3]};
      out_blk <= exp_clamp(ent, e, norm_zero);
    end

    assign out_valid = valid_q[LAT];
    assign out_flag  = flag_q[FLAG_LAST];
  end

endmodule
