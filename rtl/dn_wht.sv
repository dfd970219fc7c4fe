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
  // A waiting close has a granule in the two-granule store of dn_hin, so at most two wait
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

  // Closes and ring entries are tied by order alone. Order 0 is the close that drains next, or
  // the open intake while no close waits, order k the k-th waiting close after it, and the open
  // intake follows the waiting closes. ORDER_DEAD marks an entry whose close has drained.
  localparam int ORDER_W = CLOSE_W + 1;
  localparam logic [ORDER_W-1:0] ORDER_DEAD = '1;

  // Size the counts of commits still due. Those groups are held ahead of the ring in fewer than
  // 2^GIDX_W entries and missing runs (the covariance store, its run queue and the inverter),
  // and a run holds fewer than 2^GIDX_W groups.
  localparam int DUE_W = 2 * GIDX_W;

  // Queue the closes waiting for their granules, head at index 0
  logic [CLOSE_W:0] close_used;
  logic [CLOSE_DEPTH-1:0][GIDX_W:0] close_left;
  logic [CLOSE_DEPTH-1:0][GIDX_W:0] close_due;
  logic [CLOSE_DEPTH-1:0][DUE_W-1:0] close_fold;
  logic [DUE_W-1:0] dead_due;
  logic [GIDX_W:0] open_taken;
  logic [GIDX_W:0] open_committed;
  logic [ORDER_W-1:0] entry_order[QRING_DEPTH];

  logic hin_take;
  logic take_open;
  logic close_pop;
  logic close_push;
  logic close_fold_in;
  logic [CLOSE_W:0] kept_used;
  logic [GIDX_W:0] arrive_left;
  logic [GIDX_W:0] arrive_due;
  logic commit_q;
  logic [RSLOT_W-1:0] commit_slot_q;
  logic commit_dead;
  logic commit_open;
  logic [ORDER_W-1:0] commit_order;
  logic [CLOSE_DEPTH-1:0] commit_due_hit;
  logic [CLOSE_DEPTH-1:0] commit_fold_hit;

  assign hin_take = hin_bus.take;

  // Follow the ring's registered commit, which enters the ring at the next edge
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_q <= 1'b0;
      commit_slot_q <= '0;
    end else begin
      commit_q <= qring_bus.commit;
      if (qring_bus.commit) begin
        commit_slot_q <= qring_bus.wr_slot;
      end
    end
  end

  // Give the commit to the oldest close with entries still due
  always_comb begin
    logic found;
    found = (dead_due != '0);
    commit_dead = found;
    commit_order = ORDER_W'(close_used);
    commit_due_hit = '0;
    commit_fold_hit = '0;
    for (int k = 0; k < CLOSE_DEPTH; k++) begin
      if (!found && (k < int'(close_used))) begin
        if (close_due[k] != '0) begin
          found = 1'b1;
          commit_due_hit[k] = 1'b1;
          commit_order = ORDER_W'(k);
        end else if (close_fold[k] != '0) begin
          found = 1'b1;
          commit_fold_hit[k] = 1'b1;
          commit_dead = 1'b1;
        end
      end
    end
    commit_open = commit_q && !found;
    if (commit_dead) begin
      commit_order = ORDER_DEAD;
    end
  end

  // Count the head close's granules as they are taken, and those of the open intake while no
  // close waits
  assign take_open = hin_take && (close_used == '0);
  assign close_pop = hin_take && (close_used != '0) && (close_left[0] == (GIDX_W + 1)'(1));
  assign kept_used = close_used - (CLOSE_W + 1)'(close_pop);

  // Queue an arriving close only while granules of its intake are still to be taken. Otherwise
  // its entries still due are dead, so they go to the fold count of the last waiting close or,
  // with none waiting, straight to the dead count.
  assign arrive_left = close_bus.count - open_taken - (GIDX_W + 1)'(take_open);
  assign arrive_due = close_bus.cov - open_committed - (GIDX_W + 1)'(commit_open);
  assign close_push = close_bus.valid && (arrive_left != '0);
  assign close_fold_in = close_bus.valid && (arrive_left == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      close_used <= '0;
      close_left <= '0;
      close_due <= '0;
      close_fold <= '0;
      dead_due <= '0;
      open_taken <= '0;
      open_committed <= '0;
    end else begin
      logic [CLOSE_DEPTH-1:0][GIDX_W:0] left;
      logic [CLOSE_DEPTH-1:0][GIDX_W:0] due;
      logic [CLOSE_DEPTH-1:0][DUE_W-1:0] fold;
      logic [DUE_W-1:0] dead;
      left = close_left;
      due  = close_due;
      fold = close_fold;
      dead = dead_due;

      // Count the commit
      if (commit_q) begin
        for (int k = 0; k < CLOSE_DEPTH; k++) begin
          if (commit_due_hit[k]) begin
            due[k] = due[k] - 1'b1;
          end
          if (commit_fold_hit[k]) begin
            fold[k] = fold[k] - 1'b1;
          end
        end
        if (dead != '0) begin
          dead = dead - 1'b1;
        end
      end

      // Count the take and drain the head close
      if (hin_take && (close_used != '0)) begin
        left[0] = left[0] - 1'b1;
      end
      if (close_pop) begin
        dead = dead + DUE_W'(due[0]) + fold[0];
        for (int k = 0; k < CLOSE_DEPTH - 1; k++) begin
          left[k] = left[k+1];
          due[k]  = due[k+1];
          fold[k] = fold[k+1];
        end
        left[CLOSE_DEPTH-1] = '0;
        due[CLOSE_DEPTH-1]  = '0;
        fold[CLOSE_DEPTH-1] = '0;
      end

      // Queue or fold the arriving close
      if (close_push) begin
        left[CLOSE_W'(kept_used)] = arrive_left;
        due[CLOSE_W'(kept_used)]  = arrive_due;
        fold[CLOSE_W'(kept_used)] = '0;
      end else if (close_fold_in) begin
        if (kept_used != '0) begin
          fold[CLOSE_W'(kept_used - 1'b1)] = fold[CLOSE_W'(kept_used - 1'b1)] + DUE_W'(arrive_due);
        end else begin
          dead = dead + DUE_W'(arrive_due);
        end
      end

      close_used <= kept_used + (CLOSE_W + 1)'(close_push);
      close_left <= left;
      close_due <= due;
      close_fold <= fold;
      dead_due <= dead;

      if (close_bus.valid) begin
        open_taken <= '0;
        open_committed <= '0;
      end else begin
        open_taken <= open_taken + (GIDX_W + 1)'(take_open);
        open_committed <= open_committed + (GIDX_W + 1)'(commit_open);
      end
    end
  end

  // Age the order of every entry by a drained close, and retire the open intake's entries by a
  // close with nothing left to take
  function automatic logic [ORDER_W-1:0] aged(input logic [ORDER_W-1:0] order);
    logic [ORDER_W-1:0] next;
    next = order;
    if (close_pop) begin
      next = ((order == '0) || (order == ORDER_DEAD)) ? ORDER_DEAD : order - 1'b1;
    end
    if (close_fold_in && (next == ORDER_W'(kept_used))) begin
      next = ORDER_DEAD;
    end
    return next;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < QRING_DEPTH; i++) begin
        entry_order[i] <= ORDER_DEAD;
      end
    end else begin
      for (int i = 0; i < QRING_DEPTH; i++) begin
        entry_order[i] <= aged(entry_order[i]);
      end
      if (commit_q) begin
        entry_order[commit_slot_q] <= aged(commit_order);
      end
    end
  end

  // Find the entry of the head granule's group among those of order 0. The granule at the head
  // of the store is always of order 0, because the head close has granules still to take.
  logic [GIDX_W-1:0] head_pos;
  logic [ORDER_W-1:0] head_order;
  logic match_found;
  logic [RSLOT_W-1:0] match_idx;

  assign head_pos = ring_hdr[head_idx].cov_pos;
  assign head_order = entry_order[head_idx];

  always_comb begin
    match_found = 1'b0;
    match_idx   = head_idx;
    for (int i = QRING_DEPTH - 1; i >= 0; i--) begin
      logic [RSLOT_W-1:0] idx;
      idx = head_idx + RSLOT_W'(i);
      if ((i < int'(ring_count)) && (entry_order[idx] == '0)
          && (ring_hdr[idx].cov_pos == hin_bus.hdr.cov_pos)) begin
        match_found = 1'b1;
        match_idx   = idx;
      end
    end
  end

  // Keep the last IRC granule taken of order 0. MMSE granules are left out, because an MMSE allocation
  // can lie between two IRC allocations in list order.
  logic taken_valid;
  logic [GIDX_W-1:0] taken_pos;
  logic [HS_SLOT_W-1:0] hs_next;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_valid <= 1'b0;
      taken_pos <= '0;
    end else if (close_pop || (close_fold_in && (kept_used == '0))) begin
      taken_valid <= 1'b0;
    end else if (hin_take && hin_bus.hdr.irc) begin
      taken_valid <= 1'b1;
      taken_pos <= hin_bus.hdr.cov_pos;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hs_next <= '0;
    end else if (hin_take) begin
      hs_next <= (hs_next == HS_SLOT_W'(HS_DEPTH - 1)) ? '0 : hs_next + 1'b1;
    end
  end

  // Release the oldest entry once no granule can still need it
  logic stage_use;
  logic [RSLOT_W-1:0] stage_idx;
  logic issue_use;
  logic [RSLOT_W-1:0] issue_idx;
  logic rel_dead;
  logic rel_taken;
  logic rel_waiting;

  assign rel_dead = (head_order == ORDER_DEAD);
  assign rel_taken = (head_order == '0) && taken_valid && (head_pos < taken_pos);
  assign rel_waiting = (head_order == '0) && hin_bus.valid && hin_bus.hdr.irc
      && (head_pos < hin_bus.hdr.cov_pos);
  assign release_head = (ring_count != '0) && !(stage_use && (stage_idx == head_idx))
      && !(issue_use && (issue_idx == head_idx))
      && (rel_dead || rel_taken || rel_waiting);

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

  assign hin_bus.take = through ? gram_bus.take : fetch_last;
  assign hin_bus.col_a_idx = fetch_active ? LIDX_W'(2 * int'(fetch_read)) : gram_bus.col_a_idx;
  assign hin_bus.col_b_idx = fetch_active ? LIDX_W'(2 * int'(fetch_read) + 1) : gram_bus.col_b_idx;
  assign out_take = !through && gram_bus.take;

  assign gram_bus.valid = through ? (hin_bus.valid && !hin_bus.hdr.irc) : out_valid;
  assign gram_bus.hdr = through ? hin_bus.hdr : out_hdr;
  assign gram_bus.col_a = through_q ? hin_bus.col_a : out_col_a;
  assign gram_bus.col_b = through_q ? hin_bus.col_b : out_col_b;

endmodule
