// Newton-Raphson reciprocal square root

module dn_rsqrt
  import dn_pkg::*;
#(
    parameter int PIVOT_W = 46
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          in_valid,
    input  logic        [    PIVOT_W-1:0] in_p,
    output logic                          out_valid,
    output logic        [    RSQRT_W-1:0] out_y,
    output logic signed [RSQRT_EXP_W-1:0] out_e,
    output logic        [     MANT_W-1:0] out_pm
);

  // Normalize, seed, then three products for each of two iterations
  localparam int STAGES = 8;
  localparam int TERM_W = RSQRT_W + 2;
  localparam logic [TERM_W-1:0] THREE = TERM_W'(3 * 2 ** 24);

  logic [STAGES-1:0] valid_q;
  logic [STAGES-1:0][MANT_W-1:0] pm_q;
  logic [STAGES-1:0][RSQRT_EXP_W-1:0] e_q;
  logic [RSQRT_W-1:0] seed;
  logic [RSQRT_W-1:0] y0_q;
  logic [RSQRT_W-1:0] t1_q;
  logic [RSQRT_W:0] v1_q;
  logic [RSQRT_W-1:0] y1_q;
  logic [RSQRT_W-1:0] t2_q;
  logic [RSQRT_W:0] v2_q;
  logic [RSQRT_W-1:0] y2_q;
  logic [RSQRT_W-1:0] y0_d2_q;
  logic [RSQRT_W-1:0] y0_d3_q;
  logic [RSQRT_W-1:0] y1_d5_q;
  logic [RSQRT_W-1:0] y1_d6_q;

  // Only the bits that each trunc keeps are read
  /* verilator lint_off UNUSEDSIGNAL */

  // Exponent e = floor((bitlen(P) - 23) / 2), and pm = trunc(P, 2 e)
  function automatic logic signed [RSQRT_EXP_W-1:0] pivot_exp(input logic [PIVOT_W-1:0] p);
    int top;
    top = 0;
    for (int i = 0; i < PIVOT_W; i++) begin
      if (p[i]) begin
        top = i;
      end
    end
    return RSQRT_EXP_W'((top - 22) >>> 1);
  endfunction

  function automatic logic [MANT_W-1:0] pivot_mant(input logic [PIVOT_W-1:0] p,
                                                   input logic signed [RSQRT_EXP_W-1:0] e);
    logic [PIVOT_W+1:0] wide;
    wide = {p, 2'b00} >> (2 * (int'(e) + 1));
    return wide[MANT_W-1:0];
  endfunction

  // One iteration in three stages: t = trunc(y^2, 24), v = trunc(pm t, 22), y = trunc(y (3 2^24 - v), 25)
  function automatic logic [RSQRT_W-1:0] square_term(input logic [RSQRT_W-1:0] y);
    logic [2*RSQRT_W-1:0] prod;
    prod = y * y;
    return prod[RSQRT_W+23:24];
  endfunction

  function automatic logic [RSQRT_W:0] pivot_term(input logic [MANT_W-1:0] pm,
                                                  input logic [RSQRT_W-1:0] t);
    logic [MANT_W+RSQRT_W-1:0] prod;
    prod = pm * t;
    return prod[RSQRT_W+22:22];
  endfunction

  function automatic logic [RSQRT_W-1:0] update(input logic [RSQRT_W-1:0] y,
                                                input logic [RSQRT_W:0] v);
    logic [TERM_W-1:0] term;
    logic [RSQRT_W+TERM_W-1:0] prod;
    term = THREE - TERM_W'(v);
    prod = y * term;
    return prod[RSQRT_W+24:25];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  dn_rsqrt_seed u_seed (
      .index(pm_q[0][23:17]),
      .seed (seed)
  );

  // Valid pipeline
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], in_valid};
    end
  end

  // Operand pipeline
  always_ff @(posedge clk) begin
    pm_q <= {pm_q[STAGES-2:0], pivot_mant(in_p, pivot_exp(in_p))};
    e_q  <= {e_q[STAGES-2:0], pivot_exp(in_p)};
  end

  // Seed and two iterations, y held beside its products
  always_ff @(posedge clk) begin
    y0_q <= seed;
    t1_q <= square_term(y0_q);
    y0_d2_q <= y0_q;
    v1_q <= pivot_term(pm_q[2], t1_q);
    y0_d3_q <= y0_d2_q;
    y1_q <= update(y0_d3_q, v1_q);
    t2_q <= square_term(y1_q);
    y1_d5_q <= y1_q;
    v2_q <= pivot_term(pm_q[5], t2_q);
    y1_d6_q <= y1_d5_q;
    y2_q <= update(y1_d6_q, v2_q);
  end

  assign out_valid = valid_q[STAGES-1];
  assign out_y = y2_q;
  assign out_e = e_q[STAGES-1];
  assign out_pm = pm_q[STAGES-1];

endmodule
