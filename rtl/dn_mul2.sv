// 2x2 complex block multiplier

module dn_mul2
  import dn_pkg::*;
  import dn_inv_pkg::*;
#(
    parameter int INV_II = 1
) (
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

  // Use the single-lane form where the issue interval allows it
  if (INV_II >= SERIAL_II) begin : g_single
    dn_mul2_serial u_serial (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(in_valid),
        .in_x(in_x),
        .in_opx(in_opx),
        .in_y(in_y),
        .in_opy(in_opy),
        .out_valid(out_valid),
        .out_blk(out_blk)
    );
  end else begin : g_lanes
    localparam int P_W = 2 * MANT_W;
    localparam int T_W = P_W + 1;
    localparam int S_W = P_W + 2;
    localparam int HALF_W = MANT_W / 2;
    localparam int LO_W = MANT_W + HALF_W + 1;
    localparam int HI_W = MANT_W + HALF_W;
    localparam int NTERM = 8;
    localparam int PHASES = serial_phases(INV_II, NTERM);
    localparam int LANES = NTERM / PHASES;
    localparam int PH_W = (PHASES > 1) ? $clog2(PHASES) : 1;
    localparam int LAT = mul2_lat(INV_II);

    if (PHASES * LANES != NTERM) begin : g_phase_check
      $error("dn_mul2: INV_II %0d does not divide the eight product terms", INV_II);
    end

    // Operands of the phase issued this cycle
    logic [PH_W-1:0] phase;
    logic active;
    logic [3:0][ENT_W-1:0] x_src;
    logic [3:0][ENT_W-1:0] y_src;
    logic [1:0] opx_src;
    logic [1:0] opy_src;

    // Stage 1: routed operands per lane, {xr, xi, yr, yi}
    logic signed [MANT_W-1:0] op1_q[LANES][4];
    logic [PH_W-1:0] ph1_q;
    logic act1_q;
    logic conj_x1_q;
    logic conj_y1_q;
    logic neg1_q;

    // Stage 2: partial products of {xr yr, xi yi, xr yi, xi yr}
    logic signed [LO_W-1:0] lo2_q[LANES][4];
    logic signed [HI_W-1:0] hi2_q[LANES][4];
    logic [PH_W-1:0] ph2_q;
    logic act2_q;
    logic conj_x2_q;
    logic conj_y2_q;
    logic neg2_q;

    // Stage 3: real products
    logic signed [P_W-1:0] prod3_q[LANES][4];
    logic [PH_W-1:0] ph3_q;
    logic act3_q;
    logic conj_x3_q;
    logic conj_y3_q;
    logic neg3_q;

    // Stage 4: complex product terms
    logic signed [T_W-1:0] term4_q[LANES][2];
    logic [PH_W-1:0] ph4_q;
    logic act4_q;

    // Stage 5 onwards: entry sums, gathered over the phases
    logic [7:0][S_W-1:0] sum_q;

    logic [LAT:1] valid_q;
    logic signed [XEXP_W-1:0] exp_q[1:LAT-1];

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
        valid_q <= {valid_q[LAT-1:1], in_valid};
      end
    end

    always_ff @(posedge clk) begin
      exp_q[1] <= XEXP_W'(in_x.exp) + XEXP_W'(in_y.exp);
      for (int i = 2; i < LAT; i++) begin
        exp_q[i] <= exp_q[i-1];
      end
    end

    // Count the phases of a granule. Inputs come at least INV_II cycles apart,
    // so the held operands stay until the last phase has read them.
    if (PHASES > 1) begin : g_serial
      logic [3:0][ENT_W-1:0] x_hold_q;
      logic [3:0][ENT_W-1:0] y_hold_q;
      logic [1:0] opx_hold_q;
      logic [1:0] opy_hold_q;
      logic [PH_W-1:0] phase_q;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          phase_q <= '0;
        end else if (in_valid) begin
          phase_q <= PH_W'(1);
        end else if (phase_q != '0) begin
          phase_q <= phase_q + 1'b1;
        end
      end

      always_ff @(posedge clk) begin
        if (in_valid) begin
          x_hold_q   <= in_x.ent;
          y_hold_q   <= in_y.ent;
          opx_hold_q <= in_opx;
          opy_hold_q <= in_opy;
        end
      end

      assign phase   = in_valid ? '0 : phase_q;
      assign active  = in_valid || phase_q != '0;
      assign x_src   = in_valid ? in_x.ent : x_hold_q;
      assign y_src   = in_valid ? in_y.ent : y_hold_q;
      assign opx_src = in_valid ? in_opx : opx_hold_q;
      assign opy_src = in_valid ? in_opy : opy_hold_q;
    end else begin : g_parallel
      assign phase   = '0;
      assign active  = in_valid;
      assign x_src   = in_x.ent;
      assign y_src   = in_y.ent;
      assign opx_src = in_opx;
      assign opy_src = in_opy;
    end

    // Stage 1: pick the entries of each lane's term, transposed where the op
    // asks for it. Term t is Z[i][j] part k with t = 4 i + 2 j + k.
    always_ff @(posedge clk) begin
      for (int l = 0; l < LANES; l++) begin
        int t;
        int i;
        int j;
        int k;
        logic [ENT_W-1:0] xe;
        logic [ENT_W-1:0] ye;
        t  = int'(phase) * LANES + l;
        i  = t / 4;
        j  = (t / 2) % 2;
        k  = t % 2;
        xe = opx_src[0] ? entry(x_src, k, i) : entry(x_src, i, k);
        ye = opy_src[0] ? entry(y_src, j, k) : entry(y_src, k, j);
        op1_q[l][0] <= xe[MANT_W-1:0];
        op1_q[l][1] <= xe[ENT_W-1:MANT_W];
        op1_q[l][2] <= ye[MANT_W-1:0];
        op1_q[l][3] <= ye[ENT_W-1:MANT_W];
      end
      ph1_q <= phase;
      conj_x1_q <= opx_src[0];
      conj_y1_q <= opy_src[0];
      neg1_q <= opx_src[1] ^ opy_src[1];
    end

    // Stage 2: split each multiply at the middle of the y operand
    always_ff @(posedge clk) begin
      for (int l = 0; l < LANES; l++) begin
        for (int m = 0; m < 4; m++) begin
          logic signed [MANT_W-1:0] a;
          logic signed [MANT_W-1:0] b;
          a = op1_q[l][m%2];
          b = (m == 0 || m == 3) ? op1_q[l][2] : op1_q[l][3];
          lo2_q[l][m] <= LO_W'(a) * $signed({1'b0, b[HALF_W-1:0]});
          hi2_q[l][m] <= HI_W'(a) * HI_W'($signed(b[MANT_W-1:HALF_W]));
        end
      end
      ph2_q <= ph1_q;
      conj_x2_q <= conj_x1_q;
      conj_y2_q <= conj_y1_q;
      neg2_q <= neg1_q;
    end

    // Stage 3: sum the partial products
    always_ff @(posedge clk) begin
      for (int l = 0; l < LANES; l++) begin
        for (int m = 0; m < 4; m++) begin
          prod3_q[l][m] <= (P_W'(hi2_q[l][m]) <<< HALF_W) + P_W'(lo2_q[l][m]);
        end
      end
      ph3_q <= ph2_q;
      conj_x3_q <= conj_x2_q;
      conj_y3_q <= conj_y2_q;
      neg3_q <= neg2_q;
    end

    // Stage 4: complex products, with conjugation and negation folded into the signs
    always_ff @(posedge clk) begin
      for (int l = 0; l < LANES; l++) begin
        logic signed [T_W-1:0] rr;
        logic signed [T_W-1:0] ii;
        logic signed [T_W-1:0] ri;
        logic signed [T_W-1:0] ir;
        rr = T_W'(prod3_q[l][0]);
        ii = T_W'(prod3_q[l][1]);
        ri = T_W'(prod3_q[l][2]);
        ir = T_W'(prod3_q[l][3]);
        if (conj_x3_q ^ conj_y3_q) begin
          term4_q[l][0] <= neg3_q ? -rr - ii : rr + ii;
        end else begin
          term4_q[l][0] <= neg3_q ? ii - rr : rr - ii;
        end
        term4_q[l][1] <= ((conj_y3_q ^ neg3_q) ? -ri : ri) + ((conj_x3_q ^ neg3_q) ? -ir : ir);
      end
      ph4_q <= ph3_q;
    end

    // Active flags of the phase pipeline
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        act1_q <= 1'b0;
        act2_q <= 1'b0;
        act3_q <= 1'b0;
        act4_q <= 1'b0;
      end else begin
        act1_q <= active;
        act2_q <= act1_q;
        act3_q <= act2_q;
        act4_q <= act3_q;
      end
    end

    // Stage 5: add the two terms of each entry into its gather register
    if (LANES > 1) begin : g_pair_sum
      always_ff @(posedge clk) begin
        if (act4_q) begin
          for (int m = 0; m < LANES / 2; m++) begin
            int e;
            e = int'(ph4_q) * (LANES / 2) + m;
            for (int c = 0; c < 2; c++) begin
              sum_q[2*e+c] <= S_W'(term4_q[2*m][c]) + S_W'(term4_q[2*m+1][c]);
            end
          end
        end
      end
    end else begin : g_term_sum
      // One term per cycle: keep the first term of an entry until the second arrives
      logic signed [T_W-1:0] first_q[2];
      always_ff @(posedge clk) begin
        if (act4_q) begin
          if (!ph4_q[0]) begin
            first_q[0] <= term4_q[0][0];
            first_q[1] <= term4_q[0][1];
          end else begin
            for (int c = 0; c < 2; c++) begin
              sum_q[2*(int'(ph4_q)/2)+c] <= S_W'(first_q[c]) + S_W'(term4_q[0][c]);
            end
          end
        end
      end
    end

    dn_inv_bnorm #(
        .IN_W (S_W),
        .N    (8),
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
      out_blk <= exp_clamp(ent, exp_q[LAT-1] + XEXP_W'(norm_shift), norm_zero);
    end

    assign out_valid = valid_q[LAT];
  end

endmodule
