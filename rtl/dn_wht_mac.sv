// Whitening MAC array

module dn_wht_mac
  import dn_pkg::*;
#(
    parameter  int NANT     = 32,
    parameter  int NLAYER   = 8,
    parameter  int WHT_MACS = 256,
    localparam int RSLOT_W  = $clog2(QRING_DEPTH),
    localparam int COL_W    = (NANT > 1) ? $clog2(NANT) : 1,
    localparam int LIDX_W   = (NLAYER > 1) ? $clog2(NLAYER) : 1,
    localparam int TERMS    = wht_terms(NANT, WHT_MACS),
    localparam int LANES    = WHT_MACS / TERMS,
    localparam int CHUNKS   = NANT / TERMS,
    localparam int PARTS    = NLAYER / LANES,
    localparam int BW_W     = MANT_W + SMP_W + 1 + $clog2(NANT),
    localparam int BADDR_W  = $clog2(NANT * PARTS)
) (
    input logic clk,
    input logic rst_n,

    // Columns of the fetched granule
    input logic                          hn_wr_en,
    input logic [LIDX_W-1:0]             hn_wr_layer_a,
    input logic [LIDX_W-1:0]             hn_wr_layer_b,
    input logic [  NANT-1:0][CPLX_W-1:0] hn_wr_a,
    input logic [  NANT-1:0][CPLX_W-1:0] hn_wr_b,

    // Start of a granule whose columns are loaded
    input logic               start,
    input logic [RSLOT_W-1:0] start_ring,
    input logic               start_missing,
    input logic               start_half,

    output logic settled,
    output logic [NANT*NLAYER-1:0][CPLX_W-1:0] hn_out,

    // Ring row reads
    output logic rd_en,
    output logic [RSLOT_W-1:0] rd_slot,
    output logic [COL_W-1:0] rd_row,
    input logic [NANT-1:0][2*MANT_W-1:0] rd_data,

    // Whitened entries, LANES layers of one row a cycle
    output logic bw_wr_en,
    output logic bw_wr_half,
    output logic [BADDR_W-1:0] bw_wr_addr,
    output logic bw_wr_first,
    output logic bw_wr_last,
    output logic [LANES-1:0][1:0][BW_W-1:0] bw_wr_data
);

  localparam int CHUNK_W = (CHUNKS > 1) ? $clog2(CHUNKS) : 1;
  localparam int PART_W = (PARTS > 1) ? $clog2(PARTS) : 1;
  localparam int STAGES = wht_tree_stages(TERMS);

  typedef struct packed {
    logic valid;
    logic last;
    logic half;
    logic chunk_first;
    logic chunk_last;
    logic [CHUNK_W-1:0] chunk;
    logic [COL_W-1:0] row;
    logic [PART_W-1:0] part;
  } step_t;

  // Issue counters
  logic issuing;
  logic [COL_W-1:0] row;
  logic [PART_W-1:0] part;
  logic [CHUNK_W-1:0] chunk;
  logic [RSLOT_W-1:0] ring_q;
  logic missing_q;
  logic half_q;
  logic chunk_end;
  logic part_end;
  logic row_end;
  step_t issue_step;

  assign chunk_end = (chunk == CHUNK_W'(CHUNKS - 1));
  assign part_end  = (part == PART_W'(PARTS - 1));
  assign row_end   = chunk_end && part_end;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issuing <= 1'b0;
      row <= '0;
      part <= '0;
      chunk <= '0;
    end else if (start) begin
      issuing <= 1'b1;
      row <= '0;
      part <= '0;
      chunk <= '0;
    end else if (issuing) begin
      chunk <= chunk_end ? '0 : chunk + 1'b1;
      if (chunk_end) begin
        part <= part_end ? '0 : part + 1'b1;
      end
      if (row_end) begin
        row <= row + 1'b1;
        if (row == COL_W'(NANT - 1)) begin
          issuing <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      ring_q <= start_ring;
      missing_q <= start_missing;
      half_q <= start_half;
    end
  end

  always_comb begin
    issue_step = '0;
    issue_step.valid = issuing;
    issue_step.last = row_end && (row == COL_W'(NANT - 1));
    issue_step.half = half_q;
    issue_step.chunk_first = (chunk == '0);
    issue_step.chunk_last = chunk_end;
    issue_step.chunk = chunk;
    issue_step.row = row;
    issue_step.part = part;
  end

  // Read the ring row at the first step of a row. The RAM output holds it for the row.
  assign rd_en   = issuing && (chunk == '0) && (part == '0);
  assign rd_slot = ring_q;
  assign rd_row  = row;

  // Operand select stage
  step_t s1_step;
  logic s1_missing;
  logic [NANT-1:0][NLAYER-1:0][CPLX_W-1:0] hn_rot;
  logic [NANT-1:0][2*MANT_W-1:0] q_row;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_step <= '0;
    end else begin
      s1_step <= issue_step;
    end
  end

  always_ff @(posedge clk) begin
    s1_missing <= missing_q;
  end

  // Conjugate the entries taken from the upper triangle's row side
  always_comb begin
    for (int bank = 0; bank < NANT; bank++) begin
      int col;
      logic signed [MANT_W-1:0] imag;
      col = bank - int'(s1_step.row);
      if (col < 0) begin
        col = col + NANT;
      end
      imag = rd_data[bank][2*MANT_W-1:MANT_W];
      if (col < int'(s1_step.row)) begin
        imag = -imag;
      end
      q_row[bank] = s1_missing ? '0 : {imag, rd_data[bank][MANT_W-1:0]};
    end
  end

  // Collect the next granule's columns while the current one runs
  logic [NANT-1:0][NLAYER-1:0][CPLX_W-1:0] hn_next;

  always_ff @(posedge clk) begin
    if (hn_wr_en) begin
      for (int ant = 0; ant < NANT; ant++) begin
        if (int'(hn_wr_layer_a) < NLAYER) begin
          hn_next[ant][hn_wr_layer_a] <= hn_wr_a[ant];
        end
        if (int'(hn_wr_layer_b) < NLAYER) begin
          hn_next[ant][hn_wr_layer_b] <= hn_wr_b[ant];
        end
      end
    end
  end

  // Load the granule and turn its rows. Bank b meets antenna (b - k) mod NANT at row k, so the
  // rows move down one bank after each row but the last. They end one bank short of their place,
  // which the output wiring makes up, so the next granule can load while the last row is read.
  always_ff @(posedge clk) begin
    if (start) begin
      hn_rot <= hn_next;
    end else if (s1_step.valid && s1_step.chunk_last && (s1_step.part == PART_W'(PARTS - 1))
        && !s1_step.last) begin
      for (int ant = 0; ant < NANT; ant++) begin
        hn_rot[ant] <= hn_rot[(ant+NANT-1)%NANT];
      end
    end
  end

  always_comb begin
    for (int ant = 0; ant < NANT; ant++) begin
      for (int layer = 0; layer < NLAYER; layer++) begin
        hn_out[ant*NLAYER+layer] = hn_rot[(ant+NANT-1)%NANT][layer];
      end
    end
  end

  // Operand registers
  step_t s2_step;
  logic [TERMS-1:0][2*MANT_W-1:0] op_q;
  logic [TERMS-1:0][LANES-1:0][CPLX_W-1:0] op_h;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_step <= '0;
    end else begin
      s2_step <= s1_step;
    end
  end

  always_ff @(posedge clk) begin
    for (int term = 0; term < TERMS; term++) begin
      int bank;
      bank = int'(s1_step.chunk) * TERMS + term;
      if (CHUNKS == 1) begin
        bank = term;
      end
      op_q[term] <= q_row[bank];
      for (int lane = 0; lane < LANES; lane++) begin
        op_h[term][lane] <= hn_rot[bank][int'(s1_step.part)*LANES+lane];
      end
    end
  end

  // Real products
  typedef logic signed [MANT_W+SMP_W-1:0] product_t;
  step_t s3_step;
  product_t [TERMS-1:0][LANES-1:0] prod_rr;
  product_t [TERMS-1:0][LANES-1:0] prod_ii;
  product_t [TERMS-1:0][LANES-1:0] prod_ri;
  product_t [TERMS-1:0][LANES-1:0] prod_ir;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_step <= '0;
    end else begin
      s3_step <= s2_step;
    end
  end

  always_ff @(posedge clk) begin
    for (int term = 0; term < TERMS; term++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        logic signed [MANT_W-1:0] q_re;
        logic signed [MANT_W-1:0] q_im;
        logic signed [ SMP_W-1:0] h_re;
        logic signed [ SMP_W-1:0] h_im;
        q_re = op_q[term][MANT_W-1:0];
        q_im = op_q[term][2*MANT_W-1:MANT_W];
        h_re = op_h[term][lane][SMP_W-1:0];
        h_im = op_h[term][lane][CPLX_W-1:SMP_W];
        prod_rr[term][lane] <= q_re * h_re;
        prod_ii[term][lane] <= q_im * h_im;
        prod_ri[term][lane] <= q_re * h_im;
        prod_ir[term][lane] <= q_im * h_re;
      end
    end
  end

  // Complex products, then the adder tree four terms a stage. The nodes of every stage sit in
  // one packed array, level after level, so that no stage leaves entries undriven.
  typedef logic signed [BW_W-1:0] sum_t;

  function automatic int tree_base(int stage);
    int base;
    base = 0;
    for (int level = 0; level < stage; level++) begin
      base = base + wht_tree_width(TERMS, level);
    end
    return base;
  endfunction

  localparam int NODES = tree_base(STAGES + 1);
  localparam int ROOT = tree_base(STAGES);

  step_t [STAGES:0] tree_step;
  sum_t [LANES-1:0][NODES-1:0] tree_re;
  sum_t [LANES-1:0][NODES-1:0] tree_im;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tree_step <= '0;
    end else begin
      for (int stage = STAGES; stage > 0; stage--) begin
        tree_step[stage] <= tree_step[stage-1];
      end
      tree_step[0] <= s3_step;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int term = 0; term < TERMS; term++) begin
        tree_re[lane][term] <= BW_W'(prod_rr[term][lane]) - BW_W'(prod_ii[term][lane]);
        tree_im[lane][term] <= BW_W'(prod_ri[term][lane]) + BW_W'(prod_ir[term][lane]);
      end

      for (int stage = 0; stage < STAGES; stage++) begin
        for (int group = 0; group < wht_tree_width(TERMS, stage + 1); group++) begin
          sum_t sum_re;
          sum_t sum_im;
          sum_re = '0;
          sum_im = '0;
          for (int member = 0; member < 4; member++) begin
            if (4 * group + member < wht_tree_width(TERMS, stage)) begin
              sum_re = sum_re + tree_re[lane][tree_base(stage)+4*group+member];
              sum_im = sum_im + tree_im[lane][tree_base(stage)+4*group+member];
            end
          end
          tree_re[lane][tree_base(stage+1)+group] <= sum_re;
          tree_im[lane][tree_base(stage+1)+group] <= sum_im;
        end
      end
    end
  end

  // Accumulate the chunks of a row
  // The chunk index is spent in the operand select
  /* verilator lint_off UNUSEDSIGNAL */
  step_t tail_step;
  /* verilator lint_on UNUSEDSIGNAL */
  sum_t [LANES-1:0] acc_re;
  sum_t [LANES-1:0] acc_im;

  assign tail_step = tree_step[STAGES];

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      sum_t base_re;
      sum_t base_im;
      base_re = tail_step.chunk_first ? '0 : acc_re[lane];
      base_im = tail_step.chunk_first ? '0 : acc_im[lane];
      acc_re[lane] <= base_re + tree_re[lane][ROOT];
      acc_im[lane] <= base_im + tree_im[lane][ROOT];
      bw_wr_data[lane][0] <= base_re + tree_re[lane][ROOT];
      bw_wr_data[lane][1] <= base_im + tree_im[lane][ROOT];
    end
  end

  // Write each finished part of a row
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bw_wr_en <= 1'b0;
    end else begin
      bw_wr_en <= tail_step.valid && tail_step.chunk_last;
    end
  end

  always_ff @(posedge clk) begin
    if (tail_step.valid && tail_step.chunk_last) begin
      bw_wr_half  <= tail_step.half;
      bw_wr_addr  <= BADDR_W'(int'(tail_step.row) * PARTS + int'(tail_step.part));
      bw_wr_first <= (tail_step.row == '0) && (tail_step.part == '0);
      bw_wr_last  <= tail_step.last;
    end
  end

  // Settled from the cycle of the last operand select
  assign settled = !issuing && (!s1_step.valid || s1_step.last);

endmodule
