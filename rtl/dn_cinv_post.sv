// Covariance inverter lane scaling

module dn_cinv_post
  import dn_pkg::*;
  import dn_cinv_pkg::*;
#(
    parameter  int NANT  = 32,
    parameter  int TAG_W = $clog2(NANT),
    localparam int COL_W = $clog2(NANT)
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   go,
    input  dn_post_mode_e                          mode,
    input  logic          [  TAG_W-1:0]            tag,
    input  logic          [        4:0]            pre_shift,
    input  logic          [RSQRT_W-1:0]            scale,
    input  logic          [        5:0]            diag_shift,
    input  logic          [ MANT_W-1:0]            diag_value,
    input  logic          [   NANT-1:0]            keep,
    input  logic                                   diag_en,
    input  logic          [  COL_W-1:0]            diag_lane,
    input  logic signed   [   NANT-1:0][ACC_W-1:0] acc_re,
    input  logic signed   [   NANT-1:0][ACC_W-1:0] acc_im,
    output logic                                   q_valid,
    output logic          [  TAG_W-1:0]            q_col,
    output logic          [   NANT-1:0][CPX_W-1:0] q_data,
    output logic                                   out_valid,
    output dn_post_mode_e                          out_mode,
    output logic          [  TAG_W-1:0]            out_tag,
    output logic          [   NANT-1:0][CPX_W-1:0] out_data,
    output logic                                   out_clamp
);

  // Accumulators are rounded by 8 + pre_shift bits, products by 25 bits for L and 26 for Vm
  localparam int PRE_BASE = 8;
  localparam int BIASED_W = ACC_W + 1;
  localparam int LOW_W = 13;
  localparam int PART_W = PRE_W + RSQRT_W - LOW_W + 1;
  localparam int PROD_W = PRE_W + RSQRT_W + 2;
  localparam int DIAG_W = MANT_W + RSQRT_W;

  typedef struct packed {
    logic valid;
    dn_post_mode_e mode;
    logic [TAG_W-1:0] tag;
    logic [4:0] pre_shift;
    logic [RSQRT_W-1:0] scale;
    logic [5:0] diag_shift;
    logic [NANT-1:0] keep;
    logic diag_en;
    logic [COL_W-1:0] diag_lane;
  } dn_post_ctl_t;

  // The later stages read only the mode, the lanes and the scale
  /* verilator lint_off UNUSEDSIGNAL */
  dn_post_ctl_t ctl_round_q;
  dn_post_ctl_t ctl_pre_q;
  dn_post_ctl_t ctl_part_q;
  dn_post_ctl_t ctl_prod_q;
  /* verilator lint_on UNUSEDSIGNAL */

  logic signed [NANT-1:0][BIASED_W-1:0] biased_re_q;
  logic signed [NANT-1:0][BIASED_W-1:0] biased_im_q;
  logic signed [NANT-1:0][PRE_W-1:0] pre_re_q;
  logic signed [NANT-1:0][PRE_W-1:0] pre_im_q;
  logic [NANT-1:0] pre_clamp_q;
  logic signed [NANT-1:0][PRE_W+LOW_W:0] low_re_q;
  logic signed [NANT-1:0][PRE_W+LOW_W:0] low_im_q;
  logic signed [NANT-1:0][PART_W-1:0] high_re_q;
  logic signed [NANT-1:0][PART_W-1:0] high_im_q;
  logic [NANT-1:0] part_neg_re_q;
  logic [NANT-1:0] part_neg_im_q;
  logic [NANT-1:0] part_clamp_q;
  logic signed [NANT-1:0][PROD_W-1:0] prod_re_q;
  logic signed [NANT-1:0][PROD_W-1:0] prod_im_q;
  logic [NANT-1:0] prod_clamp_q;
  logic [DIAG_W-1:0] diag_prod_q;
  logic [MANT_W-1:0] diag_round_q;
  logic [MANT_W-1:0] diag_part_q;
  logic [MANT_W-1:0] diag_out_q;

  // Control pipeline
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctl_round_q <= '0;
      ctl_pre_q   <= '0;
      ctl_part_q  <= '0;
      ctl_prod_q  <= '0;
      out_valid   <= 1'b0;
    end else begin
      ctl_round_q.valid <= go;
      ctl_round_q.mode <= mode;
      ctl_round_q.tag <= tag;
      ctl_round_q.pre_shift <= pre_shift;
      ctl_round_q.scale <= scale;
      ctl_round_q.diag_shift <= diag_shift;
      ctl_round_q.keep <= keep;
      ctl_round_q.diag_en <= diag_en;
      ctl_round_q.diag_lane <= diag_lane;
      ctl_pre_q <= ctl_round_q;
      ctl_part_q <= ctl_pre_q;
      ctl_prod_q <= ctl_part_q;
      out_valid <= ctl_prod_q.valid && ctl_prod_q.mode != POST_QCOL;
    end
  end

  always_ff @(posedge clk) begin
    out_mode <= ctl_prod_q.mode;
    out_tag  <= ctl_prod_q.tag;
  end

  // Add the rounding bias of each accumulator, one less for a negative one
  always_ff @(posedge clk) begin
    logic signed [BIASED_W-1:0] half;
    half = BIASED_W'(1) <<< (PRE_BASE - 1 + int'(pre_shift));
    for (int i = 0; i < NANT; i++) begin
      biased_re_q[i] <= BIASED_W'($signed(acc_re[i])) + half - BIASED_W'(acc_re[i][ACC_W-1]);
      biased_im_q[i] <= BIASED_W'($signed(acc_im[i])) + half - BIASED_W'(acc_im[i][ACC_W-1]);
    end
  end

  // Shift and clamp to 26 bits for L, 28 for Vm and 24 for Q
  always_ff @(posedge clk) begin
    int width;
    unique case (ctl_round_q.mode)
      POST_CHOL: width = 26;
      POST_TRI:  width = 28;
      default:   width = HALF_W;
    endcase
    for (int i = 0; i < NANT; i++) begin
      logic signed [BIASED_W-1:0] re;
      logic signed [BIASED_W-1:0] im;
      re = ($signed(biased_re_q[i]) >>> PRE_BASE) >>> ctl_round_q.pre_shift;
      im = ($signed(biased_im_q[i]) >>> PRE_BASE) >>> ctl_round_q.pre_shift;
      pre_re_q[i] <= PRE_W'(sat(64'(re), width));
      pre_im_q[i] <= PRE_W'(sat(64'(im), width));
      pre_clamp_q[i] <= ctl_round_q.keep[i] && (clamps(64'(re), width) || clamps(64'(im), width));
    end
  end

  // Inverse columns leave after the clamp
  always_comb begin
    for (int i = 0; i < NANT; i++) begin
      q_data[i] = ctl_pre_q.keep[i] ? {pre_im_q[i][HALF_W-1:0], pre_re_q[i][HALF_W-1:0]} : '0;
    end
  end

  assign q_valid = ctl_pre_q.valid && ctl_pre_q.mode == POST_QCOL;
  assign q_col   = ctl_pre_q.tag;

  // Multiply by the scale in two parts
  always_ff @(posedge clk) begin
    for (int i = 0; i < NANT; i++) begin
      low_re_q[i] <= $signed(pre_re_q[i]) * $signed({1'b0, ctl_pre_q.scale[LOW_W-1:0]});
      low_im_q[i] <= $signed(pre_im_q[i]) * $signed({1'b0, ctl_pre_q.scale[LOW_W-1:0]});
      high_re_q[i] <= $signed(pre_re_q[i]) * $signed({1'b0, ctl_pre_q.scale[RSQRT_W-1:LOW_W]});
      high_im_q[i] <= $signed(pre_im_q[i]) * $signed({1'b0, ctl_pre_q.scale[RSQRT_W-1:LOW_W]});
      part_neg_re_q[i] <= pre_re_q[i][PRE_W-1];
      part_neg_im_q[i] <= pre_im_q[i][PRE_W-1];
    end
    part_clamp_q <= pre_clamp_q;
  end

  // Sum the parts with the rounding bias of the product
  always_ff @(posedge clk) begin
    logic signed [PROD_W-1:0] half;
    half = (ctl_part_q.mode == POST_TRI) ? PROD_W'(1) <<< 25 : PROD_W'(1) <<< 24;
    for (int i = 0; i < NANT; i++) begin
      prod_re_q[i] <= (PROD_W'($signed(
          high_re_q[i]
      )) <<< LOW_W) + PROD_W'($signed(
          low_re_q[i]
      )) + half - PROD_W'(part_neg_re_q[i]);
      prod_im_q[i] <= (PROD_W'($signed(
          high_im_q[i]
      )) <<< LOW_W) + PROD_W'($signed(
          low_im_q[i]
      )) + half - PROD_W'(part_neg_im_q[i]);
    end
    prod_clamp_q <= part_clamp_q;
  end

  // Diagonal entry on its own: pm y rounded by 35 - e for L, y rounded by 35 + e + gv for Vm
  always_ff @(posedge clk) begin
    logic [DIAG_W:0] biased;
    diag_prod_q <= diag_value * scale;
    biased = {1'b0, diag_prod_q} + ((DIAG_W + 1)'(1) << (ctl_round_q.diag_shift - 1'b1));
    diag_round_q <= MANT_W'(biased >> ctl_round_q.diag_shift);
    diag_part_q  <= diag_round_q;
    diag_out_q   <= diag_part_q;
  end

  // Shift and clamp the product, negate Vm, and place the diagonal
  always_ff @(posedge clk) begin
    logic clamp;
    clamp = 1'b0;
    for (int i = 0; i < NANT; i++) begin
      logic signed [PROD_W-1:0] re;
      logic signed [PROD_W-1:0] im;
      logic signed [63:0] re_sat;
      logic signed [63:0] im_sat;
      if (ctl_prod_q.mode == POST_TRI) begin
        re = $signed(prod_re_q[i]) >>> 26;
        im = $signed(prod_im_q[i]) >>> 26;
      end else begin
        re = $signed(prod_re_q[i]) >>> 25;
        im = $signed(prod_im_q[i]) >>> 25;
      end
      re_sat = sat(64'(re), HALF_W);
      im_sat = sat(64'(im), HALF_W);
      if (ctl_prod_q.diag_en && COL_W'(i) == ctl_prod_q.diag_lane) begin
        out_data[i] <= {HALF_W'(0), diag_out_q};
      end else if (ctl_prod_q.keep[i]) begin
        out_data[i] <= (ctl_prod_q.mode == POST_TRI) ? pack(
            -re_sat, -im_sat
        ) : pack(
            re_sat, im_sat
        );
        clamp = clamp || prod_clamp_q[i] || clamps(64'(re), HALF_W) || clamps(64'(im), HALF_W);
      end else begin
        out_data[i] <= '0;
      end
    end
    out_clamp <= clamp;
  end

endmodule
