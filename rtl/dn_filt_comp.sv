// Filter IRC gain from the complement

module dn_filt_comp
  import dn_pkg::*;
#(
    parameter int EXP_W = 14,
    parameter int TAG_W = 3,
    parameter int BI_OUT_W = 40
) (
    input logic clk,
    input logic rst_n,

    // Entry whose inverse diagonal and row exponents are in the context registers
    input  logic               start,
    input  logic [  TAG_W-1:0] start_tag,
    input  logic [LAYER_W-1:0] start_layers,
    output logic               full,

    // Context read of the layer being issued
    output logic [  TAG_W-1:0] rd_tag,
    output logic [LAYER_W-1:0] rd_layer,
    input  logic [ MANT_W-1:0] rd_sigma,
    input  logic [ MANT_W-1:0] rd_mi_diag,
    input  logic [ BEXP_W-1:0] rd_row_exp,

    // Gain numerator Bi / 2^DROP of one layer
    output logic                out_valid,
    output logic                out_last,
    output logic [   TAG_W-1:0] out_tag,
    output logic [ LAYER_W-1:0] out_layer,
    output logic [BI_OUT_W-1:0] out_bi
);

  localparam int OW_W = 2 * MANT_W;
  localparam int BI_W = 48;
  localparam int LEN_W = 7;
  localparam int DEPTH = 7;

  // Bi leaves as Bi / 2^8. The gain normalization reads only the top 24 bits of a Bi of 32 bits
  // or more, and clamps a smaller one, so the dropped bits are never read.
  localparam int DROP = 8;
  localparam logic [MANT_W-1:0] ONE = MANT_W'(1) << (MANT_W - 1);
  localparam logic [BI_W-1:0] BI_ONE = BI_W'(1) << (BI_W - 1);

  if (BI_OUT_W < BI_W - DROP) begin : g_bad_width
    $error("dn_filt_comp needs an output of at least 40 bits");
  end

  typedef struct packed {
    logic valid;
    logic last;
    logic [TAG_W-1:0] tag;
    logic [LAYER_W-1:0] layer;
  } tag_t;

  function automatic logic [MANT_W-1:0] mantissa(input logic [63:0] value,
                                                 input logic [LEN_W-1:0] length);
    if (length > LEN_W'(MANT_W)) begin
      return MANT_W'(value >> (length - LEN_W'(MANT_W)));
    end
    return MANT_W'(value << (LEN_W'(MANT_W) - length));
  endfunction

  // Entry queue, one issuing and one waiting
  logic [1:0] queued_q;
  logic [1:0][TAG_W-1:0] queue_tag_q;
  logic [1:0][LAYER_W-1:0] queue_layers_q;
  logic [LAYER_W-1:0] layer_q;
  logic issue_last;
  tag_t issue;
  tag_t [DEPTH-1:0] tag_q;

  assign full = queued_q[1];
  assign issue_last = (layer_q + LAYER_W'(1) >= queue_layers_q[0]);
  assign issue = '{valid: queued_q[0], last: issue_last, tag: queue_tag_q[0], layer: layer_q};
  assign rd_tag = queue_tag_q[0];
  assign rd_layer = layer_q;

  // Issue the layers of the head entry, one per cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued_q <= '0;
      layer_q  <= '0;
    end else begin
      if (issue.valid) begin
        layer_q <= issue_last ? '0 : layer_q + LAYER_W'(1);
      end
      if (issue.valid && issue_last) begin
        queued_q[0] <= queued_q[1] || start;
        queued_q[1] <= queued_q[1] && start;
      end else if (start) begin
        queued_q[0] <= 1'b1;
        queued_q[1] <= queued_q[0];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue.valid && issue_last) begin
      queue_tag_q[0] <= queued_q[1] ? queue_tag_q[1] : start_tag;
      queue_layers_q[0] <= queued_q[1] ? queue_layers_q[1] : start_layers;
      queue_tag_q[1] <= start_tag;
      queue_layers_q[1] <= start_layers;
    end else if (start) begin
      if (queued_q[0]) begin
        queue_tag_q[1] <= start_tag;
        queue_layers_q[1] <= start_layers;
      end else begin
        queue_tag_q[0] <= start_tag;
        queue_layers_q[0] <= start_layers;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_q <= '0;
    end else begin
      tag_q <= {tag_q[DEPTH-2:0], issue};
    end
  end

  // Register the operands ahead of the multiplier
  logic [MANT_W-1:0] sigma0_q;
  logic [MANT_W-1:0] mi0_q;
  logic signed [EXP_W-1:0] exp0_q;

  always_ff @(posedge clk) begin
    sigma0_q <= rd_sigma;
    mi0_q <= rd_mi_diag;
    exp0_q <= EXP_W'($signed(rd_row_exp));
  end

  // Form the complement numerator sigma_m * [A^-1]_ll, as the gain stage does
  logic signed [OW_W-1:0] ow1_q;
  logic signed [EXP_W-1:0] exp1_q;
  logic [LEN_W-1:0] len2_q;
  logic pos2_q;
  logic signed [OW_W-1:0] ow2_q;
  logic signed [EXP_W-1:0] exp2_q;
  logic [MANT_W-1:0] vo3_q;
  logic signed [EXP_W-1:0] xo3_q;
  logic pos3_q;
  logic [MANT_W-1:0] vo4_q;
  logic [4:0] sh4_q;
  logic zero4_q;
  logic [BI_W-1:0] part5_q;
  logic zero5_q;

  always_ff @(posedge clk) begin
    ow1_q  <= $signed({1'b0, sigma0_q}) * $signed(mi0_q);
    exp1_q <= exp0_q;
  end

  // Measure it
  always_ff @(posedge clk) begin
    ow2_q  <= ow1_q;
    exp2_q <= exp1_q;
    pos2_q <= (ow1_q > 0);
    len2_q <= bit_length(64'(ow1_q));
  end

  // Normalize to [2^23, 2^24)
  always_ff @(posedge clk) begin
    vo3_q  <= mantissa(64'(ow2_q), len2_q);
    xo3_q  <= exp2_q + EXP_W'(len2_q) - EXP_W'(1);
    pos3_q <= pos2_q;
  end

  // Clamp the complement, and keep the shift of vo * 2^(xo + 24)
  always_ff @(posedge clk) begin
    vo4_q   <= vo3_q;
    sh4_q   <= 5'(xo3_q + EXP_W'(24));
    zero4_q <= 1'b0;
    if (!pos3_q || (xo3_q < -EXP_W'(24))) begin
      vo4_q <= ONE;
      sh4_q <= '0;
    end else if (xo3_q >= 0) begin
      zero4_q <= 1'b1;
    end
  end

  // Place the complement in units of 2^-47
  always_ff @(posedge clk) begin
    part5_q <= BI_W'(vo4_q) << sh4_q;
    zero5_q <= zero4_q;
  end

  // Take Bi = 2^47 - vo * 2^(xo + 24), a complement of 1 giving 0
  always_ff @(posedge clk) begin
    out_bi <= zero5_q ? '0 : BI_OUT_W'((BI_ONE - part5_q) >> DROP);
  end

  assign out_valid = tag_q[DEPTH-1].valid;
  assign out_last  = tag_q[DEPTH-1].last;
  assign out_tag   = tag_q[DEPTH-1].tag;
  assign out_layer = tag_q[DEPTH-1].layer;

endmodule
