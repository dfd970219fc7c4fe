// Gram matrix unit

module dn_gram
  import dn_pkg::*;
#(
    parameter int NANT = 32,
    parameter int NLAYER = 8,
    parameter int GRAM_MACS = 32
) (
    input logic clk,
    input logic rst_n,

    dn_gstore_if.gram gstore_bus,
    dn_aring_if.gram  aring_bus
);

  localparam int CHUNKS = NANT / GRAM_MACS;
  localparam int CHUNK_W = (CHUNKS > 1) ? $clog2(CHUNKS) : 1;
  localparam int LIDX_W = (NLAYER > 1) ? $clog2(NLAYER) : 1;
  localparam int NENT = NLAYER * (NLAYER + 1) / 2;
  localparam int REC_DEPTH = 8;
  localparam int REC_W = 3;
  localparam int LEVELS = $clog2(GRAM_MACS);
  localparam int TREE = 2 ** LEVELS;
  localparam int PROD_W = 2 * SMP_W;
  localparam int LANE_W = PROD_W + 1;
  localparam int ACC_W = 38;
  localparam int ENT_FLOP_BITS = 4096;
  localparam int ENT_NEED = 3 * NENT + 8;
  // Deepen an entry FIFO that would stay in flops until it maps to the 64-word register-file
  // macros, because in flops it costs some 16,000 cells at the layout size.
  localparam int ENT_DEPTH = (ENT_NEED * 2 * ACC_W > ENT_FLOP_BITS) ? ENT_NEED : 64;
  localparam int ENT_W = $clog2(ENT_DEPTH);
  localparam int WIDE_W = 64;
  localparam int TSH_W = 7;
  localparam int ONE_EXP_MAX = 61;
  localparam int RING_DEPTH = 64;
  localparam int RING_W = $clog2(RING_DEPTH);
  localparam logic [2*MANT_W-1:0] PAD_DIAG = 2 ** (MANT_W - 2);

  if ((NANT % GRAM_MACS) != 0) begin : g_macs_check
    $error("GRAM_MACS must divide NANT");
  end

  // Entry position, carried beside the data
  typedef struct packed {
    logic valid;
    logic [REC_W-1:0] rec_id;
    logic [2:0] row;
    logic [2:0] col;
    logic [CHUNK_W-1:0] chunk;
    logic chunk_last;
    logic entry_last;
  } fill_meta_t;

  typedef struct packed {
    logic valid;
    logic [REC_W-1:0] rec_id;
    logic [2:0] row;
    logic [2:0] col;
    logic pad;
    logic entry_last;
  } drain_meta_t;

  // Granule records, in order from fill start to commit
  dn_gran_hdr_t rec_hdr[REC_DEPTH];
  logic [WIDE_W-1:0] rec_sigma[REC_DEPTH];
  logic signed [TSH_W-1:0] rec_shift[REC_DEPTH];
  logic [REC_W-1:0] fill_ptr;
  logic [REC_W-1:0] drain_ptr;
  logic [REC_W:0] used_count;
  logic [REC_W:0] full_count;

  // Entry FIFO, written and read in the same row-major order
  logic [ENT_W-1:0] ent_wr_ptr;
  logic [ENT_W-1:0] ent_rd_ptr;
  logic [ENT_W:0] ent_used;
  logic [ENT_W:0] ent_need;

  function automatic logic [ENT_W:0] entry_count(input logic [LAYER_W-1:0] layers);
    return (ENT_W + 1)'((int'(layers) * (int'(layers) + 1)) / 2);
  endfunction

  function automatic logic [ENT_W-1:0] next_entry(input logic [ENT_W-1:0] index);
    return (index == ENT_W'(ENT_DEPTH - 1)) ? '0 : index + 1'b1;
  endfunction

  // Noise term of an MMSE granule, or the identity 2^min(max(w, 0), 61) of an IRC granule
  function automatic logic [WIDE_W-1:0] noise_term(
      input logic irc, input logic [NOISE_W-1:0] noise_var, input logic [HEXP_W-1:0] hexp,
      input logic signed [UEXP_W-1:0] uexp);
    if (!irc) begin
      return WIDE_W'(noise_var) << (2 * hexp);
    end
    if (uexp < 0) begin
      return WIDE_W'(1);
    end
    if (uexp > UEXP_W'(ONE_EXP_MAX)) begin
      return WIDE_W'(1) << ONE_EXP_MAX;
    end
    return WIDE_W'(1) << uexp;
  endfunction

  function automatic logic [3:0] padded_size(input logic [1:0] psize);
    case (psize)
      PSIZE_2: return 4'd2;
      PSIZE_4: return 4'd4;
      default: return 4'd8;
    endcase
  endfunction

  // ---------------------------------------------------------------------
  // Fill: products, adder tree and accumulation into the entry FIFO

  logic fill_busy;
  logic [2:0] fill_row;
  logic [2:0] fill_col;
  logic [CHUNK_W-1:0] fill_chunk;
  logic [2:0] fill_top;
  logic [REC_W-1:0] fill_rec;
  logic fill_start;
  logic issue_valid;
  logic [2:0] issue_row;
  logic [2:0] issue_col;
  logic [CHUNK_W-1:0] issue_chunk;
  logic [2:0] issue_top;
  logic [REC_W-1:0] issue_rec;
  logic issue_chunk_last;
  logic issue_last;

  // Start a granule in the same cycle as its first read, once a record and
  // room for all its entries are free
  assign ent_need = entry_count(gstore_bus.hdr.layers);
  assign fill_start = rst_n && !fill_busy && gstore_bus.valid
      && (used_count != (REC_W + 1)'(REC_DEPTH))
      && (ent_used + ent_need <= (ENT_W + 1)'(ENT_DEPTH));
  assign issue_valid = fill_busy || fill_start;
  assign issue_row = fill_busy ? fill_row : '0;
  assign issue_col = fill_busy ? fill_col : '0;
  assign issue_chunk = fill_busy ? fill_chunk : '0;
  assign issue_top = fill_busy ? fill_top : 3'(gstore_bus.hdr.layers - 1'b1);
  assign issue_rec = fill_busy ? fill_rec : fill_ptr;
  assign issue_chunk_last = (issue_chunk == CHUNK_W'(CHUNKS - 1));
  assign issue_last = issue_chunk_last && (issue_row == issue_top) && (issue_col == issue_top);

  assign gstore_bus.col_a_idx = issue_row[LIDX_W-1:0];
  assign gstore_bus.col_b_idx = issue_col[LIDX_W-1:0];
  assign gstore_bus.take = issue_valid && issue_last;

  // Step through the upper triangle, row by row
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_busy  <= 1'b0;
      fill_row   <= '0;
      fill_col   <= '0;
      fill_chunk <= '0;
      fill_top   <= '0;
      fill_rec   <= '0;
    end else if (issue_valid) begin
      fill_busy <= !issue_last;
      fill_top  <= issue_top;
      fill_rec  <= issue_rec;
      if (!issue_chunk_last) begin
        fill_chunk <= issue_chunk + 1'b1;
        fill_row   <= issue_row;
        fill_col   <= issue_col;
      end else begin
        fill_chunk <= '0;
        if (issue_col != issue_top) begin
          fill_row <= issue_row;
          fill_col <= issue_col + 1'b1;
        end else begin
          fill_row <= issue_row + 1'b1;
          fill_col <= issue_row + 1'b1;
        end
      end
    end
  end

  // Record the granule and its noise term
  always_ff @(posedge clk) begin
    if (fill_start) begin
      rec_hdr[fill_ptr] <= gstore_bus.hdr;
      rec_sigma[fill_ptr] <= noise_term(
          gstore_bus.hdr.irc, gstore_bus.hdr.noise_var, gstore_bus.hdr.hexp, gstore_bus.hdr.uexp
      );
    end
  end

  fill_meta_t meta_read;
  fill_meta_t meta_prod;
  fill_meta_t meta_lane;
  fill_meta_t meta_tree [LEVELS+1];
  // The chunk index is not needed after accumulation
  /* verilator lint_off UNUSEDSIGNAL */
  fill_meta_t meta_acc;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    meta_read = '0;
    meta_read.valid = issue_valid;
    meta_read.rec_id = issue_rec;
    meta_read.row = issue_row;
    meta_read.col = issue_col;
    meta_read.chunk = issue_chunk;
    meta_read.chunk_last = issue_chunk_last;
    meta_read.entry_last = issue_last;
  end

  fill_meta_t meta_data;
  logic signed [SMP_W-1:0] a_re[GRAM_MACS];
  logic signed [SMP_W-1:0] a_im[GRAM_MACS];
  logic signed [SMP_W-1:0] b_re[GRAM_MACS];
  logic signed [SMP_W-1:0] b_im[GRAM_MACS];
  logic signed [PROD_W-1:0] prod_rr[GRAM_MACS];
  logic signed [PROD_W-1:0] prod_ii[GRAM_MACS];
  logic signed [PROD_W-1:0] prod_ri[GRAM_MACS];
  logic signed [PROD_W-1:0] prod_ir[GRAM_MACS];
  logic signed [LANE_W-1:0] lane_re[GRAM_MACS];
  logic signed [LANE_W-1:0] lane_im[GRAM_MACS];

  // Column data arrives one cycle after the index
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      meta_data <= '0;
    end else begin
      meta_data <= meta_read;
    end
  end

  // Pick the antennas of this chunk
  always_comb begin
    for (int lane = 0; lane < GRAM_MACS; lane++) begin
      {a_im[lane], a_re[lane]} = gstore_bus.col_a[int'(meta_data.chunk)*GRAM_MACS+lane];
      {b_im[lane], b_re[lane]} = gstore_bus.col_b[int'(meta_data.chunk)*GRAM_MACS+lane];
    end
  end

  // Multiply conj(a) by b
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < GRAM_MACS; lane++) begin
      prod_rr[lane] <= a_re[lane] * b_re[lane];
      prod_ii[lane] <= a_im[lane] * b_im[lane];
      prod_ri[lane] <= a_re[lane] * b_im[lane];
      prod_ir[lane] <= a_im[lane] * b_re[lane];
    end
  end

  // Combine into real and imaginary parts
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < GRAM_MACS; lane++) begin
      lane_re[lane] <= LANE_W'(prod_rr[lane]) + LANE_W'(prod_ii[lane]);
      lane_im[lane] <= LANE_W'(prod_ri[lane]) - LANE_W'(prod_ir[lane]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      meta_prod <= '0;
      meta_lane <= '0;
    end else begin
      meta_prod <= meta_data;
      meta_lane <= meta_prod;
    end
  end

  // Sum the lanes, one tree level per stage
  logic signed [ACC_W-1:0] tree_re[LEVELS+1][TREE];
  logic signed [ACC_W-1:0] tree_im[LEVELS+1][TREE];

  always_comb begin
    for (int lane = 0; lane < TREE; lane++) begin
      tree_re[0][lane] = (lane < GRAM_MACS) ? ACC_W'(lane_re[lane]) : '0;
      tree_im[0][lane] = (lane < GRAM_MACS) ? ACC_W'(lane_im[lane]) : '0;
    end
    meta_tree[0] = meta_lane;
  end

  for (genvar level = 1; level <= LEVELS; level++) begin : g_tree
    always_ff @(posedge clk) begin
      for (int node = 0; node < TREE; node++) begin
        if (node < (TREE >> level)) begin
          tree_re[level][node] <= tree_re[level-1][2*node] + tree_re[level-1][2*node+1];
          tree_im[level][node] <= tree_im[level-1][2*node] + tree_im[level-1][2*node+1];
        end else begin
          tree_re[level][node] <= '0;
          tree_im[level][node] <= '0;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        meta_tree[level] <= '0;
      end else begin
        meta_tree[level] <= meta_tree[level-1];
      end
    end
  end

  // Accumulate over antenna chunks
  logic signed [ACC_W-1:0] acc_re;
  logic signed [ACC_W-1:0] acc_im;

  always_ff @(posedge clk) begin
    if (meta_tree[LEVELS].valid) begin
      if (meta_tree[LEVELS].chunk == '0) begin
        acc_re <= tree_re[LEVELS][0];
        acc_im <= tree_im[LEVELS][0];
      end else begin
        acc_re <= acc_re + tree_re[LEVELS][0];
        acc_im <= acc_im + tree_im[LEVELS][0];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      meta_acc <= '0;
    end else begin
      meta_acc <= meta_tree[LEVELS];
    end
  end

  // Store the entry and track the largest and smallest diagonal
  logic land;
  logic land_diag;
  logic [ACC_W-1:0] max_diag;
  logic [ACC_W-1:0] min_diag;
  logic [ACC_W-1:0] min_diag_neg;
  logic tail_valid;
  logic [REC_W-1:0] tail_rec;
  logic signed [WIDE_W-1:0] tail_high;
  logic signed [WIDE_W-1:0] tail_low;
  logic [WIDE_W-1:0] tail_max;
  logic signed [TSH_W-1:0] tail_shift;

  assign land = meta_acc.valid && meta_acc.chunk_last;
  assign land_diag = land && (meta_acc.row == meta_acc.col);

  always_ff @(posedge clk) begin
    if (land_diag) begin
      if ((meta_acc.row == '0) || ($signed(acc_re) > $signed(max_diag))) begin
        max_diag <= acc_re;
      end
      if ((meta_acc.row == '0) || ($signed(acc_re) < $signed(min_diag))) begin
        min_diag <= acc_re;
        min_diag_neg <= -acc_re;
      end
    end
  end

  // Add the noise term to both ends. The rounding of Bm can make an IRC diagonal negative, and
  // the shift follows the largest magnitude.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail_valid <= 1'b0;
    end else begin
      tail_valid <= land && meta_acc.entry_last;
    end
  end

  always_ff @(posedge clk) begin
    if (land && meta_acc.entry_last) begin
      tail_rec <= meta_acc.rec_id;
    end
  end

  // Give the 64-bit add and the leading-one search a cycle each
  logic peak_valid;
  logic [REC_W-1:0] peak_rec;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      peak_valid <= 1'b0;
    end else begin
      peak_valid <= tail_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (tail_valid) begin
      peak_rec  <= tail_rec;
      tail_high <= WIDE_W'($signed(max_diag)) + rec_sigma[tail_rec];
      tail_low  <= WIDE_W'($signed(min_diag_neg)) - rec_sigma[tail_rec];
    end
  end

  // Merge the magnitudes by OR, which has the bit length of the larger one
  assign tail_max = (tail_high[WIDE_W-1] ? '0 : tail_high) | (tail_low[WIDE_W-1] ? '0 : tail_low);

  // Find the shift that puts the largest diagonal in [2^22, 2^23). An MMSE diagonal is 0 or at
  // least 2^28, but an IRC one can be as small as the identity alone, so the shift goes down
  // to -22.
  always_comb begin
    tail_shift = '0;
    for (int bit_index = 0; bit_index < WIDE_W - 1; bit_index++) begin
      if (tail_max[bit_index]) begin
        tail_shift = TSH_W'(bit_index - (MANT_W - 2));
      end
    end
  end

  logic done_valid;
  logic [REC_W-1:0] done_rec;
  logic signed [TSH_W-1:0] done_shift;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_valid <= 1'b0;
    end else begin
      done_valid <= peak_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (peak_valid) begin
      done_rec   <= peak_rec;
      done_shift <= tail_shift;
    end
    if (done_valid) begin
      rec_shift[done_rec] <= done_shift;
    end
  end

  // ---------------------------------------------------------------------
  // Drain: normalize and write the padded upper triangle into the ring

  logic drain_busy;
  logic [2:0] drain_row;
  logic [2:0] drain_col;
  logic [2:0] drain_top;
  logic [3:0] drain_layers;
  logic [REC_W-1:0] drain_rec;
  logic drain_start;
  logic [RING_W:0] ring_used;
  logic [RING_W-1:0] ring_slot;
  logic take_valid;
  logic [2:0] take_row;
  logic [2:0] take_col;
  logic [2:0] take_top;
  logic [3:0] take_layers;
  logic [REC_W-1:0] take_rec;
  logic take_read;
  logic take_last;
  logic [2*ACC_W-1:0] ram_rdata;
  drain_meta_t meta_rd;
  drain_meta_t meta_sum;
  drain_meta_t meta_norm[4];

  dn_ram_1r1w #(
      .WIDTH(2 * ACC_W),
      .DEPTH(ENT_DEPTH)
  ) u_entries (
      .clk(clk),
      .wr_en(land),
      .wr_addr(ent_wr_ptr),
      .wr_data({acc_im, acc_re}),
      .rd_en(take_read),
      .rd_addr(ent_rd_ptr),
      .rd_data(ram_rdata)
  );

  assign drain_start = rst_n && !drain_busy && (full_count != '0)
      && (ring_used != (RING_W + 1)'(RING_DEPTH));
  assign take_valid = drain_busy || drain_start;
  assign take_row = drain_busy ? drain_row : '0;
  assign take_col = drain_busy ? drain_col : '0;
  assign take_rec = drain_busy ? drain_rec : drain_ptr;
  assign take_top = drain_busy ? drain_top : 3'(padded_size(rec_hdr[drain_ptr].psize) - 1'b1);
  assign take_layers = drain_busy ? drain_layers : rec_hdr[drain_ptr].layers;
  assign take_last = (take_row == take_top) && (take_col == take_top);
  assign take_read = take_valid && (4'(take_col) < take_layers);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_busy <= 1'b0;
      drain_row <= '0;
      drain_col <= '0;
      drain_top <= '0;
      drain_layers <= '0;
      drain_rec <= '0;
    end else if (take_valid) begin
      drain_busy <= !take_last;
      drain_top <= take_top;
      drain_layers <= take_layers;
      drain_rec <= take_rec;
      if (take_col != take_top) begin
        drain_row <= take_row;
        drain_col <= take_col + 1'b1;
      end else begin
        drain_row <= take_row + 1'b1;
        drain_col <= take_row + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      meta_rd <= '0;
    end else begin
      meta_rd.valid <= take_valid;
      meta_rd.rec_id <= take_rec;
      meta_rd.row <= take_row;
      meta_rd.col <= take_col;
      meta_rd.pad <= (4'(take_col) >= take_layers);
      meta_rd.entry_last <= take_last;
    end
  end

  // Add the noise term on the diagonal
  logic signed [ACC_W-1:0] ram_re;
  logic signed [ACC_W-1:0] ram_im;
  logic signed [WIDE_W-1:0] diag_sigma;
  logic signed [WIDE_W-1:0] sum_re;
  logic signed [WIDE_W-1:0] sum_im;
  logic [WIDE_W-1:0] sum_sigma;
  logic signed [TSH_W-1:0] sum_shift;

  assign {ram_im, ram_re} = ram_rdata;
  assign diag_sigma = (meta_rd.row == meta_rd.col) ? rec_sigma[meta_rd.rec_id] : '0;

  // Drop the imaginary part of the diagonal. It is exactly 0 for MMSE, but not for IRC, where
  // the two columns differ by the rounding of Bm.
  always_ff @(posedge clk) begin
    sum_re <= WIDE_W'(ram_re) + diag_sigma;
    sum_im <= (meta_rd.row == meta_rd.col) ? '0 : WIDE_W'(ram_im);
    sum_sigma <= rec_sigma[meta_rd.rec_id];
    sum_shift <= rec_shift[meta_rd.rec_id];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      meta_sum <= '0;
    end else begin
      meta_sum <= meta_rd;
    end
  end

  // Round and saturate to 24 bits
  logic signed [MANT_W-1:0] norm_re;
  logic signed [MANT_W-1:0] norm_im;
  logic signed [MANT_W-1:0] norm_sigma;

  dn_gram_norm #(
      .IN_W(WIDE_W),
      .SHIFT_W(TSH_W)
  ) u_norm_re (
      .clk(clk),
      .in_x(sum_re),
      .in_shift(sum_shift),
      .out_y(norm_re)
  );

  dn_gram_norm #(
      .IN_W(WIDE_W),
      .SHIFT_W(TSH_W)
  ) u_norm_im (
      .clk(clk),
      .in_x(sum_im),
      .in_shift(sum_shift),
      .out_y(norm_im)
  );

  dn_gram_norm #(
      .IN_W(WIDE_W),
      .SHIFT_W(TSH_W)
  ) u_norm_sigma (
      .clk(clk),
      .in_x(sum_sigma),
      .in_shift(sum_shift),
      .out_y(norm_sigma)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      meta_norm <= '{default: '0};
    end else begin
      meta_norm[0] <= meta_sum;
      for (int stage = 1; stage < 4; stage++) begin
        meta_norm[stage] <= meta_norm[stage-1];
      end
    end
  end

  // Write the ring. The commit goes out with the last entry, because at eight
  // layers the write port is busy in every cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aring_bus.wr_en  <= 1'b0;
      aring_bus.commit <= 1'b0;
    end else begin
      aring_bus.wr_en  <= meta_norm[3].valid;
      aring_bus.commit <= meta_norm[3].valid && meta_norm[3].entry_last;
    end
  end

  always_ff @(posedge clk) begin
    if (meta_norm[3].valid) begin
      aring_bus.wr_slot  <= ring_slot;
      aring_bus.wr_entry <= {meta_norm[3].row, meta_norm[3].col};
      if (!meta_norm[3].pad) begin
        aring_bus.wr_data <= {norm_im, norm_re};
      end else if (meta_norm[3].row == meta_norm[3].col) begin
        aring_bus.wr_data <= PAD_DIAG;
      end else begin
        aring_bus.wr_data <= '0;
      end
      aring_bus.hdr <= rec_hdr[meta_norm[3].rec_id];
      aring_bus.info.aexp <= AEXP_W'(rec_shift[meta_norm[3].rec_id]);
      aring_bus.info.sigma_m <= norm_sigma;
      aring_bus.info.near_singular <= 1'b0;
    end
  end

  // Track records, entries and ring slots
  logic commit_now;

  assign commit_now = meta_norm[3].valid && meta_norm[3].entry_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_ptr   <= '0;
      drain_ptr  <= '0;
      used_count <= '0;
      full_count <= '0;
      ent_wr_ptr <= '0;
      ent_rd_ptr <= '0;
      ent_used   <= '0;
      ring_used  <= '0;
      ring_slot  <= '0;
    end else begin
      if (fill_start) begin
        fill_ptr <= fill_ptr + 1'b1;
      end
      if (drain_start) begin
        drain_ptr <= drain_ptr + 1'b1;
      end
      if (land) begin
        ent_wr_ptr <= next_entry(ent_wr_ptr);
      end
      if (take_read) begin
        ent_rd_ptr <= next_entry(ent_rd_ptr);
      end
      if (commit_now) begin
        ring_slot <= ring_slot + 1'b1;
      end
      used_count <= used_count + (REC_W + 1)'(fill_start) - (REC_W + 1)'(commit_now);
      full_count <= full_count + (REC_W + 1)'(done_valid) - (REC_W + 1)'(drain_start);
      ent_used   <= ent_used + (fill_start ? ent_need : '0) - (ENT_W + 1)'(take_read);
      ring_used  <= ring_used + (RING_W + 1)'(drain_start) - (RING_W + 1)'(aring_bus.rel);
    end
  end

endmodule
