// Whitening unit

module dn_wht
  import dn_pkg::*;
#(
    parameter int NANT = 32,
    parameter int NLAYER = 8,
    parameter int WHT_MACS = 256
) (
    input logic clk,
    input logic rst_n,

    dn_gstore_if.gram hin_bus,
    dn_gstore_if.hin  gram_bus,
    dn_qring_if.wht   qring_bus,
    dn_hstore_if.wht  hstore_bus,
    dn_close_if.user  close_bus
);

  localparam int RSLOT_W = $clog2(QRING_DEPTH);
  localparam int COL_W = (NANT > 1) ? $clog2(NANT) : 1;
  localparam int LIDX_W = (NLAYER > 1) ? $clog2(NLAYER) : 1;
  localparam int READS = (NLAYER + 1) / 2;
  localparam int READ_W = (READS > 1) ? $clog2(READS) : 1;
  localparam int HS_DEPTH = hstore_bus.HSTORE_DEPTH;
  localparam int HS_SLOT_W = hstore_bus.SLOT_IDX_W;
  localparam int BEAT_IDX_W = hstore_bus.BEAT_IDX_W;
  localparam int CLOSE_DEPTH = 4;
  localparam int CLOSE_W = $clog2(CLOSE_DEPTH);
  localparam int TERMS = wht_terms(NANT, WHT_MACS);
  localparam int LANES = WHT_MACS / TERMS;
  localparam int PARTS = NLAYER / LANES;
  localparam int BW_W = MANT_W + SMP_W + 1 + $clog2(NANT);
  localparam int BADDR_W = $clog2(NANT * PARTS);

  if ((NANT * NLAYER) % WHT_MACS != 0) begin : g_macs_check
    $error("WHT_MACS must divide NANT * NLAYER");
  end

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [GIDX_W:0]   count;
  } close_t;

  // Ring
  logic release_head;
  logic [RSLOT_W:0] ring_count;
  logic [RSLOT_W-1:0] head_idx;
  dn_qring_hdr_t ring_hdr[QRING_DEPTH];
  logic ring_rd_en;
  logic [RSLOT_W-1:0] ring_rd_slot;
  logic [COL_W-1:0] ring_rd_row;
  logic [NANT-1:0][2*MANT_W-1:0] ring_rd_data;

  dn_wht_ring #(
      .NANT(NANT)
  ) u_ring (
      .clk(clk),
      .rst_n(rst_n),
      .qring_bus(qring_bus),
      .release_head(release_head),
      .ring_count(ring_count),
      .head_idx(head_idx),
      .ring_hdr(ring_hdr),
      .rd_en(ring_rd_en),
      .rd_slot(ring_rd_slot),
      .rd_row(ring_rd_row),
      .rd_data(ring_rd_data)
  );

  // Find the entry of the head granule's group
  logic [SLOT_W-1:0] head_slot;
  logic [GIDX_W-1:0] head_pos;
  logic match_found;
  logic [RSLOT_W-1:0] match_idx;

  assign head_slot = ring_hdr[head_idx].slot;
  assign head_pos  = ring_hdr[head_idx].cov_pos;

  always_comb begin
    match_found = 1'b0;
    match_idx   = head_idx;
    for (int i = QRING_DEPTH - 1; i >= 0; i--) begin
      logic [RSLOT_W-1:0] idx;
      idx = head_idx + RSLOT_W'(i);
      if ((i < int'(ring_count)) && (ring_hdr[idx].slot == hin_bus.hdr.slot)
          && (ring_hdr[idx].cov_pos == hin_bus.hdr.cov_pos)) begin
        match_found = 1'b1;
        match_idx   = idx;
      end
    end
  end

  // Closes waiting for their granules
  close_t close_q[CLOSE_DEPTH];
  logic [CLOSE_W:0] close_used;
  logic [CLOSE_W-1:0] close_rd;
  logic [CLOSE_W-1:0] close_wr;
  close_t close_head;
  logic close_pop;
  logic run_valid;
  logic [SLOT_W-1:0] run_slot;
  logic [GIDX_W:0] run_count;
  logic run_end;
  logic drained_valid;
  logic [SLOT_W-1:0] drained_slot;

  assign close_head = close_q[close_rd];
  assign close_pop = (close_used != '0) && ((close_head.count == '0)
      || (run_valid && (run_slot == close_head.slot) && (run_count == close_head.count)));

  // End the run and forget the last granule with the close of its granules. A later slot can
  // carry the same number once the slot numbers come round, and it must neither add to this
  // count nor release its own groups by the position of the old slot's last granule.
  assign run_end = close_pop && (close_head.count != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      close_used <= '0;
      close_rd <= '0;
      close_wr <= '0;
      drained_valid <= 1'b0;
      drained_slot <= '0;
    end else begin
      close_used <= close_used + (CLOSE_W + 1)'(close_bus.valid) - (CLOSE_W + 1)'(close_pop);
      if (close_bus.valid) begin
        close_wr <= close_wr + 1'b1;
      end
      if (close_pop) begin
        close_rd <= close_rd + 1'b1;
        drained_valid <= 1'b1;
        drained_slot <= close_head.slot;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (close_bus.valid) begin
      close_q[close_wr] <= '{slot: close_bus.slot, count: close_bus.count};
    end
  end

  // Granules taken from the store, of every kind
  logic hin_take;
  logic last_valid;
  logic [SLOT_W-1:0] last_slot;
  logic [GIDX_W-1:0] last_pos;
  logic [HS_SLOT_W-1:0] hs_next;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_valid <= 1'b0;
      run_slot <= '0;
      run_count <= '0;
      last_valid <= 1'b0;
      last_slot <= '0;
      last_pos <= '0;
      hs_next <= '0;
    end else if (hin_take) begin
      run_valid <= 1'b1;
      run_slot <= hin_bus.hdr.slot;
      run_count <= (run_valid && !run_end && (run_slot == hin_bus.hdr.slot)) ? run_count + 1'b1
          : 1;
      last_valid <= 1'b1;
      last_slot <= hin_bus.hdr.slot;
      last_pos <= hin_bus.hdr.cov_pos;
      hs_next <= (hs_next == HS_SLOT_W'(HS_DEPTH - 1)) ? '0 : hs_next + 1'b1;
    end else if (run_end) begin
      run_valid  <= 1'b0;
      last_valid <= 1'b0;
    end
  end

  // Release the oldest entry once no granule can still need it
  logic stage_use;
  logic [RSLOT_W-1:0] stage_idx;
  logic issue_use;
  logic [RSLOT_W-1:0] issue_idx;
  logic rel_drained;
  logic rel_taken;
  logic rel_waiting;
  logic [SLOT_W-1:0] drained_ahead;

  assign drained_ahead = drained_slot - head_slot;
  assign rel_drained = drained_valid && !drained_ahead[SLOT_W-1];
  assign rel_taken = last_valid && (head_slot == last_slot) && (head_pos < last_pos);
  assign rel_waiting = hin_bus.valid && hin_bus.hdr.irc && (head_slot == hin_bus.hdr.slot)
      && (head_pos < hin_bus.hdr.cov_pos);
  assign release_head = (ring_count != '0) && !(stage_use && (stage_idx == head_idx))
      && !(issue_use && (issue_idx == head_idx))
      && (rel_drained || rel_taken || rel_waiting);

  // MAC array and output buffers
  logic mac_start;
  logic mac_settled;
  logic [NANT*NLAYER-1:0][CPLX_W-1:0] mac_hn;
  logic hn_wr_en;
  logic [LIDX_W-1:0] hn_wr_layer_a;
  logic [LIDX_W-1:0] hn_wr_layer_b;
  logic bw_wr_en;
  logic bw_wr_half;
  logic [BADDR_W-1:0] bw_wr_addr;
  logic bw_wr_first;
  logic bw_wr_last;
  logic [LANES-1:0][1:0][BW_W-1:0] bw_wr_data;
  logic half_ptr;
  logic [1:0] half_free;
  logic alloc_en;
  logic alloc_ready;
  logic out_valid;
  dn_gran_hdr_t out_hdr;
  logic [NANT-1:0][CPLX_W-1:0] out_col_a;
  logic [NANT-1:0][CPLX_W-1:0] out_col_b;
  logic out_take;
  logic out_empty;
  logic issue_pending;
  logic issue_half;
  logic stage_missing;
  dn_gran_hdr_t stage_hdr;
  logic signed [QEXP_W-1:0] stage_qexp;
  logic [HS_SLOT_W-1:0] stage_hs_slot;
  dn_gran_hdr_t issue_hdr;
  logic signed [QEXP_W-1:0] issue_qexp;
  logic [HS_SLOT_W-1:0] issue_hs_slot;

  dn_wht_mac #(
      .NANT(NANT),
      .NLAYER(NLAYER),
      .WHT_MACS(WHT_MACS)
  ) u_mac (
      .clk(clk),
      .rst_n(rst_n),
      .hn_wr_en(hn_wr_en),
      .hn_wr_layer_a(hn_wr_layer_a),
      .hn_wr_layer_b(hn_wr_layer_b),
      .hn_wr_a(hin_bus.col_a),
      .hn_wr_b(hin_bus.col_b),
      .start(mac_start),
      .start_ring(stage_idx),
      .start_missing(stage_missing),
      .start_half(half_ptr),
      .settled(mac_settled),
      .hn_out(mac_hn),
      .rd_en(ring_rd_en),
      .rd_slot(ring_rd_slot),
      .rd_row(ring_rd_row),
      .rd_data(ring_rd_data),
      .bw_wr_en(bw_wr_en),
      .bw_wr_half(bw_wr_half),
      .bw_wr_addr(bw_wr_addr),
      .bw_wr_first(bw_wr_first),
      .bw_wr_last(bw_wr_last),
      .bw_wr_data(bw_wr_data)
  );

  dn_wht_out #(
      .NANT(NANT),
      .NLAYER(NLAYER),
      .WHT_MACS(WHT_MACS),
      .HS_SLOT_W(HS_SLOT_W),
      .BEAT_IDX_W(BEAT_IDX_W)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .bw_wr_en(bw_wr_en),
      .bw_wr_half(bw_wr_half),
      .bw_wr_addr(bw_wr_addr),
      .bw_wr_first(bw_wr_first),
      .bw_wr_last(bw_wr_last),
      .bw_wr_data(bw_wr_data),
      .half_claim(mac_start),
      .half_claim_idx(half_ptr),
      .half_free(half_free),
      .alloc_en(alloc_en),
      .alloc_half(issue_half),
      .alloc_hdr(issue_hdr),
      .alloc_qexp(issue_qexp),
      .alloc_hs_slot(issue_hs_slot),
      .alloc_hn(mac_hn),
      .alloc_ready(alloc_ready),
      .out_valid(out_valid),
      .out_hdr(out_hdr),
      .col_a_idx(gram_bus.col_a_idx),
      .col_b_idx(gram_bus.col_b_idx),
      .col_a(out_col_a),
      .col_b(out_col_b),
      .out_take(out_take),
      .b_wr_en(hstore_bus.b_wr_en),
      .b_wr_ready(hstore_bus.b_wr_ready),
      .b_wr_slot(hstore_bus.b_wr_slot),
      .b_wr_beat(hstore_bus.b_wr_beat),
      .b_wr_data(hstore_bus.b_wr_data),
      .empty(out_empty)
  );

  // Column fetch into the staging buffer
  logic fetch_active;
  logic [READ_W-1:0] fetch_read;
  logic fetch_last;
  logic fetch_start;
  logic fetch_data;
  logic fetch_tail;
  logic [LIDX_W-1:0] fetch_layer;
  logic stage_full;
  logic through;
  logic through_q;

  assign fetch_last = fetch_active && (fetch_read == READ_W'(READS - 1));
  assign fetch_start = !fetch_active && !fetch_tail && (!stage_full || mac_start)
      && hin_bus.valid && hin_bus.hdr.irc && match_found;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_active <= 1'b0;
      fetch_read   <= '0;
      fetch_data   <= 1'b0;
      fetch_tail   <= 1'b0;
    end else begin
      if (fetch_start) begin
        fetch_active <= 1'b1;
        fetch_read   <= '0;
      end else if (fetch_active) begin
        fetch_read <= fetch_read + 1'b1;
        if (fetch_last) begin
          fetch_active <= 1'b0;
        end
      end
      fetch_data <= fetch_active;
      fetch_tail <= fetch_last;
    end
  end

  always_ff @(posedge clk) begin
    fetch_layer <= LIDX_W'(2 * int'(fetch_read));
  end

  assign hn_wr_en = fetch_data;
  assign hn_wr_layer_a = fetch_layer;
  assign hn_wr_layer_b = fetch_layer + 1'b1;

  // Header of the staged granule, with the flags of its ring entry
  always_ff @(posedge clk) begin
    if (fetch_start) begin
      stage_hdr <= hin_bus.hdr;
      stage_hdr.irc <= 1'b1;
      stage_hdr.cov_missing <= ring_hdr[match_idx].missing;
      stage_hdr.cov_singular <= ring_hdr[match_idx].singular && !ring_hdr[match_idx].missing;
      stage_hdr.uexp <= '0;
      stage_qexp <= ring_hdr[match_idx].qexp;
      stage_hs_slot <= hs_next;
      stage_missing <= ring_hdr[match_idx].missing;
    end
    if (mac_start) begin
      issue_hdr <= stage_hdr;
      issue_qexp <= stage_qexp;
      issue_hs_slot <= stage_hs_slot;
      issue_half <= half_ptr;
    end
  end

  // Start the MAC pass once the last column is written, and hand the finished granule's
  // columns to an output buffer in the same cycle as the next start loads them
  assign alloc_en = issue_pending && mac_settled && alloc_ready;
  assign mac_start = stage_full && mac_settled && half_free[half_ptr]
      && (!issue_pending || alloc_en);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_full <= 1'b0;
      stage_use <= 1'b0;
      stage_idx <= '0;
      issue_pending <= 1'b0;
      issue_use <= 1'b0;
      issue_idx <= '0;
      half_ptr <= 1'b0;
    end else begin
      if (fetch_tail) begin
        stage_full <= 1'b1;
      end else if (mac_start) begin
        stage_full <= 1'b0;
      end

      // Keep the ring entries of the staged and the running granule
      if (fetch_start) begin
        stage_use <= 1'b1;
        stage_idx <= match_idx;
      end else if (mac_start) begin
        stage_use <= 1'b0;
      end
      if (mac_start) begin
        issue_use <= 1'b1;
        issue_idx <= stage_idx;
      end else if (mac_settled) begin
        issue_use <= 1'b0;
      end

      if (mac_start) begin
        issue_pending <= 1'b1;
        half_ptr <= !half_ptr;
      end else if (alloc_en) begin
        issue_pending <= 1'b0;
      end
    end
  end

  assign through = !fetch_active && !fetch_tail && !stage_full && !issue_pending && mac_settled
      && out_empty;

  // Pass MMSE granules straight through while nothing is held here
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      through_q <= 1'b1;
    end else begin
      through_q <= through;
    end
  end

  assign hin_take = hin_bus.take;
  assign hin_bus.take = through ? gram_bus.take : fetch_last;
  assign hin_bus.col_a_idx = fetch_active ? LIDX_W'(2 * int'(fetch_read)) : gram_bus.col_a_idx;
  assign hin_bus.col_b_idx = fetch_active ? LIDX_W'(2 * int'(fetch_read) + 1) : gram_bus.col_b_idx;
  assign out_take = !through && gram_bus.take;

  assign gram_bus.valid = through ? (hin_bus.valid && !hin_bus.hdr.irc) : out_valid;
  assign gram_bus.hdr = through ? hin_bus.hdr : out_hdr;
  assign gram_bus.col_a = through_q ? hin_bus.col_a : out_col_a;
  assign gram_bus.col_b = through_q ? hin_bus.col_b : out_col_b;

endmodule
