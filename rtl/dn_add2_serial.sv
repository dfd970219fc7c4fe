// Three-operand 2x2 block adder on one alignment lane

module dn_add2_serial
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

  // Operands, held for the 24 phases of a granule
  dn_blk_t opnd_q[NOP];
  logic [NOP-1:0] used_q;
  logic [NOP-1:0] neg_q;
  logic [NOP-1:0] live_q;
  logic start_q;

  // Alignment of the granule
  logic [D_W-1:0] dist_q[NOP];
  logic signed [XEXP_W-1:0] emax_q;
  logic any_live_q;

  // Phase counters, operand within component
  logic run_q;
  logic [1:0] op_q;
  logic [2:0] comp_q;

  // One operand component per cycle: select, align, round, add
  logic [MANT_W-1:0] mant1_q;
  logic [D_W-1:0] dist1_q;
  logic used1_q;
  logic neg1_q;
  logic [1:0] op1_q;
  logic valid1_q;
  logic [Y_W-1:0] y2_q;
  logic sign2_q;
  logic [1:0] op2_q;
  logic valid2_q;
  logic signed [Y_W-1:0] v3_q;
  logic [1:0] op3_q;
  logic valid3_q;
  logic signed [SUM_W-1:0] acc_q;
  logic signed [SUM_W-1:0] sum;
  logic sum_valid;

  logic norm_valid;
  logic [2:0] norm_idx;
  logic [MANT_W-1:0] norm_val;
  logic signed [BEXP_W-1:0] norm_exp;

  // Register the operands
  always_ff @(posedge clk) begin
    if (in_valid) begin
      opnd_q[0] <= in_x;
      opnd_q[1] <= in_y;
      opnd_q[2] <= in_w;
      used_q <= {in_sw[0], in_sy[0], in_sx[0]};
      neg_q <= {in_sw[1], in_sy[1], in_sx[1]};
      live_q <= {
        in_sw[0] && (in_w.ent != '0), in_sy[0] && (in_y.ent != '0), in_sx[0] && (in_x.ent != '0)
      };
    end
  end

  // Find the largest live exponent and each operand's distance below it
  always_ff @(posedge clk) begin
    if (start_q) begin
      logic signed [XEXP_W-1:0] em;
      em = XEXP_W'(BEXP_MIN);
      for (int o = 0; o < NOP; o++) begin
        if (live_q[o] && XEXP_W'(opnd_q[o].exp) > em) begin
          em = XEXP_W'(opnd_q[o].exp);
        end
      end
      for (int o = 0; o < NOP; o++) begin
        logic signed [XEXP_W-1:0] gap;
        gap = em - XEXP_W'(opnd_q[o].exp);
        dist_q[o] <= (gap > XEXP_W'(D_MAX) || gap < 0) ? D_W'(D_MAX) : D_W'(gap);
      end
      emax_q <= em - XEXP_W'(MANT_W);
      any_live_q <= (live_q != '0);
    end
  end

  // Count the phases
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_q <= 1'b0;
      run_q   <= 1'b0;
      op_q    <= '0;
      comp_q  <= '0;
    end else begin
      start_q <= in_valid;
      if (start_q) begin
        run_q  <= 1'b1;
        op_q   <= '0;
        comp_q <= '0;
      end else if (run_q) begin
        op_q <= (op_q == 2'(NOP - 1)) ? '0 : op_q + 1'b1;
        if (op_q == 2'(NOP - 1)) begin
          comp_q <= comp_q + 1'b1;
          run_q  <= comp_q != 3'(NCOMP - 1);
        end
      end
    end
  end

  // Select one component of one operand
  always_ff @(posedge clk) begin
    logic [3:0][ENT_W-1:0] ent;
    ent = opnd_q[op_q].ent;
    mant1_q <= ent[comp_q[2:1]][comp_q[0]*MANT_W+:MANT_W];
    dist1_q <= dist_q[op_q];
    used1_q <= used_q[op_q];
    neg1_q  <= neg_q[op_q];
    op1_q   <= op_q;
  end

  // Align rhaz(m * 2^24, gap), keeping one bit below for rounding
  always_ff @(posedge clk) begin
    logic [MANT_W-1:0] mag;
    logic [A_W-1:0] wide;
    mag  = mant1_q[MANT_W-1] ? -mant1_q : mant1_q;
    wide = {mag, {MANT_W{1'b0}}};
    if (!used1_q) begin
      y2_q <= '0;
    end else if (dist1_q == '0) begin
      y2_q <= {wide, 1'b0};
    end else begin
      y2_q <= Y_W'(wide >> (dist1_q - 1'b1));
    end
    sign2_q <= mant1_q[MANT_W-1] ^ neg1_q;
    op2_q   <= op1_q;
  end

  // Round half away from zero and apply the sign
  always_ff @(posedge clk) begin
    logic [Y_W-1:0] r;
    r = (y2_q + Y_W'(1)) >> 1;
    v3_q  <= sign2_q ? -$signed(r) : $signed(r);
    op3_q <= op2_q;
  end

  // Exact sum of the three operands of a component
  assign sum = ((op3_q == '0) ? '0 : acc_q) + SUM_W'(v3_q);
  assign sum_valid = valid3_q && op3_q == 2'(NOP - 1);

  always_ff @(posedge clk) begin
    acc_q <= sum;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid1_q <= 1'b0;
      valid2_q <= 1'b0;
      valid3_q <= 1'b0;
    end else begin
      valid1_q <= run_q;
      valid2_q <= valid1_q;
      valid3_q <= valid2_q;
    end
  end

  dn_inv_snorm #(
      .IN_W(SUM_W),
      .N   (NCOMP)
  ) u_norm (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sum_valid),
      .in_val   (sum),
      .in_exp   (emax_q),
      .in_clear (!any_live_q),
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
