// MMSE filter and weight producer

module dn_filt
  import dn_pkg::*;
#(
    parameter int NANT = 32,
    parameter int NLAYER = 8,
    parameter int FILT_MACS = 64,
    parameter int EQ_ANT_PER_CYCLE = 16
) (
    input logic clk,
    input logic rst_n,
    dn_cfg_if.timing cfg_bus,
    dn_iring_if.filt iring_bus,
    dn_hstore_if.filt hstore_bus,
    dn_close_if.user close_bus,
    dn_wbank_wr_if.filt wbank_wr_bus,
    dn_stat_if.filt stat_bus
);

  // Antennas per pass cycle, limited by the MACs, one H store beat and one bank word. With
  // fewer MACs than NLAYER squared, one antenna takes several cycles, a block of rows each.
  localparam int GROUP = filt_antennas(NANT, NLAYER, FILT_MACS, EQ_ANT_PER_CYCLE);
  localparam int NGROUP = NANT / GROUP;
  localparam int ROWS = filt_rows(NLAYER, FILT_MACS);
  localparam int TERMS = filt_terms(NLAYER, FILT_MACS);
  localparam bit NARROW = filt_narrow(NLAYER, FILT_MACS);
  localparam int WORDS = NANT / EQ_ANT_PER_CYCLE;
  localparam int WORD_IDX_W = (WORDS > 1) ? $clog2(WORDS) : 1;

  // H store geometry
  localparam int BEATS = (NANT * NLAYER) / BEAT_LANES;
  localparam int BEAT_IDX_W = (BEATS > 1) ? $clog2(BEATS) : 1;

  // Datapath widths
  localparam int GW_W = MANT_W + SMP_W + $clog2(2 * NLAYER);
  localparam int BW_W = MANT_W + SMP_W + $clog2(2 * NANT) + 1;
  localparam int EXP_W = 14;
  localparam int BI_DROP = 8;
  localparam int ROW_W = GROUP * ROWS * 2 * GW_W;

  // Elaboration limits of this datapath
  if ((NLAYER < 2) || (NLAYER > 8)) begin : g_bad_nlayer
    $error("dn_filt supports NLAYER 2 to 8");
  end
  if (((NANT * NLAYER) % BEAT_LANES) != 0) begin : g_bad_beats
    $error("dn_filt needs NANT * NLAYER to fill whole estimate beats");
  end
  if (FILT_MACS < 1) begin : g_bad_macs
    $error("dn_filt needs FILT_MACS of at least 1");
  end
  if (BW_W < 48 - BI_DROP) begin : g_bad_bw
    $error("dn_filt needs a gain sum of at least 40 bits to hold the IRC gain");
  end
  if ((NANT % EQ_ANT_PER_CYCLE) != 0 || (NANT % GROUP) != 0) begin : g_bad_group
    $error("dn_filt needs EQ_ANT_PER_CYCLE and its antenna group to divide NANT");
  end

  // Granules in flight, each owning one entry of the row buffers and the context registers.
  // Eight cover the depth from the ring read to the meta write at one granule per pass, builds
  // with short passes need sixteen because the fixed pipeline depth stays the same, and the
  // long passes of a narrow build need two.
  localparam int NENTRY = filt_entries(NANT, NLAYER, FILT_MACS, EQ_ANT_PER_CYCLE);
  localparam int ENTRY_W = $clog2(NENTRY);
  localparam int PARTS = NLAYER / ROWS;
  localparam int ROW_ADDR_W = $clog2(NENTRY * NGROUP * PARTS);
  localparam int HROW_ADDR_W = $clog2(NENTRY * NGROUP);
  localparam int HROW_W = GROUP * NLAYER * 2 * SMP_W;
  localparam int GMROW_W = GROUP * ROWS * 2 * MANT_W;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [EPOCH_W-1:0] epoch;
    logic [GIDX_W:0] count;
  } close_t;

  // Entry state, set and cleared by the stages below
  logic [NENTRY-1:0] busy_q;
  logic [NENTRY-1:0] shift_ready_q;
  logic [NENTRY-1:0] sum_ready_q;
  logic [NENTRY-1:0] gain_ready_q;
  logic pipe_empty;

  // Per-entry context
  logic [NENTRY-1:0][GIDX_W-1:0] ctx_gidx_q;
  logic [NENTRY-1:0][LAYER_W-1:0] ctx_layers_q;
  logic [NENTRY-1:0][HEXP_W-1:0] ctx_hexp_q;
  logic [NENTRY-1:0][MANT_W-1:0] ctx_sigma_q;
  logic [NENTRY-1:0][AEXP_W-1:0] ctx_aexp_q;
  logic [NENTRY-1:0] ctx_singular_q;
  logic [NENTRY-1:0] ctx_irc_q;
  logic [NENTRY-1:0] ctx_cov_missing_q;
  logic [NENTRY-1:0] ctx_cov_singular_q;
  logic [NENTRY-1:0] bi_ready_q;
  logic [NENTRY-1:0][NLAYER-1:0][BEXP_W-1:0] ctx_row_exp_q;
  logic [NENTRY-1:0][NLAYER-1:0][MANT_W-1:0] ctx_mi_diag_q;
  logic [NENTRY-1:0][NLAYER-1:0][EXP_W-1:0] ctx_shift_q;
  logic [NENTRY-1:0][NLAYER-1:0][BW_W-1:0] ctx_bw_q;
  logic [NENTRY-1:0][NLAYER-1:0][MANT_W-1:0] ctx_gmax_q;
  logic [NENTRY-1:0][NLAYER-1:0][SINR_W-1:0] ctx_sinr_q;
  logic [NENTRY-1:0][NLAYER-1:0][WEXP_W-1:0] ctx_wexp_q;
  logic [NENTRY-1:0][NLAYER-1:0][RECIP_W-1:0] ctx_rb_q;
  logic [NENTRY-1:0][NLAYER-1:0][EXP_W-1:0] ctx_wshift_q;
  logic [NENTRY-1:0] ctx_gain_flag_q;

  // Ring front end
  logic [ENTRY_W-1:0] load_entry_q;
  logic [ENTRY_W-1:0] next_entry_q;
  logic next_valid_q;
  logic [1:0] gap_q;
  logic [NENTRY-1:0] live_q;
  logic load_busy;
  logic load_rd_en;
  logic load_done;
  logic load_rel;
  logic [NLAYER-1:0][NLAYER-1:0][1:0][MANT_W-1:0] load_mi;
  logic [NLAYER-1:0][BEXP_W-1:0] load_row_exp;
  logic gran_ready;
  logic gran_start;
  logic gran_drop;

  // Pass one
  logic p1_idle;
  logic p1_start;
  logic p1_taken;
  logic p1_hstore_rd_en;
  logic [BEAT_IDX_W-1:0] p1_hstore_beat;
  logic p1_hstore_done;
  logic p1_shift_valid;
  logic [ENTRY_W-1:0] p1_shift_entry;
  logic [NLAYER-1:0][EXP_W-1:0] p1_shift;

  // H store

  logic head_full;
  logic hstore_rel;
  logic [AXIS_IN_W-1:0] hram_rd_data;

  assign hstore_rel = gran_drop || (rst_n && p1_hstore_done);

  dn_filt_hstore #(
      .NANT  (NANT),
      .NLAYER(NLAYER)
  ) u_hstore (
      .clk(clk),
      .rst_n(rst_n),
      .hstore_bus(hstore_bus),
      .rd_en(p1_hstore_rd_en),
      .rd_beat(p1_hstore_beat),
      .rd_data(hram_rd_data),
      .rel(hstore_rel),
      .head_full(head_full)
  );

  // Bank handshake

  // Two closes suffice. The head pops in the boundary cycle that expires its slot, or a cycle
  // later if it held a bank and lost it there. The close of slot x arrives 3 cycles after its
  // boundary at the earliest, when only the close of the slot just before x can still wait.
  // Neither the acquire of a close nor the release may therefore wait for cancelled granules to
  // drain from the front end.
  localparam int CLOSE_DEPTH = 2;
  localparam int CLOSE_IDX_W = $clog2(CLOSE_DEPTH);
  localparam int CLOSE_LEVEL_W = $clog2(CLOSE_DEPTH + 1);

  close_t [CLOSE_DEPTH-1:0] close_fifo_q;
  logic [CLOSE_DEPTH-1:0] close_expired_q;
  logic [CLOSE_IDX_W-1:0] close_rd_q;
  logic [CLOSE_LEVEL_W-1:0] close_level_q;
  logic close_any;
  close_t close_head;
  logic close_pop;
  logic [CLOSE_IDX_W-1:0] close_wr;
  logic [SLOT_W-1:0] arrival_age;
  logic [SLOT_W-1:0] head_age;
  logic head_expired;

  logic held_q;
  logic [GIDX_W:0] written_q;
  logic abandon_q;
  logic [GIDX_W:0] passed_q;
  logic [GIDX_W:0] passed_next;
  logic [GIDX_W:0] due_q;
  logic [GIDX_W:0] due_next;
  logic head_drop;
  logic head_held;
  logic acq_req;
  logic [SLOT_W-1:0] acq_slot;
  logic [EPOCH_W-1:0] acq_epoch;
  logic bank_rel;
  logic meta_write;
  logic close_abandoned;
  logic front_idle;

  assign close_any = close_level_q != '0;
  assign close_head = close_fifo_q[close_rd_q];
  assign close_wr = close_rd_q + CLOSE_IDX_W'(close_level_q);

  // Age each close against the slot context. One boundary moves the slot number by at most 127,
  // so the modulo age tells an expired slot only if it is taken at every boundary and the flag
  // is kept. dn_hin closes an open slot at the latest in the boundary cycle that expires it
  // (intake_expired) and registers the close, so at most one more boundary, in the arrival
  // cycle, can pass before the close is seen here, and the age on arrival is still 2 to 255.
  assign arrival_age = cfg_bus.cur.slot - close_bus.slot;
  assign head_age = cfg_bus.cur.slot - close_head.slot;
  assign head_expired = close_any && (close_expired_q[close_rd_q]
      || (cfg_bus.boundary && (head_age > SLOT_W'(1))));

  // An expired close that holds no bank is abandoned without an acquire. One that holds a bank
  // loses it in the same boundary cycle and pops with abandon_q a cycle later.
  assign close_abandoned = close_any && (abandon_q || (head_expired && !held_q));
  assign pipe_empty = busy_q == '0;
  assign front_idle = !load_busy && pipe_empty;

  // Acquire for the oldest announced close, or else for the ring head. With the queue empty the
  // close of the ring head slot has not been queued yet, so by the same bound at most one
  // boundary has passed since the one that expires it, and the modulo test of dn_wbank refuses
  // the acquire of an expired ring head slot.
  always_comb begin
    acq_req   = 1'b0;
    acq_slot  = iring_bus.hdr.slot;
    acq_epoch = iring_bus.hdr.epoch;
    if (close_any) begin
      acq_slot  = close_head.slot;
      acq_epoch = close_head.epoch;
    end
    if (rst_n && !held_q) begin
      if (close_any) begin
        acq_req = !close_abandoned && !head_expired;
      end else if (front_idle && iring_bus.avail && (gap_q == '0)) begin
        acq_req = !abandon_q && (due_q == '0);
      end
    end
  end

  // Release as READY once every accepted granule of the closed slot is written
  assign bank_rel = rst_n && held_q && close_any && (written_q >= close_head.count) &&
      !wbank_wr_bus.lost;
  assign close_pop = bank_rel || close_abandoned;

  // Tell whose granule is at the ring head by order, not by slot number, which can come round
  // while the granules of a lost slot are still due. The due granules of abandoned slots whose
  // close has popped come first, then those of the oldest open slot up to its close count. That
  // slot is the held or the abandoned one, and its close is the queue head once it arrives.
  // A lost slot drops the ring head only while its close count is not reached. Every granule
  // of the slot may have started before the loss, and the head is then the first granule of the
  // next slot, which is not due. Until the close arrives its count is not known, so the head
  // waits.
  assign head_drop = (abandon_q && close_any && (passed_q < close_head.count)) || (due_q != '0);
  assign head_held = held_q && (due_q == '0) && (!close_any || (passed_q < close_head.count));

  // Count the granules of the oldest slot, and move what is left of an abandoned one to the due
  // count when its close pops
  assign passed_next = passed_q + (GIDX_W + 1)'(gran_start || (gran_drop && (due_q == '0)));
  always_comb begin
    due_next = due_q - (GIDX_W + 1)'(gran_drop && (due_q != '0));
    if (close_abandoned) begin
      due_next = due_next + close_head.count - passed_next;
    end
  end

  assign wbank_wr_bus.acq_req = acq_req;
  assign wbank_wr_bus.acq_slot = acq_slot;
  assign wbank_wr_bus.acq_epoch = acq_epoch;
  assign wbank_wr_bus.rel = bank_rel;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      close_rd_q <= '0;
      close_level_q <= '0;
      held_q <= 1'b0;
      written_q <= '0;
      abandon_q <= 1'b0;
      passed_q <= '0;
      due_q <= '0;
    end else begin
      // Close queue
      if (close_bus.valid) begin
        close_fifo_q[close_wr] <= '{
            slot: close_bus.slot,
            epoch: close_bus.epoch,
            count: close_bus.count
        };
      end

      // Expiry of each queued close, tested at every boundary and on arrival
      for (int i = 0; i < CLOSE_DEPTH; i++) begin
        if (close_bus.valid && (close_wr == CLOSE_IDX_W'(i))) begin
          close_expired_q[i] <= arrival_age > SLOT_W'(1);
        end else if (cfg_bus.boundary
                     && ((cfg_bus.cur.slot - close_fifo_q[i].slot) > SLOT_W'(1))) begin
          close_expired_q[i] <= 1'b1;
        end
      end
      if (close_pop) begin
        close_rd_q <= close_rd_q + CLOSE_IDX_W'(1);
      end
      close_level_q <= close_level_q + CLOSE_LEVEL_W'(close_bus.valid) -
          CLOSE_LEVEL_W'(close_pop);

      // Granules of the oldest slot and of abandoned slots still due
      passed_q <= close_pop ? '0 : passed_next;
      due_q <= due_next;

      // Held bank, and the oldest slot abandoned until its close pops
      if (close_abandoned) begin
        abandon_q <= 1'b0;
      end
      if (wbank_wr_bus.lost) begin
        held_q <= 1'b0;
        abandon_q <= 1'b1;
      end else if (wbank_wr_bus.acq_gnt) begin
        held_q <= 1'b1;
        written_q <= '0;
      end else if (bank_rel) begin
        held_q <= 1'b0;
      end else if (meta_write) begin
        written_q <= written_q + (GIDX_W + 1)'(1);
      end
    end
  end

  // Ring reads

  // Only the slot, epoch, gidx, layers, hexp and covariance flag fields of the ring header are
  // used here
  /* verilator lint_off UNUSEDSIGNAL */
  dn_gran_hdr_t ring_hdr;
  /* verilator lint_on UNUSEDSIGNAL */

  assign ring_hdr = iring_bus.hdr;

  // No transfer is offered or taken while in reset. A granule is loaded while pass one runs
  // the previous one, and a dropped granule waits until every earlier one has left the H store.
  // A load may start in the cycle pass one copies the previous inverse, because the copy still
  // sees the old registers.
  assign gran_ready = rst_n && !load_busy && (!next_valid_q || p1_taken) && iring_bus.avail &&
      (gap_q == '0);
  assign gran_drop = gran_ready && head_drop && p1_idle && head_full;
  assign gran_start = gran_ready && head_held && !wbank_wr_bus.lost && !bank_rel &&
      !busy_q[load_entry_q];

  dn_filt_load #(
      .NLAYER(NLAYER)
  ) u_load (
      .clk(clk),
      .rst_n(rst_n),
      .start(gran_start),
      .start_layers(ring_hdr.layers),
      .busy(load_busy),
      .done(load_done),
      .rd_en(load_rd_en),
      .rd_blk(iring_bus.rd_blk),
      .rd_data(iring_bus.rd_data),
      .rd_exp(iring_bus.rd_exp),
      .rel(load_rel),
      .mi(load_mi),
      .row_exp(load_row_exp)
  );

  assign iring_bus.rd_en = rst_n && load_rd_en;
  assign iring_bus.rel   = (rst_n && load_rel) || gran_drop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_entry_q <= '0;
      next_entry_q <= '0;
      next_valid_q <= 1'b0;
      gap_q <= '0;
      live_q <= '0;
    end else begin
      // Hold off two cycles after a ring release, so the next head is read after the ring moves
      if (iring_bus.rel) begin
        gap_q <= 2'd2;
      end else if (gap_q != '0) begin
        gap_q <= gap_q - 2'd1;
      end

      // Mark each granule for the bank it started under. A loss cancels every granule in
      // flight, which may still be draining when the next close takes its bank.
      if (wbank_wr_bus.lost) begin
        live_q <= '0;
      end else if (gran_start) begin
        live_q[load_entry_q] <= 1'b1;
      end

      if (gran_start) begin
        load_entry_q <= load_entry_q + ENTRY_W'(1);
        next_entry_q <= load_entry_q;
      end
      if (load_done) begin
        next_valid_q <= 1'b1;
      end else if (p1_taken) begin
        next_valid_q <= 1'b0;
      end
    end
  end

  // Capture the granule context
  always_ff @(posedge clk) begin
    if (gran_start) begin
      ctx_gidx_q[load_entry_q] <= ring_hdr.gidx;
      ctx_layers_q[load_entry_q] <= ring_hdr.layers;
      ctx_hexp_q[load_entry_q] <= ring_hdr.hexp;
      ctx_sigma_q[load_entry_q] <= iring_bus.info.sigma_m;
      ctx_aexp_q[load_entry_q] <= iring_bus.info.aexp;
      ctx_singular_q[load_entry_q] <= iring_bus.info.near_singular;
      ctx_irc_q[load_entry_q] <= ring_hdr.irc;
      ctx_cov_missing_q[load_entry_q] <= ring_hdr.irc && ring_hdr.cov_missing;
      ctx_cov_singular_q[load_entry_q] <= ring_hdr.irc && ring_hdr.cov_singular;
    end
    if (p1_taken) begin
      ctx_row_exp_q[next_entry_q] <= load_row_exp;
      for (int l = 0; l < NLAYER; l++) begin
        ctx_mi_diag_q[next_entry_q][l] <= load_mi[l][l][0];
      end
    end
  end

  // Pass one, H reads and G rows before normalization

  logic row_rd_en;
  logic [ROW_ADDR_W-1:0] row_rd_addr;
  logic [HROW_ADDR_W-1:0] h_rd_addr;
  logic [HROW_W-1:0] h_rd_data;
  logic [ROW_W-1:0] gw_rd_data;

  // Start pass one in the cycle the last block is written, since the copy is taken a cycle later
  assign p1_start = rst_n && p1_idle && (next_valid_q || load_done) && head_full;

  dn_filt_pass1 #(
      .NLAYER(NLAYER),
      .GROUP (GROUP),
      .NGROUP(NGROUP),
      .ROWS  (ROWS),
      .TERMS (TERMS),
      .NENTRY(NENTRY),
      .GW_W  (GW_W),
      .EXP_W (EXP_W)
  ) u_pass1 (
      .clk(clk),
      .rst_n(rst_n),
      .start(p1_start),
      .start_entry(next_entry_q),
      .start_layers(ctx_layers_q[next_entry_q]),
      .start_hexp(ctx_irc_q[next_entry_q] ? '0 : ctx_hexp_q[next_entry_q]),
      .start_mi(load_mi),
      .idle(p1_idle),
      .mi_taken(p1_taken),
      .hstore_rd_en(p1_hstore_rd_en),
      .hstore_beat(p1_hstore_beat),
      .hstore_done(p1_hstore_done),
      .hstore_rd_data(hram_rd_data),
      .row_rd_en(row_rd_en),
      .row_rd_addr(row_rd_addr),
      .h_rd_addr(h_rd_addr),
      .h_rd_data(h_rd_data),
      .gw_rd_data(gw_rd_data),
      .shift_valid(p1_shift_valid),
      .shift_entry(p1_shift_entry),
      .shift(p1_shift)
  );

  always_ff @(posedge clk) begin
    if (p1_shift_valid) begin
      ctx_shift_q[p1_shift_entry] <= p1_shift;
    end
  end

  // Pass two, normalized rows and the gain sums

  logic p2_take;
  logic [ENTRY_W-1:0] p2_take_entry;
  logic gm_rd_en;
  logic [ROW_ADDR_W-1:0] gm_rd_addr;
  logic [GMROW_W-1:0] gm_rd_data;
  logic p2_sum_valid;
  logic [ENTRY_W-1:0] p2_sum_entry;
  logic [NLAYER-1:0][BW_W-1:0] p2_sum_bw;
  logic [NLAYER-1:0][MANT_W-1:0] p2_sum_gmax;

  dn_filt_pass2 #(
      .NLAYER(NLAYER),
      .GROUP (GROUP),
      .NGROUP(NGROUP),
      .ROWS  (ROWS),
      .NENTRY(NENTRY),
      .GW_W  (GW_W),
      .BW_W  (BW_W),
      .EXP_W (EXP_W)
  ) u_pass2 (
      .clk(clk),
      .rst_n(rst_n),
      .ready(shift_ready_q),
      .row_shift(ctx_shift_q),
      .take(p2_take),
      .take_entry(p2_take_entry),
      .row_rd_en(row_rd_en),
      .row_rd_addr(row_rd_addr),
      .h_rd_addr(h_rd_addr),
      .h_rd_data(h_rd_data),
      .gw_rd_data(gw_rd_data),
      .gm_rd_en(gm_rd_en),
      .gm_rd_addr(gm_rd_addr),
      .gm_rd_data(gm_rd_data),
      .sum_valid(p2_sum_valid),
      .sum_entry(p2_sum_entry),
      .sum_bw(p2_sum_bw),
      .sum_gmax(p2_sum_gmax)
  );

  // IRC gain numerators, from the complement once the inverse diagonal is in

  logic comp_start_q;
  logic [ENTRY_W-1:0] comp_entry_q;
  // Read only by the bound checker, which requires the unit to be free at every start
  /* verilator lint_off UNUSEDSIGNAL */
  logic comp_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ENTRY_W-1:0] comp_rd_entry;
  logic [LAYER_W-1:0] comp_rd_layer;
  logic comp_valid;
  logic comp_last;
  logic [ENTRY_W-1:0] comp_entry;
  logic [LAYER_W-1:0] comp_layer;
  logic [BW_W-1:0] comp_bi;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      comp_start_q <= 1'b0;
    end else begin
      comp_start_q <= p1_taken && ctx_irc_q[next_entry_q];
    end
    comp_entry_q <= next_entry_q;
  end

  dn_filt_comp #(
      .EXP_W(EXP_W),
      .TAG_W(ENTRY_W),
      .BI_OUT_W(BW_W)
  ) u_comp (
      .clk(clk),
      .rst_n(rst_n),
      .start(comp_start_q),
      .start_tag(comp_entry_q),
      .start_layers(ctx_layers_q[comp_entry_q]),
      .busy(comp_busy),
      .rd_tag(comp_rd_entry),
      .rd_layer(comp_rd_layer),
      .rd_sigma(ctx_sigma_q[comp_rd_entry]),
      .rd_mi_diag(ctx_mi_diag_q[comp_rd_entry][comp_rd_layer]),
      .rd_row_exp(ctx_row_exp_q[comp_rd_entry][comp_rd_layer]),
      .out_valid(comp_valid),
      .out_last(comp_last),
      .out_tag(comp_entry),
      .out_layer(comp_layer),
      .out_bi(comp_bi)
  );

  // An IRC entry keeps Bi in place of the gain sum of pass two
  always_ff @(posedge clk) begin
    if (p2_sum_valid) begin
      if (!ctx_irc_q[p2_sum_entry]) begin
        ctx_bw_q[p2_sum_entry] <= p2_sum_bw;
      end
      ctx_gmax_q[p2_sum_entry] <= p2_sum_gmax;
    end
    if (comp_valid) begin
      ctx_bw_q[comp_entry][comp_layer] <= comp_bi;
    end
  end

  // Gain, SINR and weight scale, one layer per cycle, or one every FILT_GAIN_GAP cycles in a
  // narrow build where one serial reciprocal serves both

  localparam int GAIN_GAP = NARROW ? FILT_GAIN_GAP : 1;
  localparam int GAP_W = $clog2(FILT_GAIN_GAP + 1);

  logic active_gain_q;
  logic [GAP_W-1:0] gain_wait_q;
  logic [LAYER_W-1:0] gain_in_layer;
  logic [ENTRY_W-1:0] entry_gain_q;
  logic gain_take;
  logic gain_valid;
  logic [LAYER_W-1:0] gain_layer;
  logic [SINR_W-1:0] gain_sinr;
  logic [WEXP_W-1:0] gain_wexp;
  logic [RECIP_W-1:0] gain_rb;
  logic [EXP_W-1:0] gain_wshift;
  logic gain_flag;
  logic [ENTRY_W-1:0] gain_entry;
  logic [LAYER_W-1:0] gain_out_count_q;
  logic gain_in_valid_q;
  logic [LAYER_W-1:0] gain_in_layer_q;
  logic gain_in_active_q;
  logic [ENTRY_W-1:0] gain_in_entry_q;
  logic [BW_W-1:0] gain_in_bw_q;
  logic [MANT_W-1:0] gain_in_mi_diag_q;
  logic [MANT_W-1:0] gain_in_sigma_q;
  logic signed [EXP_W-1:0] gain_in_shift_q;
  logic signed [EXP_W-1:0] gain_in_row_exp_q;
  logic signed [EXP_W-1:0] gain_in_aexp_q;
  logic [MANT_W-1:0] gain_in_gmax_q;
  logic [HEXP_W-1:0] gain_in_hexp_q;
  logic gain_in_irc_q;
  logic signed [EXP_W-1:0] gain_exp;

  // An IRC entry also waits for its gain numerators, which come well ahead of pass two
  assign gain_take = rst_n && !active_gain_q && (gain_wait_q == '0) && sum_ready_q[entry_gain_q] &&
      (!ctx_irc_q[entry_gain_q] || bi_ready_q[entry_gain_q]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_gain_q <= 1'b0;
      gain_wait_q <= '0;
      gain_in_layer <= '0;
      entry_gain_q <= '0;
      gain_out_count_q <= '0;
    end else begin
      if (gain_wait_q != '0) begin
        gain_wait_q <= gain_wait_q - GAP_W'(1);
      end
      if (gain_take) begin
        active_gain_q <= 1'b1;
        gain_in_layer <= '0;
      end else if (active_gain_q && (gain_wait_q == '0)) begin
        gain_wait_q   <= GAP_W'(GAIN_GAP - 1);
        gain_in_layer <= gain_in_layer + LAYER_W'(1);
        if (gain_in_layer == LAYER_W'(NLAYER - 1)) begin
          active_gain_q <= 1'b0;
          entry_gain_q  <= entry_gain_q + ENTRY_W'(1);
        end
      end
      if (gain_valid) begin
        gain_out_count_q <= (gain_out_count_q == LAYER_W'(NLAYER - 1)) ? '0 :
            gain_out_count_q + LAYER_W'(1);
      end
    end
  end

  // Register the operands of the selected entry and layer ahead of the gain multipliers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gain_in_valid_q <= 1'b0;
    end else begin
      gain_in_valid_q <= active_gain_q && (gain_wait_q == '0);
    end
    gain_in_layer_q <= gain_in_layer;
    gain_in_active_q <= gain_in_layer < ctx_layers_q[entry_gain_q];
    gain_in_entry_q <= entry_gain_q;
    gain_in_bw_q <= ctx_bw_q[entry_gain_q][gain_in_layer];
    gain_in_mi_diag_q <= ctx_mi_diag_q[entry_gain_q][gain_in_layer];
    gain_in_sigma_q <= ctx_sigma_q[entry_gain_q];
    gain_in_shift_q <= ctx_shift_q[entry_gain_q][gain_in_layer];
    gain_in_row_exp_q <= EXP_W'($signed(ctx_row_exp_q[entry_gain_q][gain_in_layer]));
    gain_in_aexp_q <= EXP_W'($signed(ctx_aexp_q[entry_gain_q]));
    gain_in_gmax_q <= ctx_gmax_q[entry_gain_q][gain_in_layer];
    gain_in_hexp_q <= ctx_hexp_q[entry_gain_q];
    gain_in_irc_q <= ctx_irc_q[entry_gain_q];
  end

  // Scale Bw by 2^(sg + Er - aexp), or Bi / 2^8 by 2^-39
  assign gain_exp = gain_in_shift_q + gain_in_row_exp_q - gain_in_aexp_q;

  dn_filt_gain #(
      .BW_W  (BW_W),
      .EXP_W (EXP_W),
      .TAG_W (ENTRY_W),
      .SHARED(NARROW)
  ) u_gain (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(gain_in_valid_q),
      .in_layer(gain_in_layer_q),
      .in_active(gain_in_active_q),
      .in_bw(gain_in_bw_q),
      .in_mi_diag(gain_in_mi_diag_q),
      .in_sigma(gain_in_sigma_q),
      .in_gain_exp(gain_exp),
      .in_bw_exp(gain_in_irc_q ? -EXP_W'(47 - BI_DROP) : gain_exp),
      .in_inv_exp(gain_in_row_exp_q),
      .in_mx_gm(gain_in_gmax_q),
      .in_hexp(gain_in_hexp_q),
      .in_tag(gain_in_entry_q),
      .out_valid(gain_valid),
      .out_layer(gain_layer),
      .out_sinr(gain_sinr),
      .out_wexp(gain_wexp),
      .out_rb(gain_rb),
      .out_wshift(gain_wshift),
      .out_flag(gain_flag),
      .out_tag(gain_entry)
  );

  always_ff @(posedge clk) begin
    if (gain_valid) begin
      ctx_sinr_q[gain_entry][gain_layer] <= gain_sinr;
      ctx_wexp_q[gain_entry][gain_layer] <= gain_wexp;
      ctx_rb_q[gain_entry][gain_layer] <= gain_rb;
      ctx_wshift_q[gain_entry][gain_layer] <= gain_wshift;
      ctx_gain_flag_q[gain_entry] <= ((gain_out_count_q == '0) ? 1'b0 :
          ctx_gain_flag_q[gain_entry]) | gain_flag;
    end
  end

  // Pass three, unbiased weights into bank words

  logic p3_take;
  logic [ENTRY_W-1:0] p3_take_entry;
  logic word_valid;
  logic [ENTRY_W-1:0] word_entry;
  logic [WORD_IDX_W-1:0] word_idx;
  logic [NLAYER-1:0][EQ_ANT_PER_CYCLE-1:0][2*WGT_W-1:0] word;
  logic meta_valid;
  logic [ENTRY_W-1:0] meta_entry;

  dn_filt_pass3 #(
      .NLAYER(NLAYER),
      .GROUP(GROUP),
      .NGROUP(NGROUP),
      .ROWS(ROWS),
      .NENTRY(NENTRY),
      .EQ_ANT_PER_CYCLE(EQ_ANT_PER_CYCLE),
      .NANT(NANT),
      .EXP_W(EXP_W)
  ) u_pass3 (
      .clk(clk),
      .rst_n(rst_n),
      .ready(gain_ready_q),
      .gain_recip(ctx_rb_q),
      .weight_shift(ctx_wshift_q),
      .take(p3_take),
      .take_entry(p3_take_entry),
      .gm_rd_en(gm_rd_en),
      .gm_rd_addr(gm_rd_addr),
      .gm_rd_data(gm_rd_data),
      .word_valid(word_valid),
      .word_entry(word_entry),
      .word_idx(word_idx),
      .word(word),
      .meta_valid(meta_valid),
      .meta_entry(meta_entry)
  );

  // Entry state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= '0;
      shift_ready_q <= '0;
      sum_ready_q <= '0;
      gain_ready_q <= '0;
      bi_ready_q <= '0;
    end else begin
      if (gran_start) begin
        busy_q[load_entry_q] <= 1'b1;
        bi_ready_q[load_entry_q] <= 1'b0;
      end
      if (comp_valid && comp_last) begin
        bi_ready_q[comp_entry] <= 1'b1;
      end
      if (meta_valid) begin
        busy_q[meta_entry] <= 1'b0;
      end
      if (p1_shift_valid) begin
        shift_ready_q[p1_shift_entry] <= 1'b1;
      end
      if (p2_take) begin
        shift_ready_q[p2_take_entry] <= 1'b0;
      end
      if (p2_sum_valid) begin
        sum_ready_q[p2_sum_entry] <= 1'b1;
      end
      if (gain_take) begin
        sum_ready_q[entry_gain_q] <= 1'b0;
      end
      if (gain_valid && (gain_out_count_q == LAYER_W'(NLAYER - 1))) begin
        gain_ready_q[gain_entry] <= 1'b1;
      end
      if (p3_take) begin
        gain_ready_q[p3_take_entry] <= 1'b0;
      end
    end
  end

  // Bank writes and granule end

  logic [FLAG_W-1:0] meta_flags;

  assign meta_write = rst_n && meta_valid && live_q[meta_entry];

  // A granule with no covariance carries COV_MISSING alone, and a singular covariance flags
  // every granule of its group
  always_comb begin
    meta_flags = '0;
    if (ctx_cov_missing_q[meta_entry]) begin
      meta_flags[FLAG_COV_MISSING] = 1'b1;
    end else begin
      meta_flags[FLAG_NEAR_SINGULAR] = ctx_singular_q[meta_entry] ||
          ctx_gain_flag_q[meta_entry] || ctx_cov_singular_q[meta_entry];
    end
  end

  assign wbank_wr_bus.wr_en = rst_n && word_valid && live_q[word_entry];
  assign wbank_wr_bus.wr_gidx = ctx_gidx_q[word_entry];
  assign wbank_wr_bus.wr_word = word_idx;
  assign wbank_wr_bus.wr_wgt = word;
  assign wbank_wr_bus.meta_en = meta_write;
  assign wbank_wr_bus.meta_gidx = ctx_gidx_q[meta_entry];
  assign wbank_wr_bus.meta_wexp = ctx_wexp_q[meta_entry];
  assign wbank_wr_bus.meta_sinr = ctx_cov_missing_q[meta_entry] ? '0 : ctx_sinr_q[meta_entry];
  assign wbank_wr_bus.meta_flags = meta_flags;

  assign stat_bus.ev_gran_singular = meta_write && meta_flags[FLAG_NEAR_SINGULAR];

endmodule
