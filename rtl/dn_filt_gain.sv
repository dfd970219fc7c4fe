// Filter gain, SINR and weight scale

module dn_filt_gain
  import dn_pkg::*;
#(
    parameter int BW_W   = 46,
    parameter int EXP_W  = 14,
    parameter int TAG_W  = 1,
    parameter bit SHARED = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input logic               in_valid,
    input logic [LAYER_W-1:0] in_layer,
    input logic               in_active,
    input logic [   BW_W-1:0] in_bw,
    input logic [ MANT_W-1:0] in_mi_diag,
    input logic [ MANT_W-1:0] in_sigma,
    input logic [  EXP_W-1:0] in_gain_exp,
    input logic [  EXP_W-1:0] in_bw_exp,
    input logic [  EXP_W-1:0] in_inv_exp,
    input logic [ MANT_W-1:0] in_mx_gm,
    input logic [ HEXP_W-1:0] in_hexp,
    input logic [  TAG_W-1:0] in_tag,

    output logic               out_valid,
    output logic [LAYER_W-1:0] out_layer,
    output logic [ SINR_W-1:0] out_sinr,
    output logic [ WEXP_W-1:0] out_wexp,
    output logic [RECIP_W-1:0] out_rb,
    output logic [  EXP_W-1:0] out_wshift,
    output logic               out_flag,
    output logic [  TAG_W-1:0] out_tag
);

  localparam int OW_W = 2 * MANT_W;
  localparam int PS_W = MANT_W + RECIP_W;
  localparam int LEN_W = 7;
  localparam logic [MANT_W-1:0] ONE = MANT_W'(1) << (MANT_W - 1);

  typedef struct packed {
    logic [LAYER_W-1:0] layer;
    logic active;
    logic flag;
    logic [MANT_W-1:0] vb;
    logic signed [EXP_W-1:0] xb;
    logic signed [EXP_W-1:0] xo;
    logic signed [EXP_W-1:0] gain_exp;
    logic signed [EXP_W-1:0] bw_exp;
    logic [MANT_W-1:0] mx_gm;
    logic [HEXP_W-1:0] hexp;
    logic [TAG_W-1:0] tag;
  } ctx_t;

  // Normalized mantissa of a positive value, trunc(v, bitlen(v) - 24)
  function automatic logic [MANT_W-1:0] mantissa(input logic [63:0] value,
                                                 input logic [LEN_W-1:0] length);
    if (length > LEN_W'(MANT_W)) begin
      return MANT_W'(value >> (length - LEN_W'(MANT_W)));
    end
    return MANT_W'(value << (LEN_W'(MANT_W) - length));
  endfunction

  localparam int DEPTH = SHARED ? 4 : 13;

  logic [DEPTH-1:0] valid_q;
  ctx_t ctx1_q;
  ctx_t ctx2_q;
  ctx_t ctx3_q;
  ctx_t ctx4_q;
  logic signed [BW_W-1:0] bw1_q;
  logic signed [BW_W-1:0] bw2_q;
  logic signed [OW_W-1:0] ow1_q;
  logic signed [OW_W-1:0] ow2_q;
  logic signed [EXP_W-1:0] inv_exp1_q;
  logic signed [EXP_W-1:0] inv_exp2_q;
  logic [LEN_W-1:0] len_bw2_q;
  logic [LEN_W-1:0] len_ow2_q;
  logic bw_pos2_q;
  logic ow_pos2_q;
  logic bw_pos3_q;
  logic ow_pos3_q;
  logic [MANT_W-1:0] vo3_q;
  logic [MANT_W-1:0] vo4_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[DEPTH-2:0], in_valid};
    end
  end

  // Form the complement numerator sigma_m * [A^-1]_ll
  always_ff @(posedge clk) begin
    ctx1_q.layer <= in_layer;
    ctx1_q.active <= in_active;
    ctx1_q.flag <= 1'b0;
    ctx1_q.vb <= '0;
    ctx1_q.xb <= '0;
    ctx1_q.xo <= '0;
    ctx1_q.gain_exp <= in_gain_exp;
    ctx1_q.bw_exp <= in_bw_exp;
    ctx1_q.mx_gm <= in_mx_gm;
    ctx1_q.hexp <= in_hexp;
    ctx1_q.tag <= in_tag;
    bw1_q <= in_bw;
    ow1_q <= $signed({1'b0, in_sigma}) * $signed(in_mi_diag);
    inv_exp1_q <= in_inv_exp;
  end

  // Measure both values
  always_ff @(posedge clk) begin
    ctx2_q <= ctx1_q;
    bw2_q <= bw1_q;
    ow2_q <= ow1_q;
    inv_exp2_q <= inv_exp1_q;
    bw_pos2_q <= (bw1_q > 0);
    ow_pos2_q <= (ow1_q > 0);
    len_bw2_q <= bit_length(64'(bw1_q));
    len_ow2_q <= bit_length(64'(ow1_q));
  end

  // Normalize to [2^23, 2^24) with their exponents
  always_ff @(posedge clk) begin
    ctx3_q <= ctx2_q;
    ctx3_q.vb <= mantissa(64'(bw2_q), len_bw2_q);
    ctx3_q.xb <= ctx2_q.bw_exp + EXP_W'(len_bw2_q) - EXP_W'(1);
    ctx3_q.xo <= inv_exp2_q + EXP_W'(len_ow2_q) - EXP_W'(1);
    vo3_q <= mantissa(64'(ow2_q), len_ow2_q);
    bw_pos3_q <= bw_pos2_q;
    ow_pos3_q <= ow_pos2_q;
  end

  // Clamp the gain and the complement
  always_ff @(posedge clk) begin
    ctx4_q <= ctx3_q;
    if (!bw_pos3_q || (ctx3_q.xb < -EXP_W'(16))) begin
      ctx4_q.vb   <= ONE;
      ctx4_q.xb   <= -EXP_W'(16);
      ctx4_q.flag <= ctx3_q.active;
    end
    vo4_q <= vo3_q;
    if (!ow_pos3_q || (ctx3_q.xo < -EXP_W'(24))) begin
      vo4_q <= ONE;
      ctx4_q.xo <= -EXP_W'(24);
    end else if (ctx3_q.xo >= 0) begin
      vo4_q <= ONE;
      ctx4_q.xo <= '0;
    end
  end

  // SINR product and weight magnitude
  ctx_t ctx6_q;
  ctx_t ctx7_q;
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_t ctx8_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PS_W-1:0] ps6_q;
  logic [PS_W-1:0] ps7_q;
  logic [PS_W-1:0] mw6_q;
  logic [RECIP_W-1:0] rb6_q;
  logic [RECIP_W-1:0] rb7_q;
  logic [RECIP_W-1:0] rb8_q;
  logic [LEN_W-1:0] len_ps7_q;
  logic [LEN_W-1:0] len_mw7_q;
  logic [10:0] mm8_q;
  logic signed [EXP_W-1:0] sinr_exp8_q;
  logic signed [EXP_W-1:0] wshift8_q;
  logic signed [EXP_W-1:0] wexp8_q;
  logic zero_w8_q;

  if (!SHARED) begin : g_two_recip
    // Two reciprocals. Their valid and tag outputs are not needed because valid_q tracks the
    // same latency.
    logic [RECIP_W-1:0] rb;
    logic [RECIP_W-1:0] ro;
    ctx_t ctx5;
    /* verilator lint_off UNUSEDSIGNAL */
    logic rb_valid;
    logic ro_valid;
    logic ro_tag;
    /* verilator lint_on UNUSEDSIGNAL */

    dn_recip #(
        .TAG_W($bits(ctx_t))
    ) u_recip_gain (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(valid_q[3]),
        .in_x(ctx4_q.vb),
        .in_tag(ctx4_q),
        .out_valid(rb_valid),
        .out_y(rb),
        .out_tag(ctx5)
    );

    dn_recip #(
        .TAG_W(1)
    ) u_recip_complement (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(valid_q[3]),
        .in_x(vo4_q),
        .in_tag(1'b0),
        .out_valid(ro_valid),
        .out_y(ro),
        .out_tag(ro_tag)
    );

    always_ff @(posedge clk) begin
      ctx6_q <= ctx5;
      rb6_q  <= rb;
      ps6_q  <= PS_W'(ctx5.vb) * PS_W'(ro);
      mw6_q  <= PS_W'(ctx5.mx_gm) * PS_W'(rb);
    end

    assign out_valid = valid_q[DEPTH-1];
  end else begin : g_serial_recip
    // One serial unit takes the gain reciprocal with the weight magnitude, then the complement
    // reciprocal with the SINR product. Layers must come at least FILT_GAIN_GAP cycles apart.
    ctx_t hold_ctx_q;
    logic [MANT_W-1:0] hold_vo_q;
    logic [RECIP_W-1:0] hold_rb_q;
    logic second_q;
    logic valid6_q;
    logic [2:0] tail_q;
    logic start;
    logic recip_valid;
    logic [RECIP_W-1:0] recip;
    logic [PS_W-1:0] product;

    assign start = valid_q[3] || (recip_valid && !second_q);

    dn_recip_serial u_recip (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(start),
        .in_x(valid_q[3] ? ctx4_q.vb : hold_vo_q),
        .in_m(valid_q[3] ? ctx4_q.mx_gm : hold_ctx_q.vb),
        .out_valid(recip_valid),
        .out_y(recip),
        .out_p(product)
    );

    // Track which half of the layer is out
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        second_q <= 1'b0;
        valid6_q <= 1'b0;
        tail_q   <= '0;
      end else begin
        if (recip_valid) begin
          second_q <= !second_q;
        end
        valid6_q <= recip_valid && second_q;
        tail_q   <= {tail_q[1:0], valid6_q};
      end
    end

    // Hold the layer while its two halves run
    always_ff @(posedge clk) begin
      if (valid_q[3]) begin
        hold_ctx_q <= ctx4_q;
        hold_vo_q  <= vo4_q;
      end
      if (recip_valid && !second_q) begin
        hold_rb_q <= recip;
        mw6_q     <= product;
      end
      if (recip_valid && second_q) begin
        ctx6_q <= hold_ctx_q;
        rb6_q  <= hold_rb_q;
        ps6_q  <= product;
      end
    end

    assign out_valid = tail_q[2];
  end

  always_ff @(posedge clk) begin
    ctx7_q <= ctx6_q;
    rb7_q <= rb6_q;
    ps7_q <= ps6_q;
    len_ps7_q <= bit_length(64'(ps6_q));
    len_mw7_q <= bit_length(64'(mw6_q));
  end

  // Round the SINR mantissa and form both exponents
  always_ff @(posedge clk) begin
    logic [PS_W:0] mm;
    logic [LEN_W-1:0] q;
    q = len_ps7_q;
    if (q > LEN_W'(12)) begin
      mm = ((PS_W + 1)'(ps7_q >> (q - LEN_W'(13))) + (PS_W + 1)'(1)) >> 1;
    end else begin
      mm = (PS_W + 1)'(ps7_q) << (LEN_W'(12) - q);
    end
    if (mm == (PS_W + 1)'(4096)) begin
      mm = (PS_W + 1)'(2048);
      q  = q + LEN_W'(1);
    end
    ctx8_q <= ctx7_q;
    rb8_q <= rb7_q;
    mm8_q <= 11'(mm);
    sinr_exp8_q <= EXP_W'(q) - EXP_W'(1) + ctx7_q.xb - ctx7_q.xo - EXP_W'(31);
    zero_w8_q <= (len_mw7_q == '0);
    if (len_mw7_q == '0) begin
      wshift8_q <= '0;
      wexp8_q   <= '0;
    end else begin
      wshift8_q <= EXP_W'(len_mw7_q) - EXP_W'(WGT_W - 1);
      wexp8_q <= EXP_W'(len_mw7_q) - EXP_W'(WGT_W - 1) + ctx7_q.gain_exp - EXP_W'(24) - ctx7_q.xb +
          EXP_W'(ctx7_q.hexp);
    end
  end

  // Encode SINR, clamp the exponent, blank inactive layers
  always_ff @(posedge clk) begin
    out_layer  <= ctx8_q.layer;
    out_tag    <= ctx8_q.tag;
    out_rb     <= rb8_q;
    out_wshift <= wshift8_q;
    if (!ctx8_q.active) begin
      out_sinr <= '0;
      out_wexp <= '0;
      out_flag <= 1'b0;
    end else begin
      out_flag <= ctx8_q.flag;
      if (sinr_exp8_q <= 0) begin
        out_sinr <= '0;
      end else if (sinr_exp8_q >= EXP_W'(32)) begin
        out_sinr <= '1;
      end else begin
        out_sinr <= {5'(sinr_exp8_q), mm8_q};
      end
      if (zero_w8_q) begin
        out_wexp <= '0;
      end else if (wexp8_q < -EXP_W'(128)) begin
        out_wexp <= 8'h80;
      end else if (wexp8_q > EXP_W'(127)) begin
        out_wexp <= 8'h7F;
      end else begin
        out_wexp <= 8'(wexp8_q);
      end
    end
  end

endmodule
