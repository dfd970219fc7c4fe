// Equalizer antenna adder tree

module dn_eq_tree #(
    parameter int NLAYER = 8,
    parameter int TERMS  = 16,
    parameter int LEVELS = 4,
    parameter int PROD_W = 35,
    parameter int ACC_W  = 40
) (
    input  logic                                            clk,
    input  logic signed [NLAYER-1:0][TERMS-1:0][PROD_W-1:0] in_common,
    input  logic signed [NLAYER-1:0][TERMS-1:0][PROD_W-1:0] in_re,
    input  logic signed [NLAYER-1:0][TERMS-1:0][PROD_W-1:0] in_im,
    output logic signed [NLAYER-1:0][ACC_W-1:0]             sum_re,
    output logic signed [NLAYER-1:0][ACC_W-1:0]             sum_im
);

  // Real and imaginary part of one antenna term
  function automatic logic signed [ACC_W-1:0] part_re(input logic [PROD_W-1:0] common,
                                                      input logic [PROD_W-1:0] re);
    return ACC_W'($signed(common)) - ACC_W'($signed(re));
  endfunction

  function automatic logic signed [ACC_W-1:0] part_im(input logic [PROD_W-1:0] common,
                                                      input logic [PROD_W-1:0] im);
    return ACC_W'($signed(common)) + ACC_W'($signed(im));
  endfunction

  if (LEVELS == 0) begin : g_single

    // Combine the products of the one antenna
    always_ff @(posedge clk) begin
      for (int l = 0; l < NLAYER; l++) begin
        sum_re[l] <= part_re(in_common[l][0], in_re[l][0]);
        sum_im[l] <= part_im(in_common[l][0], in_im[l][0]);
      end
    end

  end else begin : g_tree

    // The first level combines the products of two antennas in one sum, and the
    // stage this saves is spent on an output register, so the latency stays
    // LEVELS + 1 cycles.
    for (genvar v = 1; v <= LEVELS; v++) begin : g_level
      localparam int N = TERMS >> v;
      logic signed [NLAYER-1:0][N-1:0][ACC_W-1:0] re_q;
      logic signed [NLAYER-1:0][N-1:0][ACC_W-1:0] im_q;

      if (v == 1) begin : g_first
        always_ff @(posedge clk) begin
          for (int l = 0; l < NLAYER; l++) begin
            for (int k = 0; k < N; k++) begin
              re_q[l][k] <= part_re(
                  in_common[l][2*k], in_re[l][2*k]
              ) + part_re(
                  in_common[l][2*k+1], in_re[l][2*k+1]
              );
              im_q[l][k] <= part_im(
                  in_common[l][2*k], in_im[l][2*k]
              ) + part_im(
                  in_common[l][2*k+1], in_im[l][2*k+1]
              );
            end
          end
        end
      end else begin : g_next
        always_ff @(posedge clk) begin
          for (int l = 0; l < NLAYER; l++) begin
            for (int k = 0; k < N; k++) begin
              re_q[l][k] <= g_level[v-1].re_q[l][2*k] + g_level[v-1].re_q[l][2*k+1];
              im_q[l][k] <= g_level[v-1].im_q[l][2*k] + g_level[v-1].im_q[l][2*k+1];
            end
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      for (int l = 0; l < NLAYER; l++) begin
        sum_re[l] <= g_level[LEVELS].re_q[l][0];
        sum_im[l] <= g_level[LEVELS].im_q[l][0];
      end
    end

  end

endmodule
