// Filter row multiply-accumulate array

module dn_filt_row
  import dn_pkg::*;
#(
    parameter int NLAYER = 8,
    parameter int GROUP  = 1,
    parameter int GW_W   = 44
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic [NLAYER-1:0][NLAYER-1:0][1:0][MANT_W-1:0] mi,
    input logic [GROUP-1:0][NLAYER-1:0][1:0][SMP_W-1:0] h,
    output logic out_valid,
    output logic [GROUP-1:0][NLAYER-1:0][1:0][GW_W-1:0] gw
);

  localparam int PROD_W = MANT_W + SMP_W;
  localparam int TERM_W = PROD_W + 1;
  localparam int CHUNK = (NLAYER < 4) ? NLAYER : 4;
  localparam int NCHUNK = (NLAYER + CHUNK - 1) / CHUNK;
  localparam int RE = 0;
  localparam int IM = 1;

  logic [3:0] valid_q;
  // Packed pipeline registers, so elaboration sees flops instead of many-ported memories
  logic [GROUP-1:0][NLAYER-1:0][NLAYER-1:0][3:0][PROD_W-1:0] prod_q;
  logic [GROUP-1:0][NLAYER-1:0][NLAYER-1:0][1:0][TERM_W-1:0] term_q;
  logic [GROUP-1:0][NLAYER-1:0][NCHUNK-1:0][1:0][GW_W-1:0] chunk_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[2:0], in_valid};
    end
  end

  // Multiply Mi[l][j] by conj(h[a][j])
  always_ff @(posedge clk) begin
    for (int a = 0; a < GROUP; a++) begin
      for (int l = 0; l < NLAYER; l++) begin
        for (int j = 0; j < NLAYER; j++) begin
          prod_q[a][l][j][0] <= $signed(mi[l][j][RE]) * $signed(h[a][j][RE]);
          prod_q[a][l][j][1] <= $signed(mi[l][j][IM]) * $signed(h[a][j][IM]);
          prod_q[a][l][j][2] <= $signed(mi[l][j][IM]) * $signed(h[a][j][RE]);
          prod_q[a][l][j][3] <= $signed(mi[l][j][RE]) * $signed(h[a][j][IM]);
        end
      end
    end
  end

  // Form the complex products
  always_ff @(posedge clk) begin
    for (int a = 0; a < GROUP; a++) begin
      for (int l = 0; l < NLAYER; l++) begin
        for (int j = 0; j < NLAYER; j++) begin
          term_q[a][l][j][RE] <= TERM_W'($signed(prod_q[a][l][j][0]))
              + TERM_W'($signed(prod_q[a][l][j][1]));
          term_q[a][l][j][IM] <= TERM_W'($signed(prod_q[a][l][j][2]))
              - TERM_W'($signed(prod_q[a][l][j][3]));
        end
      end
    end
  end

  // Sum over layers in chunks of four, then across chunks. The last chunk is short when
  // NLAYER is not a multiple of four.
  always_ff @(posedge clk) begin
    for (int a = 0; a < GROUP; a++) begin
      for (int l = 0; l < NLAYER; l++) begin
        for (int c = 0; c < NCHUNK; c++) begin
          for (int p = 0; p < 2; p++) begin
            logic signed [GW_W-1:0] sum;
            sum = '0;
            for (int j = 0; j < CHUNK; j++) begin
              if (c * CHUNK + j < NLAYER) begin
                sum = sum + GW_W'($signed(term_q[a][l][c*CHUNK+j][p]));
              end
            end
            chunk_q[a][l][c][p] <= sum;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int a = 0; a < GROUP; a++) begin
      for (int l = 0; l < NLAYER; l++) begin
        for (int p = 0; p < 2; p++) begin
          logic signed [GW_W-1:0] sum;
          sum = '0;
          for (int c = 0; c < NCHUNK; c++) begin
            sum = sum + $signed(chunk_q[a][l][c][p]);
          end
          gw[a][l][p] <= sum;
        end
      end
    end
  end

  assign out_valid = valid_q[3];

endmodule
