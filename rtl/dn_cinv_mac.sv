// Covariance inverter multiply-accumulate lanes

module dn_cinv_mac
  import dn_cinv_pkg::*;
#(
    parameter  int NANT  = 32,
    parameter  int TERMS = 1,
    parameter  int CTX   = 2,
    localparam int COL_W = $clog2(NANT),
    localparam int CTX_W = $clog2(CTX)
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                                            in_valid,
    input  logic          [CTX_W-1:0]                       in_tag,
    input  logic                                            in_first,
    input  logic                                            in_last,
    input  logic          [TERMS-1:0]                       in_kill,
    input  dn_sweep_cfg_t                                   in_cfg,
    input  logic          [TERMS-1:0][ NANT-1:0][CPX_W-1:0] l_data,
    input  logic          [TERMS-1:0][ NANT-1:0][CPX_W-1:0] v_data,
    output logic                                            x_rd_en,
    output logic          [CTX_W-1:0]                       x_rd_tag,
    output logic          [COL_W-1:0]                       x_rd_col,
    input  logic          [ NANT-1:0][CPX_W-1:0]            x_col,
    output logic signed   [  CTX-1:0][ NANT-1:0][ACC_W-1:0] acc_re,
    output logic signed   [  CTX-1:0][ NANT-1:0][ACC_W-1:0] acc_im,
    output logic          [  CTX-1:0]                       acc_final
);

  localparam int PROD_W = 2 * HALF_W;
  localparam int SUM_W = PROD_W + 1 + $clog2(TERMS + 1);

  // Control beside the read, the operands, the products, the terms and their sum
  typedef struct packed {
    logic valid;
    logic [CTX_W-1:0] tag;
    logic first;
    logic last;
    logic [TERMS-1:0] kill;
    dn_sweep_cfg_t cfg;
  } dn_mac_ctl_t;

  dn_mac_ctl_t ctl_read_q;
  dn_mac_ctl_t ctl_op_q;
  dn_mac_ctl_t ctl_prod_q;
  // The last two stages read only the valid, first, last and start flags
  /* verilator lint_off UNUSEDSIGNAL */
  dn_mac_ctl_t ctl_term_q;
  dn_mac_ctl_t ctl_sum_q;
  /* verilator lint_on UNUSEDSIGNAL */

  logic signed [TERMS-1:0][NANT-1:0][HALF_W-1:0] word_re_q;
  logic signed [TERMS-1:0][NANT-1:0][HALF_W-1:0] word_im_q;
  logic signed [TERMS-1:0][HALF_W-1:0] scalar_re_q;
  logic signed [TERMS-1:0][HALF_W-1:0] scalar_im_q;
  logic signed [TERMS-1:0][NANT-1:0][PROD_W-1:0] rr_q;
  logic signed [TERMS-1:0][NANT-1:0][PROD_W-1:0] ii_q;
  logic signed [TERMS-1:0][NANT-1:0][PROD_W-1:0] ri_q;
  logic signed [TERMS-1:0][NANT-1:0][PROD_W-1:0] ir_q;
  logic signed [TERMS-1:0][NANT-1:0][PROD_W:0] term_re_q;
  logic signed [TERMS-1:0][NANT-1:0][PROD_W:0] term_im_q;
  logic signed [NANT-1:0][SUM_W-1:0] sum_re_q;
  logic signed [NANT-1:0][SUM_W-1:0] sum_im_q;

  // Control pipeline
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctl_read_q <= '0;
      ctl_op_q   <= '0;
      ctl_prod_q <= '0;
      ctl_term_q <= '0;
      ctl_sum_q  <= '0;
      acc_final  <= '0;
    end else begin
      ctl_read_q.valid <= in_valid;
      ctl_read_q.tag <= in_tag;
      ctl_read_q.first <= in_first;
      ctl_read_q.last <= in_last;
      ctl_read_q.kill <= in_kill;
      ctl_read_q.cfg <= in_cfg;
      ctl_op_q <= ctl_read_q;
      ctl_prod_q <= ctl_op_q;
      ctl_term_q <= ctl_prod_q;
      ctl_sum_q <= ctl_term_q;
      acc_final <= '0;
      acc_final[ctl_sum_q.tag] <= ctl_sum_q.valid && ctl_sum_q.last;
    end
  end

  // Read the working matrix column a cycle ahead of the first accumulate
  assign x_rd_en  = ctl_term_q.valid && ctl_term_q.first && ctl_term_q.cfg.init_x;
  assign x_rd_tag = ctl_term_q.tag;
  assign x_rd_col = COL_W'(ctl_term_q.cfg.lane);

  // Select each word and its scalar, negating the scalar of a subtracted sweep. The lane's own
  // operand of the Q diagonal is never negated.
  always_ff @(posedge clk) begin
    for (int b = 0; b < TERMS; b++) begin
      logic [NANT-1:0][CPX_W-1:0] word;
      logic [CPX_W-1:0] scalar;
      word = ctl_read_q.cfg.word_v ? v_data[b] : l_data[b];
      scalar = ctl_read_q.cfg.scalar_v ? v_data[b][COL_W'(ctl_read_q.cfg.lane)] : l_data[b][COL_W'(ctl_read_q.cfg.lane)];
      for (int i = 0; i < NANT; i++) begin
        word_re_q[b][i] <= re_of(word[i]);
        word_im_q[b][i] <= ctl_read_q.cfg.conj_word ? -im_of(word[i]) : im_of(word[i]);
      end
      scalar_re_q[b] <= ctl_read_q.cfg.neg ? -re_of(scalar) : re_of(scalar);
      scalar_im_q[b] <= (ctl_read_q.cfg.conj_scalar ^ ctl_read_q.cfg.neg) ? -im_of(
          scalar
      ) : im_of(
          scalar
      );
    end
  end

  // Partial products, the second operand the scalar or the conjugate of the lane's own word
  always_ff @(posedge clk) begin
    for (int b = 0; b < TERMS; b++) begin
      for (int i = 0; i < NANT; i++) begin
        logic signed [HALF_W-1:0] word_re;
        logic signed [HALF_W-1:0] word_im;
        logic signed [HALF_W-1:0] other_re;
        logic signed [HALF_W-1:0] other_im;
        word_re  = $signed(word_re_q[b][i]);
        word_im  = $signed(word_im_q[b][i]);
        other_re = ctl_op_q.cfg.own ? word_re : $signed(scalar_re_q[b]);
        other_im = ctl_op_q.cfg.own ? -word_im : $signed(scalar_im_q[b]);
        rr_q[b][i] <= word_re * other_re;
        ii_q[b][i] <= word_im * other_im;
        ri_q[b][i] <= word_re * other_im;
        ir_q[b][i] <= word_im * other_re;
      end
    end
  end

  // Complex terms
  always_ff @(posedge clk) begin
    for (int b = 0; b < TERMS; b++) begin
      for (int i = 0; i < NANT; i++) begin
        logic signed [PROD_W:0] re;
        logic signed [PROD_W:0] im;
        re = (PROD_W + 1)'($signed(rr_q[b][i])) - (PROD_W + 1)'($signed(ii_q[b][i]));
        im = (PROD_W + 1)'($signed(ri_q[b][i])) + (PROD_W + 1)'($signed(ir_q[b][i]));
        if (ctl_prod_q.kill[b]) begin
          term_re_q[b][i] <= '0;
          term_im_q[b][i] <= '0;
        end else begin
          term_re_q[b][i] <= re;
          term_im_q[b][i] <= im;
        end
      end
    end
  end

  // Sum the terms of one issue
  always_ff @(posedge clk) begin
    for (int i = 0; i < NANT; i++) begin
      logic signed [SUM_W-1:0] re;
      logic signed [SUM_W-1:0] im;
      re = '0;
      im = '0;
      for (int b = 0; b < TERMS; b++) begin
        re = re + SUM_W'($signed(term_re_q[b][i]));
        im = im + SUM_W'($signed(term_im_q[b][i]));
      end
      sum_re_q[i] <= re;
      sum_im_q[i] <= im;
    end
  end

  // Accumulate into the bank of the context, from the working matrix column times 2^22 or from zero
  always_ff @(posedge clk) begin
    if (ctl_sum_q.valid) begin
      for (int i = 0; i < NANT; i++) begin
        logic signed [ACC_W-1:0] base_re;
        logic signed [ACC_W-1:0] base_im;
        if (ctl_sum_q.first) begin
          base_re = ctl_sum_q.cfg.init_x ? ACC_W'(re_of(x_col[i])) <<< 22 : '0;
          base_im = ctl_sum_q.cfg.init_x ? ACC_W'(im_of(x_col[i])) <<< 22 : '0;
        end else begin
          base_re = $signed(acc_re[ctl_sum_q.tag][i]);
          base_im = $signed(acc_im[ctl_sum_q.tag][i]);
        end
        acc_re[ctl_sum_q.tag][i] <= base_re + ACC_W'($signed(sum_re_q[i]));
        acc_im[ctl_sum_q.tag][i] <= base_im + ACC_W'($signed(sum_im_q[i]));
      end
    end
  end

endmodule
