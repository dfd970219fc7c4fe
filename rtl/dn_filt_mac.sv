// Filter narrow multiply-accumulate array

module dn_filt_mac
  import dn_pkg::*;
#(
    parameter int ROWS  = 1,
    parameter int TERMS = 1,
    parameter int GW_W  = 44
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic in_first,
    input logic in_last,
    input logic [ROWS-1:0][TERMS-1:0][1:0][MANT_W-1:0] mi,
    input logic [TERMS-1:0][1:0][SMP_W-1:0] h,
    output logic out_valid,
    output logic [ROWS-1:0][1:0][GW_W-1:0] gw
);

  localparam int PROD_W = MANT_W + SMP_W + 1;
  localparam int TERM_W = MANT_W + SMP_W + 1;
  localparam int RE = 0;
  localparam int IM = 1;

  logic [2:0] valid_q;
  logic [2:0] first_q;
  logic [2:0] last_q;
  logic done_q;
  logic [ROWS-1:0][TERMS-1:0][2:0][PROD_W-1:0] prod_q;
  logic [ROWS-1:0][TERMS-1:0][1:0][TERM_W-1:0] term_q;
  logic [ROWS-1:0][1:0][GW_W-1:0] sum_q;
  logic [ROWS-1:0][1:0][GW_W-1:0] acc_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
      done_q  <= 1'b0;
    end else begin
      valid_q <= {valid_q[1:0], in_valid};
      done_q  <= valid_q[2] && last_q[2];
    end
    first_q <= {first_q[1:0], in_first};
    last_q  <= {last_q[1:0], in_last};
  end

  // Multiply Mi[l][j] by conj(h[j]) in three products: hr (mr + mi), mr (hr + hi) and
  // mi (hi - hr)
  always_ff @(posedge clk) begin
    for (int r = 0; r < ROWS; r++) begin
      for (int j = 0; j < TERMS; j++) begin
        logic signed [MANT_W:0] mi_sum;
        logic signed [ SMP_W:0] h_sum;
        logic signed [ SMP_W:0] h_diff;
        mi_sum = (MANT_W + 1)'($signed(mi[r][j][RE])) + (MANT_W + 1)'($signed(mi[r][j][IM]));
        h_sum  = (SMP_W + 1)'($signed(h[j][RE])) + (SMP_W + 1)'($signed(h[j][IM]));
        h_diff = (SMP_W + 1)'($signed(h[j][IM])) - (SMP_W + 1)'($signed(h[j][RE]));
        prod_q[r][j][0] <= PROD_W'($signed(h[j][RE]) * mi_sum);
        prod_q[r][j][1] <= PROD_W'($signed(mi[r][j][RE]) * h_sum);
        prod_q[r][j][2] <= PROD_W'($signed(mi[r][j][IM]) * h_diff);
      end
    end
  end

  // Form the complex products, re = k0 + k2 and im = k0 - k1. Each sum fits in TERM_W bits
  // although the products use one bit more.
  always_ff @(posedge clk) begin
    for (int r = 0; r < ROWS; r++) begin
      for (int j = 0; j < TERMS; j++) begin
        term_q[r][j][RE] <= TERM_W'(prod_q[r][j][0] + prod_q[r][j][2]);
        term_q[r][j][IM] <= TERM_W'(prod_q[r][j][0] - prod_q[r][j][1]);
      end
    end
  end

  // Sum the terms of one cycle
  always_ff @(posedge clk) begin
    for (int r = 0; r < ROWS; r++) begin
      for (int p = 0; p < 2; p++) begin
        logic signed [GW_W-1:0] sum;
        sum = '0;
        for (int j = 0; j < TERMS; j++) begin
          sum = sum + GW_W'($signed(term_q[r][j][p]));
        end
        sum_q[r][p] <= sum;
      end
    end
  end

  // Accumulate over the term cycles of a row block
  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      for (int r = 0; r < ROWS; r++) begin
        for (int p = 0; p < 2; p++) begin
          acc_q[r][p] <= (first_q[2] ? '0 : acc_q[r][p]) + sum_q[r][p];
        end
      end
    end
  end

  assign out_valid = done_q;
  assign gw = acc_q;

endmodule
