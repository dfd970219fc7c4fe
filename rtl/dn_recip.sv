// Newton-Raphson reciprocal

module dn_recip
  import dn_pkg::*;
#(
    parameter int TAG_W = 1
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 in_valid,
    input  logic [ MANT_W-1:0]   in_x,
    input  logic [  TAG_W-1:0]   in_tag,
    output logic                 out_valid,
    output logic [RECIP_W-1:0]   out_y,
    output logic [  TAG_W-1:0]   out_tag
);

  // Five stages: seed, then product and update for each of two iterations
  localparam int STAGES = 5;

  logic [STAGES-1:0] valid_q;
  logic [STAGES-1:0][MANT_W-1:0] x_q;
  logic [STAGES-1:0][TAG_W-1:0] tag_q;
  logic [RECIP_W-1:0] y0_q;
  logic [RECIP_W-1:0] y1_q;
  logic [RECIP_W-1:0] y2_q;
  logic [RECIP_W-1:0] yp1_q;
  logic [RECIP_W-1:0] yp2_q;
  logic [RECIP_W:0] err1_q;
  logic [RECIP_W:0] err2_q;
  logic [23:0] seed;

  dn_recip_seed u_seed (
      .index(in_x[22:17]),
      .seed (seed)
  );

  // Product x * y, truncated to 25 bits, and the error term 2 - x y
  function automatic logic [RECIP_W:0] error_term(input logic [MANT_W-1:0] x, input logic [RECIP_W-1:0] y);
    logic [MANT_W+RECIP_W-1:0] prod;
    logic [RECIP_W:0] prod_trunc;
    prod = x * y;
    prod_trunc = prod[MANT_W+RECIP_W-1:23];
    return (RECIP_W + 1)'(2 ** 25) - prod_trunc;
  endfunction

  // Update y * e, truncated by 24 bits
  function automatic logic [RECIP_W-1:0] update(input logic [RECIP_W-1:0] y, input logic [RECIP_W:0] e);
    logic [2*RECIP_W:0] prod;
    prod = y * e;
    return prod[RECIP_W+23:24];
  endfunction

  // Valid and operand pipeline
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    x_q <= {x_q[STAGES-2:0], in_x};
    tag_q <= {tag_q[STAGES-2:0], in_tag};
  end

  // Seed, first iteration, second iteration
  always_ff @(posedge clk) begin
    y0_q <= {1'b0, seed};
    err1_q <= error_term(x_q[0], y0_q);
    yp1_q <= y0_q;
    y1_q <= update(yp1_q, err1_q);
    err2_q <= error_term(x_q[2], y1_q);
    yp2_q <= y1_q;
    y2_q <= update(yp2_q, err2_q);
  end

  assign out_valid = valid_q[STAGES-1];
  assign out_y = y2_q;
  assign out_tag = tag_q[STAGES-1];

endmodule
