// Serial reciprocal and product

module dn_recip_serial
  import dn_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      in_valid,
    input  logic [        MANT_W-1:0] in_x,
    input  logic [        MANT_W-1:0] in_m,
    output logic                      out_valid,
    output logic [       RECIP_W-1:0] out_y,
    output logic [MANT_W+RECIP_W-1:0] out_p
);

  // One 26 x 13 multiplier takes the low then the high half of y for every product, so the
  // reciprocal of dn_recip and the product m * y come out exact after ten cycles.
  localparam int A_W = RECIP_W + 1;
  localparam int HALF_W = (RECIP_W + 1) / 2;
  localparam int PART_W = A_W + HALF_W;
  localparam int FULL_W = MANT_W + RECIP_W;
  localparam int STEP_W = 4;
  localparam int STEPS = 10;

  typedef enum logic [1:0] {
    OP_ERROR,
    OP_UPDATE,
    OP_PRODUCT
  } op_e;

  logic [STEP_W-1:0] step_q;
  logic busy_q;
  logic [MANT_W-1:0] x_q;
  logic [MANT_W-1:0] m_q;
  logic [RECIP_W-1:0] y_q;
  logic [A_W-1:0] e_q;
  logic [PART_W-1:0] low_q;
  logic [23:0] seed;
  op_e op;
  logic high;
  logic [A_W-1:0] operand_a;
  logic [HALF_W-1:0] operand_b;
  logic [PART_W-1:0] part;
  logic [FULL_W-1:0] full;

  dn_recip_seed u_seed (
      .index(in_x[22:17]),
      .seed (seed)
  );

  // Schedule: two error and update pairs, then the product
  always_comb begin
    high = step_q[0];
    unique case (step_q[STEP_W-1:1])
      3'd0, 3'd2: op = OP_ERROR;
      3'd1, 3'd3: op = OP_UPDATE;
      default: op = OP_PRODUCT;
    endcase
  end

  // Select the operands of the shared multiplier
  always_comb begin
    unique case (op)
      OP_ERROR:  operand_a = A_W'(x_q);
      OP_UPDATE: operand_a = e_q;
      default:   operand_a = A_W'(m_q);
    endcase
    operand_b = high ? HALF_W'(y_q[RECIP_W-1:HALF_W]) : y_q[HALF_W-1:0];
    part = PART_W'(operand_a) * PART_W'(operand_b);
    full = (FULL_W'(part) << HALF_W) + FULL_W'(low_q);
  end

  // Step counter
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      step_q <= '0;
      out_valid <= 1'b0;
    end else begin
      out_valid <= busy_q && (step_q == STEP_W'(STEPS - 1));
      if (in_valid && !busy_q) begin
        busy_q <= 1'b1;
        step_q <= '0;
      end else if (busy_q) begin
        step_q <= step_q + STEP_W'(1);
        if (step_q == STEP_W'(STEPS - 1)) begin
          busy_q <= 1'b0;
        end
      end
    end
  end

  // Load the operands and the seed, then run the steps
  always_ff @(posedge clk) begin
    if (in_valid && !busy_q) begin
      x_q <= in_x;
      m_q <= in_m;
      y_q <= {1'b0, seed};
    end else if (busy_q) begin
      low_q <= part;
      if (high) begin
        unique case (op)
          OP_ERROR:  e_q <= A_W'(2 ** 25) - full[MANT_W+RECIP_W-1:23];
          OP_UPDATE: y_q <= full[RECIP_W+23:24];
          default:   out_p <= full;
        endcase
      end
    end
  end

  assign out_y = y_q;

endmodule
