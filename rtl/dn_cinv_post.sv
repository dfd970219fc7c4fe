// Covariance inverter lane scaling

module dn_cinv_post
  import dn_pkg::*;
  import dn_cinv_pkg::*;
#(
    parameter  int NANT  = 32,
    localparam int COL_W = $clog2(NANT)
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   go,
    input  dn_post_mode_e                          mode,
    input  logic          [  COL_W-1:0]            tag,
    input  logic          [        6:0]            pre_shift,
    input  logic          [        4:0]            pre_width,
    input  logic          [RSQRT_W-1:0]            scale,
    input  logic          [        6:0]            post_shift,
    input  logic          [        6:0]            diag_shift,
    input  logic          [  PRE_W-1:0]            diag_value,
    input  logic                                   negate,
    input  logic          [   NANT-1:0]            keep,
    input  logic                                   diag_en,
    input  logic          [  COL_W-1:0]            diag_lane,
    input  logic signed   [   NANT-1:0][ACC_W-1:0] acc_re,
    input  logic signed   [   NANT-1:0][ACC_W-1:0] acc_im,
    output logic                                   q_valid,
    output logic          [  COL_W-1:0]            q_col,
    output logic          [   NANT-1:0][CPX_W-1:0] q_data,
    output logic                                   out_valid,
    output dn_post_mode_e                          out_mode,
    output logic          [  COL_W-1:0]            out_tag,
    output logic          [   NANT-1:0][CPX_W-1:0] out_data,
    output logic                                   out_clamp
);

  localparam int LOW_W = 13;
  localparam int PART_W = PRE_W + RSQRT_W - LOW_W + 1;
  localparam int PROD_W = PRE_W + RSQRT_W + 1;

  typedef struct packed {
    logic valid;
    dn_post_mode_e mode;
    logic [COL_W-1:0] tag;
    logic [RSQRT_W-1:0] scale;
    logic [6:0] post_shift;
    logic [6:0] diag_shift;
    logic negate;
    logic [NANT-1:0] keep;
    logic diag_en;
    logic [COL_W-1:0] diag_lane;
  } dn_post_ctl_t;

  dn_post_ctl_t ctl_pre_q;
  dn_post_ctl_t ctl_part_q;
  // The last stage reads only its shifts, lanes and sign
  /* verilator lint_off UNUSEDSIGNAL */
  dn_post_ctl_t ctl_prod_q;
  /* verilator lint_on UNUSEDSIGNAL */

  logic signed [NANT-1:0][PRE_W-1:0] pre_re_q;
  logic signed [NANT-1:0][PRE_W-1:0] pre_im_q;
  logic [NANT-1:0] pre_clamp_q;
  logic signed [NANT-1:0][PRE_W+LOW_W:0] low_re_q;
  logic signed [NANT-1:0][PRE_W+LOW_W:0] low_im_q;
  logic signed [NANT-1:0][PART_W-1:0] high_re_q;
  logic signed [NANT-1:0][PART_W-1:0] high_im_q;
  logic [NANT-1:0] part_clamp_q;
  logic signed [NANT-1:0][PROD_W-1:0] prod_re_q;
  logic signed [NANT-1:0][PROD_W-1:0] prod_im_q;
  logic [NANT-1:0] prod_clamp_q;

  // Control pipeline
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctl_pre_q  <= '0;
      ctl_part_q <= '0;
      ctl_prod_q <= '0;
      out_valid  <= 1'b0;
    end else begin
      ctl_pre_q.valid <= go;
      ctl_pre_q.mode <= mode;
      ctl_pre_q.tag <= tag;
      ctl_pre_q.scale <= scale;
      ctl_pre_q.post_shift <= post_shift;
      ctl_pre_q.diag_shift <= diag_shift;
      ctl_pre_q.negate <= negate;
      ctl_pre_q.keep <= keep;
      ctl_pre_q.diag_en <= diag_en;
      ctl_pre_q.diag_lane <= diag_lane;
      ctl_part_q <= ctl_pre_q;
      ctl_prod_q <= ctl_part_q;
      out_valid <= ctl_prod_q.valid && ctl_prod_q.mode != POST_QCOL;
    end
  end

  always_ff @(posedge clk) begin
    out_mode <= ctl_prod_q.mode;
    out_tag  <= ctl_prod_q.tag;
  end

  // Round and clamp each accumulator, or take the diagonal operand
  always_ff @(posedge clk) begin
    for (int i = 0; i < NANT; i++) begin
      logic signed [63:0] re;
      logic signed [63:0] im;
      re = rhaz(64'($signed(acc_re[i])), int'(pre_shift));
      im = rhaz(64'($signed(acc_im[i])), int'(pre_shift));
      if (diag_en && COL_W'(i) == diag_lane) begin
        pre_re_q[i] <= diag_value;
        pre_im_q[i] <= '0;
        pre_clamp_q[i] <= 1'b0;
      end else begin
        pre_re_q[i] <= PRE_W'(sat(re, int'(pre_width)));
        pre_im_q[i] <= PRE_W'(sat(im, int'(pre_width)));
        pre_clamp_q[i] <= keep[i] && (clamps(re, int'(pre_width)) || clamps(im, int'(pre_width)));
      end
    end
  end

  // Inverse columns leave after the first stage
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
      low_re_q[i]  <= $signed(pre_re_q[i]) * $signed({1'b0, ctl_pre_q.scale[LOW_W-1:0]});
      low_im_q[i]  <= $signed(pre_im_q[i]) * $signed({1'b0, ctl_pre_q.scale[LOW_W-1:0]});
      high_re_q[i] <= $signed(pre_re_q[i]) * $signed({1'b0, ctl_pre_q.scale[RSQRT_W-1:LOW_W]});
      high_im_q[i] <= $signed(pre_im_q[i]) * $signed({1'b0, ctl_pre_q.scale[RSQRT_W-1:LOW_W]});
    end
    part_clamp_q <= pre_clamp_q;
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < NANT; i++) begin
      prod_re_q[i] <= (PROD_W'($signed(high_re_q[i])) <<< LOW_W) + PROD_W'($signed(low_re_q[i]));
      prod_im_q[i] <= (PROD_W'($signed(high_im_q[i])) <<< LOW_W) + PROD_W'($signed(low_im_q[i]));
    end
    prod_clamp_q <= part_clamp_q;
  end

  // Round and clamp the product, negate off the diagonal where asked, and clear the other lanes
  always_ff @(posedge clk) begin
    logic clamp;
    clamp = 1'b0;
    for (int i = 0; i < NANT; i++) begin
      logic signed [63:0] re;
      logic signed [63:0] im;
      logic diag;
      logic [6:0] shift;
      diag = ctl_prod_q.diag_en && COL_W'(i) == ctl_prod_q.diag_lane;
      shift = diag ? ctl_prod_q.diag_shift : ctl_prod_q.post_shift;
      re = rhaz(64'($signed(prod_re_q[i])), int'(shift));
      im = rhaz(64'($signed(prod_im_q[i])), int'(shift));
      if (diag) begin
        out_data[i] <= pack(sat(re, HALF_W), 64'sd0);
      end else if (ctl_prod_q.keep[i]) begin
        out_data[i] <= ctl_prod_q.negate ? pack(
            -sat(re, HALF_W), -sat(im, HALF_W)
        ) : pack(
            sat(re, HALF_W), sat(im, HALF_W)
        );
        clamp = clamp || prod_clamp_q[i] || clamps(re, HALF_W) || clamps(im, HALF_W);
      end else begin
        out_data[i] <= '0;
      end
    end
    out_clamp <= clamp;
  end

endmodule
