// Equalizer antenna adder tree

module dn_eq_tree #(
    parameter int NLAYER = 8,
    parameter int TERMS  = 16,
    parameter int LEVELS = 4,
    parameter int ACC_W  = 40
) (
    // A one-antenna tree has no registers
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                           clk,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic signed [NLAYER-1:0][TERMS-1:0][ACC_W-1:0] in_re,
    input  logic signed [NLAYER-1:0][TERMS-1:0][ACC_W-1:0] in_im,
    output logic signed [NLAYER-1:0][ACC_W-1:0]            sum_re,
    output logic signed [NLAYER-1:0][ACC_W-1:0]            sum_im
);

  if (LEVELS == 0) begin : g_pass
    for (genvar l = 0; l < NLAYER; l++) begin : g_layer
      assign sum_re[l] = in_re[l][0];
      assign sum_im[l] = in_im[l][0];
    end
  end else begin : g_tree
    for (genvar v = 1; v <= LEVELS; v++) begin : g_level
      localparam int N = TERMS >> v;
      logic signed [NLAYER-1:0][2*N-1:0][ACC_W-1:0] re_in;
      logic signed [NLAYER-1:0][2*N-1:0][ACC_W-1:0] im_in;
      logic signed [NLAYER-1:0][  N-1:0][ACC_W-1:0] re_q;
      logic signed [NLAYER-1:0][  N-1:0][ACC_W-1:0] im_q;

      if (v == 1) begin : g_first
        assign re_in = in_re;
        assign im_in = in_im;
      end else begin : g_next
        assign re_in = g_level[v-1].re_q;
        assign im_in = g_level[v-1].im_q;
      end

      // Add neighbouring pairs
      always_ff @(posedge clk) begin
        for (int l = 0; l < NLAYER; l++) begin
          for (int k = 0; k < N; k++) begin
            re_q[l][k] <= re_in[l][2*k] + re_in[l][2*k+1];
            im_q[l][k] <= im_in[l][2*k] + im_in[l][2*k+1];
          end
        end
      end
    end

    for (genvar l = 0; l < NLAYER; l++) begin : g_layer
      assign sum_re[l] = g_level[LEVELS].re_q[l][0];
      assign sum_im[l] = g_level[LEVELS].im_q[l][0];
    end
  end

endmodule
