// Three-operand 2x2 block adder

module dn_add2
  import dn_pkg::*;
  import dn_inv_pkg::*;
#(
    parameter int INV_II = 1
) (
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

  // Use the single-lane form where the issue interval allows it
  if (INV_II >= SERIAL_II) begin : g_single
    dn_add2_serial u_serial (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(in_valid),
        .in_x(in_x),
        .in_sx(in_sx),
        .in_y(in_y),
        .in_sy(in_sy),
        .in_w(in_w),
        .in_sw(in_sw),
        .out_valid(out_valid),
        .out_blk(out_blk)
    );
  end else begin : g_lanes
    localparam int NOP = 3;
    localparam int NCOMP = 8;
    localparam int A_W = 2 * MANT_W;
    localparam int Y_W = A_W + 1;
    localparam int SUM_W = A_W + 3;
    localparam int D_W = 6;
    localparam int D_MAX = 50;
    localparam int PHASES = serial_phases(INV_II, NCOMP);
    localparam int LANES = NCOMP / PHASES;
    localparam int PH_W = (PHASES > 1) ? $clog2(PHASES) : 1;
    localparam int LAT = add2_lat(INV_II);

    if (PHASES * LANES != NCOMP) begin : g_phase_check
      $error("dn_add2: INV_II %0d does not divide the eight components", INV_II);
    end

    // Stage 1: operands, held until the last phase has read them
    dn_blk_t opnd1_q[NOP];
    logic [NOP-1:0] used1_q;
    logic [NOP-1:0] neg1_q;
    logic [NOP-1:0] live1_q;
    logic [PH_W-1:0] phase;
    logic active;

    // Stage 2: alignment shifts and the components of one phase
    logic [NOP-1:0][LANES-1:0][MANT_W-1:0] mant2_q;
    logic [NOP-1:0] used2_q;
    logic [NOP-1:0] neg2_q;
    logic [D_W-1:0] dist2_q[NOP];
    logic signed [XEXP_W-1:0] emax2_q;
    logic live2_q;
    logic [PH_W-1:0] ph2_q;

    // Stages 3 to 5: aligned values and their sum
    logic [Y_W-1:0] y3_q[NOP][LANES];
    logic [NOP-1:0][LANES-1:0] sign3_q;
    logic [PH_W-1:0] ph3_q;
    logic signed [Y_W-1:0] v4_q[NOP][LANES];
    logic [PH_W-1:0] ph4_q;
    logic [NCOMP-1:0][SUM_W-1:0] sum_q;
    logic act2_q;
    logic act3_q;
    logic act4_q;

    logic [LAT:1] valid_q;
    logic signed [XEXP_W-1:0] exp_q[3:LAT-1];
    logic live_q[3:LAT-1];

    logic [NCOMP-1:0][MANT_W-1:0] norm_val;
    logic signed [7:0] norm_shift;
    logic norm_zero;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        valid_q <= '0;
      end else begin
        valid_q <= {valid_q[LAT-1:1], in_valid};
      end
    end

    // Stage 1: register, find the operands that set the alignment
    always_ff @(posedge clk) begin
      if (in_valid) begin
        opnd1_q[0] <= in_x;
        opnd1_q[1] <= in_y;
        opnd1_q[2] <= in_w;
        used1_q <= {in_sw[0], in_sy[0], in_sx[0]};
        neg1_q <= {in_sw[1], in_sy[1], in_sx[1]};
        live1_q <= {
          in_sw[0] && (in_w.ent != '0), in_sy[0] && (in_y.ent != '0), in_sx[0] && (in_x.ent != '0)
        };
      end
    end

    // Count the phases of a granule, starting one cycle after its input
    if (PHASES > 1) begin : g_serial
      logic [PH_W-1:0] phase_q;
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          phase_q <= '0;
        end else if (valid_q[1]) begin
          phase_q <= PH_W'(1);
        end else if (phase_q != '0) begin
          phase_q <= phase_q + 1'b1;
        end
      end
      assign phase  = valid_q[1] ? '0 : phase_q;
      assign active = valid_q[1] || phase_q != '0;
    end else begin : g_parallel
      assign phase  = '0;
      assign active = valid_q[1];
    end

    // Stage 2: largest live exponent, each operand's distance below it, and
    // the components of this phase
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
        for (int l = 0; l < LANES; l++) begin
          int c;
          c = int'(phase) * LANES + l;
          mant2_q[o][l] <= opnd1_q[o].ent[c/2][(c%2)*MANT_W+:MANT_W];
        end
      end
      used2_q <= used1_q;
      neg2_q  <= neg1_q;
      emax2_q <= em;
      live2_q <= (live1_q != '0);
      ph2_q   <= phase;
    end

    // Stage 3: align rhaz(m * 2^24, gap), keeping one bit below for rounding
    always_ff @(posedge clk) begin
      for (int o = 0; o < NOP; o++) begin
        for (int l = 0; l < LANES; l++) begin
          logic [MANT_W-1:0] mag;
          logic [A_W-1:0] wide;
          mag  = mant2_q[o][l][MANT_W-1] ? -mant2_q[o][l] : mant2_q[o][l];
          wide = {mag, {MANT_W{1'b0}}};
          if (!used2_q[o]) begin
            y3_q[o][l] <= '0;
          end else if (dist2_q[o] == '0) begin
            y3_q[o][l] <= {wide, 1'b0};
          end else begin
            y3_q[o][l] <= Y_W'(wide >> (dist2_q[o] - 1'b1));
          end
          sign3_q[o][l] <= mant2_q[o][l][MANT_W-1] ^ neg2_q[o];
        end
      end
      ph3_q <= ph2_q;
      exp_q[3] <= emax2_q;
      live_q[3] <= live2_q;
      for (int i = 4; i < LAT; i++) begin
        exp_q[i]  <= exp_q[i-1];
        live_q[i] <= live_q[i-1];
      end
    end

    // Stage 4: round half away from zero and apply the sign
    always_ff @(posedge clk) begin
      for (int o = 0; o < NOP; o++) begin
        for (int l = 0; l < LANES; l++) begin
          logic [Y_W-1:0] r;
          r = (y3_q[o][l] + Y_W'(1)) >> 1;
          v4_q[o][l] <= sign3_q[o][l] ? -$signed(r) : $signed(r);
        end
      end
      ph4_q <= ph3_q;
    end

    // Active flags of the phase pipeline
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        act2_q <= 1'b0;
        act3_q <= 1'b0;
        act4_q <= 1'b0;
      end else begin
        act2_q <= active;
        act3_q <= act2_q;
        act4_q <= act3_q;
      end
    end

    // Stage 5: exact sum into the gather register of each component
    always_ff @(posedge clk) begin
      if (act4_q) begin
        for (int l = 0; l < LANES; l++) begin
          sum_q[int'(ph4_q)*LANES+l] <= SUM_W'(v4_q[0][l]) + SUM_W'(v4_q[1][l]) + SUM_W'(v4_q[2][l]);
        end
      end
    end

    dn_inv_bnorm #(
        .IN_W (SUM_W),
        .N    (NCOMP),
        .OUT_W(MANT_W)
    ) u_norm (
        .clk      (clk),
        .in_val   (sum_q),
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
          ent, exp_q[LAT-1] - XEXP_W'(MANT_W) + XEXP_W'(norm_shift), norm_zero || !live_q[LAT-1]
      );
    end

    assign out_valid = valid_q[LAT];
  end

endmodule
