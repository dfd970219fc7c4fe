// Equalizer multiply-accumulate lane

module dn_eq_mac
  import dn_pkg::*;
#(
    parameter int TERMS  = 16,
    parameter int LEVELS = 4,
    parameter int STEPS  = 1,
    parameter int STEP_W = 1,
    parameter int PROD_W = 35,
    parameter int ACC_W  = 40
) (
    input  logic                                             clk,
    input  logic        [ STEPS-1:0][TERMS-1:0][2*WGT_W-1:0] weight,
    input  logic        [STEP_W-1:0]                         mul_step,
    input  logic signed [ TERMS-1:0][SMP_W-1:0]              smp_re,
    input  logic signed [ TERMS-1:0][  SMP_W:0]              smp_re_plus_im,
    input  logic signed [ TERMS-1:0][  SMP_W:0]              smp_im_minus_re,
    input  logic                                             acc_valid,
    input  logic                                             acc_first,
    input  logic        [STEP_W-1:0]                         acc_step,
    output logic signed [ STEPS-1:0][ACC_W-1:0]              acc_re,
    output logic signed [ STEPS-1:0][ACC_W-1:0]              acc_im
);

  // Pick the weights of this step, split them and add their parts
  logic [TERMS-1:0][2*WGT_W-1:0] w_step;
  logic signed [TERMS-1:0][WGT_W-1:0] w_re;
  logic signed [TERMS-1:0][WGT_W-1:0] w_im;
  logic signed [TERMS-1:0][WGT_W:0] w_sum;

  always_comb begin
    w_step = weight[0];
    for (int s = 1; s < STEPS; s++) begin
      if (int'(mul_step) == s) begin
        w_step = weight[s];
      end
    end
    for (int k = 0; k < TERMS; k++) begin
      w_re[k]  = w_step[k][WGT_W-1:0];
      w_im[k]  = w_step[k][2*WGT_W-1:WGT_W];
      w_sum[k] = (WGT_W + 1)'($signed(w_re[k])) + (WGT_W + 1)'($signed(w_im[k]));
    end
  end

  // Multiply each weight by its antenna sample with three products
  // For weight a + jb and sample c + jd the real part is c(a + b) - b(c + d) and the
  // imaginary part c(a + b) + a(d - c), which is exact and saves a quarter of the multipliers.
  logic signed [TERMS-1:0][PROD_W-1:0] prod_common_q;
  logic signed [TERMS-1:0][PROD_W-1:0] prod_re_q;
  logic signed [TERMS-1:0][PROD_W-1:0] prod_im_q;

  always_ff @(posedge clk) begin
    for (int k = 0; k < TERMS; k++) begin
      prod_common_q[k] <= PROD_W'($signed(w_sum[k]) * $signed(smp_re[k]));
      prod_re_q[k] <= PROD_W'($signed(w_im[k]) * $signed(smp_re_plus_im[k]));
      prod_im_q[k] <= PROD_W'($signed(w_re[k]) * $signed(smp_im_minus_re[k]));
    end
  end

  // Sum the antennas, one adder level per stage
  logic signed [ACC_W-1:0] group_re;
  logic signed [ACC_W-1:0] group_im;

  dn_eq_tree #(
      .NLAYER(1),
      .TERMS (TERMS),
      .LEVELS(LEVELS),
      .PROD_W(PROD_W),
      .ACC_W (ACC_W)
  ) u_tree (
      .clk(clk),
      .in_common(prod_common_q),
      .in_re(prod_re_q),
      .in_im(prod_im_q),
      .sum_re(group_re),
      .sum_im(group_im)
  );

  // Accumulate the groups of one RE, each step into its own layer
  always_ff @(posedge clk) begin
    if (acc_valid) begin
      for (int s = 0; s < STEPS; s++) begin
        if ((STEPS == 1) || (int'(acc_step) == s)) begin
          acc_re[s] <= acc_first ? group_re : acc_re[s] + group_re;
          acc_im[s] <= acc_first ? group_im : acc_im[s] + group_im;
        end
      end
    end
  end

endmodule
