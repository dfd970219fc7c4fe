// Covariance inverter multiply-accumulate lanes

module dn_cinv_mac
  import dn_cinv_pkg::*;
#(
    parameter  int NANT  = 32,
    localparam int COL_W = $clog2(NANT)
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               in_valid,
    input  logic                               in_first,
    input  logic                               in_last,
    input  logic                               in_kill,
    input  logic                               in_word_v,
    input  logic                               in_scalar_v,
    input  logic        [COL_W-1:0]            in_lane,
    input  logic                               in_conj_word,
    input  logic                               in_conj_scalar,
    input  logic                               in_own,
    input  logic                               in_neg,
    input  logic                               in_init_x,
    input  logic        [ NANT-1:0][CPX_W-1:0] l_data,
    input  logic        [ NANT-1:0][CPX_W-1:0] v_data,
    input  logic        [ NANT-1:0][CPX_W-1:0] x_col,
    output logic signed [ NANT-1:0][ACC_W-1:0] acc_re,
    output logic signed [ NANT-1:0][ACC_W-1:0] acc_im,
    output logic                               acc_final
);

  localparam int PROD_W = 2 * HALF_W;

  // Control beside the read, the operands, the products and the terms
  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic kill;
    logic word_v;
    logic scalar_v;
    logic [COL_W-1:0] lane;
    logic conj_word;
    logic conj_scalar;
    logic own;
    logic neg;
    logic init_x;
  } dn_mac_ctl_t;

  dn_mac_ctl_t ctl_read_q;
  dn_mac_ctl_t ctl_op_q;
  dn_mac_ctl_t ctl_prod_q;
  // The accumulator reads only the valid, first, last and start flags
  /* verilator lint_off UNUSEDSIGNAL */
  dn_mac_ctl_t ctl_term_q;
  /* verilator lint_on UNUSEDSIGNAL */

  logic signed [NANT-1:0][HALF_W-1:0] word_re_q;
  logic signed [NANT-1:0][HALF_W-1:0] word_im_q;
  logic signed [HALF_W-1:0] scalar_re_q;
  logic signed [HALF_W-1:0] scalar_im_q;
  logic signed [NANT-1:0][PROD_W-1:0] rr_q;
  logic signed [NANT-1:0][PROD_W-1:0] ii_q;
  logic signed [NANT-1:0][PROD_W-1:0] ri_q;
  logic signed [NANT-1:0][PROD_W-1:0] ir_q;
  logic signed [NANT-1:0][PROD_W:0] term_re_q;
  logic signed [NANT-1:0][PROD_W:0] term_im_q;
  logic [NANT-1:0][CPX_W-1:0] word;
  logic [CPX_W-1:0] scalar;

  // Control pipeline
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctl_read_q <= '0;
      ctl_op_q   <= '0;
      ctl_prod_q <= '0;
      ctl_term_q <= '0;
      acc_final  <= 1'b0;
    end else begin
      ctl_read_q.valid <= in_valid;
      ctl_read_q.first <= in_first;
      ctl_read_q.last <= in_last;
      ctl_read_q.kill <= in_kill;
      ctl_read_q.word_v <= in_word_v;
      ctl_read_q.scalar_v <= in_scalar_v;
      ctl_read_q.lane <= in_lane;
      ctl_read_q.conj_word <= in_conj_word;
      ctl_read_q.conj_scalar <= in_conj_scalar;
      ctl_read_q.own <= in_own;
      ctl_read_q.neg <= in_neg;
      ctl_read_q.init_x <= in_init_x;
      ctl_op_q <= ctl_read_q;
      ctl_prod_q <= ctl_op_q;
      ctl_term_q <= ctl_prod_q;
      acc_final <= ctl_term_q.valid && ctl_term_q.last;
    end
  end

  // Select the word and the scalar
  assign word   = ctl_read_q.word_v ? v_data : l_data;
  assign scalar = ctl_read_q.scalar_v ? v_data[ctl_read_q.lane] : l_data[ctl_read_q.lane];

  always_ff @(posedge clk) begin
    for (int i = 0; i < NANT; i++) begin
      word_re_q[i] <= re_of(word[i]);
      word_im_q[i] <= ctl_read_q.conj_word ? -im_of(word[i]) : im_of(word[i]);
    end
    scalar_re_q <= re_of(scalar);
    scalar_im_q <= ctl_read_q.conj_scalar ? -im_of(scalar) : im_of(scalar);
  end

  // Partial products, the second operand the scalar or the conjugate of the lane's own word
  always_ff @(posedge clk) begin
    for (int i = 0; i < NANT; i++) begin
      logic signed [HALF_W-1:0] other_re;
      logic signed [HALF_W-1:0] other_im;
      other_re = ctl_op_q.own ? $signed(word_re_q[i]) : scalar_re_q;
      other_im = ctl_op_q.own ? -$signed(word_im_q[i]) : scalar_im_q;
      rr_q[i] <= $signed(word_re_q[i]) * other_re;
      ii_q[i] <= $signed(word_im_q[i]) * other_im;
      ri_q[i] <= $signed(word_re_q[i]) * other_im;
      ir_q[i] <= $signed(word_im_q[i]) * other_re;
    end
  end

  // Complex terms
  always_ff @(posedge clk) begin
    for (int i = 0; i < NANT; i++) begin
      logic signed [PROD_W:0] re;
      logic signed [PROD_W:0] im;
      re = (PROD_W + 1)'($signed(rr_q[i])) - (PROD_W + 1)'($signed(ii_q[i]));
      im = (PROD_W + 1)'($signed(ri_q[i])) + (PROD_W + 1)'($signed(ir_q[i]));
      if (ctl_prod_q.kill) begin
        term_re_q[i] <= '0;
        term_im_q[i] <= '0;
      end else begin
        term_re_q[i] <= ctl_prod_q.neg ? -re : re;
        term_im_q[i] <= ctl_prod_q.neg ? -im : im;
      end
    end
  end

  // Accumulate, starting from the working matrix column times 2^22 or from zero
  always_ff @(posedge clk) begin
    if (ctl_term_q.valid) begin
      for (int i = 0; i < NANT; i++) begin
        logic signed [ACC_W-1:0] base_re;
        logic signed [ACC_W-1:0] base_im;
        if (ctl_term_q.first) begin
          base_re = ctl_term_q.init_x ? ACC_W'(re_of(x_col[i])) <<< 22 : '0;
          base_im = ctl_term_q.init_x ? ACC_W'(im_of(x_col[i])) <<< 22 : '0;
        end else begin
          base_re = $signed(acc_re[i]);
          base_im = $signed(acc_im[i]);
        end
        acc_re[i] <= base_re + ACC_W'($signed(term_re_q[i]));
        acc_im[i] <= base_im + ACC_W'($signed(term_im_q[i]));
      end
    end
  end

endmodule
