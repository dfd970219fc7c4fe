// Filter inverse assembly

module dn_filt_load
  import dn_pkg::*;
#(
    parameter int NLAYER = 8
) (
    input logic clk,
    input logic rst_n,

    input  logic               start,
    input  logic [LAYER_W-1:0] start_layers,
    output logic               busy,
    output logic               done,

    output logic                                   rd_en,
    output logic        [       3:0]               rd_blk,
    input  logic        [       3:0][2*MANT_W-1:0] rd_data,
    input  logic signed [BEXP_W-1:0]               rd_exp,
    output logic                                   rel,

    output logic [NLAYER-1:0][NLAYER-1:0][1:0][MANT_W-1:0] mi,
    output logic [NLAYER-1:0][BEXP_W-1:0] row_exp
);

  localparam int NBLK_ROW = 4;
  localparam int IDX_W = $clog2(NLAYER);
  localparam int DIFF_W = BEXP_W + 1;
  localparam int SPAN_W = 5;
  localparam int SPAN_MAX = MANT_W + 1;
  localparam int VAL_W = MANT_W + 3;
  localparam int RE = 0;
  localparam int IM = 1;

  // Block read, sweep 0 for the row exponents and sweep 1 for the entries
  typedef struct packed {
    logic valid;
    logic sweep;
    logic last;
    logic [1:0] row;
    logic [1:0] col;
  } tag_t;

  typedef logic [3:0][1:0][MANT_W-1:0] block_t;

  // Lanes 0 to 7 hold the block for its own block row, 8 to 15 its conjugate for block row col
  typedef logic [15:0][VAL_W-1:0] lanes_t;

  function automatic logic block_zero(input block_t block, input logic diagonal);
    logic any;
    any = (block[0][RE] != '0) || (block[1] != '0) || (block[3][RE] != '0);
    if (!diagonal) begin
      any = any || (block[0][IM] != '0) || (block[2] != '0) || (block[3][IM] != '0);
    end
    return !any;
  endfunction

  function automatic logic [SPAN_W-1:0] distance(input logic signed [BEXP_W-1:0] row_e,
                                                 input logic signed [BEXP_W-1:0] block_e);
    logic signed [DIFF_W-1:0] diff;
    diff = DIFF_W'(row_e) - DIFF_W'(block_e);
    if (diff < 0) begin
      return '0;
    end
    if (diff > DIFF_W'(SPAN_MAX)) begin
      return SPAN_W'(SPAN_MAX);
    end
    return SPAN_W'(diff);
  endfunction

  logic active_q;
  logic sweep_q;
  logic [1:0] row_q;
  logic [1:0] col_q;
  logic [1:0] last_col_q;
  logic [LAYER_W-1:0] layers_q;
  tag_t issue;
  tag_t arrive_q;
  tag_t tag_a_q;
  tag_t tag_b_q;
  tag_t tag_c_q;
  block_t block_a_q;
  block_t block_conj_a_q;
  logic signed [BEXP_W-1:0] exp_a_q;
  logic [NBLK_ROW-1:0][BEXP_W-1:0] er_q;
  logic [15:0][MANT_W-1:0] value_b_q;
  logic [15:0][SPAN_W-1:0] span_b_q;
  logic [15:0][SPAN_W-1:0] span_c_q;
  lanes_t biased_c_q;
  logic [NLAYER-1:0][NLAYER-1:0][1:0][MANT_W-1:0] mi_q;

  assign issue = '{
          valid: active_q,
          sweep: sweep_q,
          last: (row_q == last_col_q) && (col_q == last_col_q),
          row: row_q,
          col: col_q
      };

  assign rd_en = active_q;
  assign rd_blk = {row_q, col_q};
  assign rel = arrive_q.valid && arrive_q.sweep && arrive_q.last;
  assign busy = active_q || arrive_q.valid || tag_a_q.valid || tag_b_q.valid || tag_c_q.valid;
  assign done = tag_c_q.valid && tag_c_q.sweep && tag_c_q.last;

  // Walk the upper blocks of the used block columns twice
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      sweep_q <= 1'b0;
      row_q <= '0;
      col_q <= '0;
      last_col_q <= '0;
      layers_q <= '0;
      arrive_q <= '0;
      tag_a_q <= '0;
      tag_b_q <= '0;
      tag_c_q <= '0;
    end else begin
      if (start) begin
        // A single block is its own row exponent, so it is read once
        active_q <= 1'b1;
        sweep_q <= start_layers <= LAYER_W'(2);
        row_q <= '0;
        col_q <= '0;
        last_col_q <= (start_layers > LAYER_W'(1)) ? 2'((start_layers - LAYER_W'(1)) >> 1) : '0;
        layers_q <= start_layers;
      end else if (active_q) begin
        if (issue.last) begin
          sweep_q <= 1'b1;
          row_q <= '0;
          col_q <= '0;
          active_q <= !sweep_q;
        end else if (col_q == last_col_q) begin
          row_q <= row_q + 2'd1;
          col_q <= row_q + 2'd1;
        end else begin
          col_q <= col_q + 2'd1;
        end
      end
      arrive_q <= issue;
      tag_a_q  <= arrive_q;
      tag_b_q  <= tag_a_q;
      tag_c_q  <= tag_b_q;
    end
  end

  // Register the block with its conjugate
  always_ff @(posedge clk) begin
    block_a_q <= rd_data;
    exp_a_q   <= rd_exp;
    for (int e = 0; e < 4; e++) begin
      block_conj_a_q[e][RE] <= rd_data[e][MANT_W-1:0];
      block_conj_a_q[e][IM] <= -rd_data[e][2*MANT_W-1:MANT_W];
    end
  end

  // Track the largest exponent of the nonzero blocks of each block row. The first block of the
  // second sweep reaches the bias stage one cycle after the last update, with no wait between.
  always_ff @(posedge clk) begin
    if (start) begin
      er_q <= {NBLK_ROW{BEXP_MIN}};
    end else if (tag_a_q.valid && (!tag_a_q.sweep || (last_col_q == '0)) && !block_zero(
            block_a_q, tag_a_q.row == tag_a_q.col
        )) begin
      for (int b = 0; b < NBLK_ROW; b++) begin
        if (((2'(b) == tag_a_q.row) || (2'(b) == tag_a_q.col)) && ($signed(
                exp_a_q
            ) > $signed(
                er_q[b]
            ))) begin
          er_q[b] <= exp_a_q;
        end
      end
    end
  end

  // Find the alignment distance of each lane
  always_ff @(posedge clk) begin
    for (int n = 0; n < 16; n++) begin
      if (n < 8) begin
        value_b_q[n] <= block_a_q[n/2][n%2];
        span_b_q[n]  <= distance(er_q[tag_a_q.row], exp_a_q);
      end else begin
        value_b_q[n] <= block_conj_a_q[(n-8)/2][n%2];
        span_b_q[n]  <= distance(er_q[tag_a_q.col], exp_a_q);
      end
    end
  end

  // Add the rounding bias, ties away from zero
  always_ff @(posedge clk) begin
    for (int n = 0; n < 16; n++) begin
      logic signed [MANT_W-1:0] value;
      logic signed [ VAL_W-1:0] bias;
      value = $signed(value_b_q[n]);
      bias  = '0;
      if (span_b_q[n] != '0) begin
        bias = (VAL_W'(1) << (span_b_q[n] - SPAN_W'(1))) - VAL_W'(value < 0);
      end
      biased_c_q[n] <= VAL_W'(value) + bias;
    end
    span_c_q <= span_b_q;
  end

  // Shift each lane into place, keep only rows and columns below the layer count
  always_ff @(posedge clk) begin
    if (start) begin
      mi_q <= '0;
    end else if (tag_c_q.valid && tag_c_q.sweep) begin
      for (int e = 0; e < 4; e++) begin
        logic diagonal;
        logic [2:0] row;
        logic [2:0] col;
        logic [1:0][MANT_W-1:0] direct;
        logic [1:0][MANT_W-1:0] mirror;
        diagonal = tag_c_q.row == tag_c_q.col;
        row = {tag_c_q.row, 1'(e / 2)};
        col = {tag_c_q.col, 1'(e % 2)};
        for (int p = 0; p < 2; p++) begin
          direct[p] = MANT_W'($signed(biased_c_q[2*e+p]) >>> span_c_q[2*e+p]);
          mirror[p] = MANT_W'($signed(biased_c_q[8+2*e+p]) >>> span_c_q[8+2*e+p]);
        end
        // A diagonal block has a real diagonal, and its entry (1,0) is the mirror of (0,1)
        if (diagonal && (row == col)) begin
          direct[IM] = '0;
        end
        if ((int'(col) < NLAYER) && (LAYER_W'(col) < layers_q) && !(diagonal && e == 2)) begin
          mi_q[IDX_W'(row)][IDX_W'(col)] <= direct;
          if (row != col) begin
            mi_q[IDX_W'(col)][IDX_W'(row)] <= mirror;
          end
        end
      end
    end
  end

  assign mi = mi_q;

  always_comb begin
    for (int l = 0; l < NLAYER; l++) begin
      row_exp[l] = er_q[l/2];
    end
  end

endmodule
