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
    dn_iring_if.filt iring_bus,
    dn_hstore_if.filt hstore_bus,
    dn_close_if.user close_bus,
    dn_wbank_wr_if.filt wbank_wr_bus,
    dn_stat_if.filt stat_bus
);

  // Antennas per pass cycle, limited by the MACs, one H store beat and one bank word
  localparam int GROUP_MACS = FILT_MACS / (NLAYER * NLAYER);
  localparam int GROUP_BEAT = BEAT_LANES / NLAYER;
  localparam int GROUP_MIN = (GROUP_MACS < GROUP_BEAT) ? GROUP_MACS : GROUP_BEAT;
  localparam int GROUP = (GROUP_MIN < EQ_ANT_PER_CYCLE) ? GROUP_MIN : EQ_ANT_PER_CYCLE;
  localparam int NGROUP = NANT / GROUP;
  localparam int GROUP_IDX_W = (NGROUP > 1) ? $clog2(NGROUP) : 1;
  localparam int GROUPS_PER_BEAT = BEAT_LANES / (GROUP * NLAYER);
  localparam int GROUPS_PER_WORD = EQ_ANT_PER_CYCLE / GROUP;
  localparam int WORDS = NANT / EQ_ANT_PER_CYCLE;
  localparam int WORD_IDX_W = (WORDS > 1) ? $clog2(WORDS) : 1;

  // H store geometry
  localparam int HSTORE_DEPTH = 96;
  localparam int HSLOT_W = $clog2(HSTORE_DEPTH);
  localparam int BEATS = (NANT * NLAYER) / BEAT_LANES;
  localparam int BEAT_IDX_W = (BEATS > 1) ? $clog2(BEATS) : 1;
  localparam int HRAM_DEPTH = HSTORE_DEPTH * BEATS;
  localparam int HRAM_ADDR_W = $clog2(HRAM_DEPTH);

  // Datapath widths
  localparam int GW_W = MANT_W + SMP_W + $clog2(2 * NLAYER);
  localparam int BW_W = MANT_W + SMP_W + $clog2(2 * NANT) + 1;
  localparam int WP_W = MANT_W + RECIP_W;
  localparam int EXP_W = 14;
  localparam int ROW_W = GROUP * NLAYER * 2 * GW_W;

  localparam int RE = 0;
  localparam int IM = 1;

  // Elaboration limits of this datapath
  if ((NLAYER != 2) && (NLAYER != 4) && (NLAYER != 8)) begin : g_bad_nlayer
    $error("dn_filt supports NLAYER 2, 4 and 8");
  end
  if (GROUP_MACS < 1) begin : g_bad_macs
    $error("dn_filt needs FILT_MACS of at least NLAYER squared");
  end
  if ((NANT % EQ_ANT_PER_CYCLE) != 0 || (NANT % GROUP) != 0) begin : g_bad_group
    $error("dn_filt needs EQ_ANT_PER_CYCLE and its antenna group to divide NANT");
  end

  // Granules in flight, each owning one entry of the row buffers and the context registers
  localparam int NENTRY = 4;
  localparam int ENTRY_W = 2;
  localparam int ROW_DEPTH = NENTRY * NGROUP;
  localparam int ROW_ADDR_W = $clog2(ROW_DEPTH);
  localparam int HROW_W = GROUP * NLAYER * 2 * SMP_W;
  localparam int GMROW_W = GROUP * NLAYER * 2 * MANT_W;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_LOAD,
    ST_ISSUE
  } state_e;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [EPOCH_W-1:0] epoch;
    logic [GIDX_W:0] count;
  } close_t;

  // One antenna group moving down a pass pipeline
  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic [ENTRY_W-1:0] entry;
    logic [GROUP_IDX_W-1:0] group;
  } tag_t;

  typedef logic [GROUP-1:0][NLAYER-1:0][1:0][SMP_W-1:0] hgroup_t;
  typedef logic [GROUP-1:0][NLAYER-1:0][1:0][GW_W-1:0] rowgroup_t;
  typedef logic [GROUP-1:0][NLAYER-1:0][1:0][MANT_W-1:0] gmgroup_t;

  // Tag of the antenna group a pass issues
  function automatic tag_t issue_tag(input logic valid, input logic [ENTRY_W-1:0] entry,
                                     input logic [GROUP_IDX_W-1:0] group);
    tag_t tag;
    tag.valid = valid;
    tag.first = group == '0;
    tag.last  = group == GROUP_IDX_W'(NGROUP - 1);
    tag.entry = entry;
    tag.group = group;
    return tag;
  endfunction

  function automatic logic [ROW_ADDR_W-1:0] row_addr(input logic [ENTRY_W-1:0] entry,
                                                     input logic [GROUP_IDX_W-1:0] group);
    return ROW_ADDR_W'(entry) * ROW_ADDR_W'(NGROUP) + ROW_ADDR_W'(group);
  endfunction

  function automatic logic [6:0] bitlen(input logic [63:0] value);
    logic [6:0] length;
    length = '0;
    for (int i = 0; i < 64; i++) begin
      if (value[i]) begin
        length = 7'(i + 1);
      end
    end
    return length;
  endfunction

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
  logic [NENTRY-1:0][BEXP_W-1:0] ctx_inv_exp_q;
  logic [NENTRY-1:0][NLAYER-1:0][MANT_W-1:0] ctx_mi_diag_q;
  logic [NENTRY-1:0][NLAYER-1:0][EXP_W-1:0] ctx_shift_q;
  logic [NENTRY-1:0][NLAYER-1:0][BW_W-1:0] ctx_bw_q;
  logic [NENTRY-1:0][NLAYER-1:0][MANT_W-1:0] ctx_gmax_q;
  logic [NENTRY-1:0][NLAYER-1:0][SINR_W-1:0] ctx_sinr_q;
  logic [NENTRY-1:0][NLAYER-1:0][WEXP_W-1:0] ctx_wexp_q;
  logic [NENTRY-1:0][NLAYER-1:0][RECIP_W-1:0] ctx_rb_q;
  logic [NENTRY-1:0][NLAYER-1:0][EXP_W-1:0] ctx_wshift_q;
  logic [NENTRY-1:0] ctx_gain_flag_q;

  // Pass one front end
  state_e state_q;
  logic [GROUP_IDX_W-1:0] count1_q;
  logic [ENTRY_W-1:0] entry1_q;
  logic [1:0] gap_q;
  logic [LAYER_W-1:0] layers1_q;
  logic [HEXP_W-1:0] hexp1_q;
  logic [NLAYER-1:0][NLAYER-1:0][1:0][MANT_W-1:0] mi_q;
  logic write_ok_q;
  logic gran_ready;
  logic gran_start;
  logic gran_drop;
  tag_t issue1;

  // H store

  logic [HSLOT_W-1:0] hslot_q;
  logic [HSLOT_W:0] hfilled_q;
  logic hstore_rel;
  logic [HRAM_ADDR_W-1:0] hram_wr_addr;
  logic [HRAM_ADDR_W-1:0] hram_rd_addr;
  logic [AXIS_IN_W-1:0] hram_rd_data;
  logic hram_last_beat;

  assign hram_wr_addr = HRAM_ADDR_W'(hstore_bus.wr_slot) * HRAM_ADDR_W'(BEATS) +
      HRAM_ADDR_W'(hstore_bus.wr_beat);
  assign hram_last_beat = hstore_bus.wr_en && (hstore_bus.wr_beat == BEAT_IDX_W'(BEATS - 1));

  dn_ram_1r1w #(
      .WIDTH(AXIS_IN_W),
      .DEPTH(HRAM_DEPTH)
  ) u_hstore (
      .clk(clk),
      .wr_en(hstore_bus.wr_en),
      .wr_addr(hram_wr_addr),
      .wr_data(hstore_bus.wr_data),
      .rd_en(issue1.valid),
      .rd_addr(hram_rd_addr),
      .rd_data(hram_rd_data)
  );

  // Count complete granules and walk the ring in write order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hslot_q   <= '0;
      hfilled_q <= '0;
    end else begin
      hfilled_q <= hfilled_q + (HSLOT_W + 1)'(hram_last_beat) - (HSLOT_W + 1)'(hstore_rel);
      if (hstore_rel) begin
        hslot_q <= (hslot_q == HSLOT_W'(HSTORE_DEPTH - 1)) ? '0 : hslot_q + HSLOT_W'(1);
      end
    end
  end

  assign hstore_bus.rel = hstore_rel;

  // Bank handshake

  close_t [3:0] close_fifo_q;
  logic [1:0] close_rd_q;
  logic [2:0] close_level_q;
  logic close_any;
  close_t close_head;
  logic close_pop;

  logic held_q;
  logic [SLOT_W-1:0] held_slot_q;
  logic [GIDX_W:0] written_q;
  logic abandon_q;
  logic [SLOT_W-1:0] abandon_slot_q;
  logic acq_req;
  logic [SLOT_W-1:0] acq_slot;
  logic [EPOCH_W-1:0] acq_epoch;
  logic bank_rel;
  logic meta_write;
  logic close_abandoned;
  logic front_idle;

  assign close_any = close_level_q != '0;
  assign close_head = close_fifo_q[close_rd_q];
  assign close_abandoned = close_any && abandon_q && (close_head.slot == abandon_slot_q);
  assign pipe_empty = busy_q == '0;
  assign front_idle = (state_q == ST_IDLE) && pipe_empty;

  // Acquire for the oldest announced close, or else for the ring head
  always_comb begin
    acq_req   = 1'b0;
    acq_slot  = iring_bus.hdr.slot;
    acq_epoch = iring_bus.hdr.epoch;
    if (close_any) begin
      acq_slot  = close_head.slot;
      acq_epoch = close_head.epoch;
    end
    if (rst_n && !held_q && front_idle) begin
      if (close_any) begin
        acq_req = !close_abandoned;
      end else if (iring_bus.avail && (gap_q == '0)) begin
        acq_req = !(abandon_q && (iring_bus.hdr.slot == abandon_slot_q));
      end
    end
  end

  // Release as READY once every accepted granule of the closed slot is written
  assign bank_rel = rst_n && held_q && close_any && (close_head.slot == held_slot_q) &&
      (written_q >= close_head.count) && front_idle && !wbank_wr_bus.lost;
  assign close_pop = bank_rel || close_abandoned;

  assign wbank_wr_bus.acq_req = acq_req;
  assign wbank_wr_bus.acq_slot = acq_slot;
  assign wbank_wr_bus.acq_epoch = acq_epoch;
  assign wbank_wr_bus.rel = bank_rel;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      close_rd_q <= '0;
      close_level_q <= '0;
      held_q <= 1'b0;
      held_slot_q <= '0;
      written_q <= '0;
      abandon_q <= 1'b0;
      abandon_slot_q <= '0;
    end else begin
      // Close queue
      if (close_bus.valid) begin
        close_fifo_q[close_rd_q+2'(close_level_q)] <= '{
            slot: close_bus.slot,
            epoch: close_bus.epoch,
            count: close_bus.count
        };
      end
      if (close_pop) begin
        close_rd_q <= close_rd_q + 2'd1;
      end
      close_level_q <= close_level_q + 3'(close_bus.valid) - 3'(close_pop);

      // Held bank, and the slot being abandoned until the ring moves past it
      if (gran_ready && abandon_q && (iring_bus.hdr.slot != abandon_slot_q)) begin
        abandon_q <= 1'b0;
      end
      if (wbank_wr_bus.lost) begin
        held_q <= 1'b0;
        abandon_q <= 1'b1;
        abandon_slot_q <= held_q ? held_slot_q : acq_slot;
      end else if (wbank_wr_bus.acq_gnt) begin
        held_q <= 1'b1;
        held_slot_q <= acq_slot;
        written_q <= '0;
      end else if (bank_rel) begin
        held_q <= 1'b0;
      end else if (meta_write) begin
        written_q <= written_q + (GIDX_W + 1)'(1);
      end
    end
  end

  // Granule start

  // Only the slot, epoch, gidx, layers and hexp fields of the ring header are used here
  /* verilator lint_off UNUSEDSIGNAL */
  dn_gran_hdr_t ring_hdr;
  /* verilator lint_on UNUSEDSIGNAL */

  assign ring_hdr = iring_bus.hdr;

  // No transfer is offered or taken while in reset
  assign gran_ready = rst_n && (state_q == ST_IDLE) && iring_bus.avail && (hfilled_q != '0) &&
      (gap_q == '0);
  assign gran_drop = gran_ready && abandon_q && (iring_bus.hdr.slot == abandon_slot_q);
  assign gran_start = gran_ready && held_q && (iring_bus.hdr.slot == held_slot_q) &&
      !wbank_wr_bus.lost && !bank_rel && !busy_q[entry1_q];

  assign iring_bus.rd_en = gran_start;
  assign iring_bus.rd_blk = '0;
  assign iring_bus.rel = (rst_n && (state_q == ST_LOAD)) || gran_drop;

  assign issue1 = issue_tag(state_q == ST_ISSUE, entry1_q, count1_q);

  // Sequence pass one, one granule after another
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      count1_q <= '0;
      entry1_q <= '0;
      gap_q <= '0;
      write_ok_q <= 1'b0;
    end else begin
      // Hold off two cycles after a ring release, so the next head is read after the ring moves
      if (iring_bus.rel) begin
        gap_q <= 2'd2;
      end else if (gap_q != '0) begin
        gap_q <= gap_q - 2'd1;
      end

      // Every granule in flight belongs to the held bank, so a loss cancels all their writes
      if (wbank_wr_bus.lost) begin
        write_ok_q <= 1'b0;
      end else if (gran_start) begin
        write_ok_q <= 1'b1;
      end

      unique case (state_q)
        ST_IDLE: begin
          if (gran_start) begin
            state_q <= ST_LOAD;
          end
        end
        ST_LOAD: begin
          state_q  <= ST_ISSUE;
          count1_q <= '0;
        end
        ST_ISSUE: begin
          count1_q <= count1_q + GROUP_IDX_W'(1);
          if (issue1.last) begin
            state_q  <= ST_IDLE;
            entry1_q <= entry1_q + ENTRY_W'(1);
          end
        end
        default: state_q <= ST_IDLE;
      endcase
    end
  end

  // Capture the granule context and the inverse. The row array reads mi_q two cycles after
  // each issue, and the next LOAD comes at least two cycles after the last issue, so one copy
  // of the inverse is enough.
  always_ff @(posedge clk) begin
    if (gran_start) begin
      layers1_q <= ring_hdr.layers;
      hexp1_q <= ring_hdr.hexp;
      ctx_gidx_q[entry1_q] <= ring_hdr.gidx;
      ctx_layers_q[entry1_q] <= ring_hdr.layers;
      ctx_hexp_q[entry1_q] <= ring_hdr.hexp;
      ctx_sigma_q[entry1_q] <= iring_bus.info.sigma_m;
      ctx_aexp_q[entry1_q] <= iring_bus.info.aexp;
      ctx_singular_q[entry1_q] <= iring_bus.info.near_singular;
    end
    if (state_q == ST_LOAD) begin
      // The lower entry of the diagonal block is taken as the conjugate of the upper one
      /* verilator lint_off UNUSEDSIGNAL */
      logic [3:0][1:0][MANT_W-1:0] block;
      /* verilator lint_on UNUSEDSIGNAL */
      logic [NLAYER-1:0][NLAYER-1:0][1:0][MANT_W-1:0] mi;
      block = iring_bus.rd_data;
      mi = '0;
      mi[0][0] = block[0];
      mi[0][1] = block[1];
      mi[1][0][RE] = block[1][RE];
      mi[1][0][IM] = -block[1][IM];
      mi[1][1] = block[3];
      if (layers1_q < LAYER_W'(2)) begin
        mi[0][1] = '0;
        mi[1][0] = '0;
        mi[1][1] = '0;
      end
      mi_q <= mi;
      for (int l = 0; l < NLAYER; l++) begin
        ctx_mi_diag_q[entry1_q][l] <= mi[l][l][RE];
      end
      ctx_inv_exp_q[entry1_q] <= iring_bus.rd_exp;
    end
  end

  // Pass one, H reads and G rows before normalization

  tag_t tag1_q[7];
  hgroup_t hgroup_q;
  logic p1_valid;
  rowgroup_t p1_gw;
  logic [NLAYER-1:0][GW_W-1:0] abs_or_q;
  logic [NENTRY-1:0][NLAYER-1:0][GW_W-1:0] row_or_q;
  logic shift_calc_q;
  logic [ENTRY_W-1:0] shift_entry_q;

  assign hram_rd_addr = HRAM_ADDR_W'(hslot_q) * HRAM_ADDR_W'(BEATS) +
      HRAM_ADDR_W'(int'(count1_q) / GROUPS_PER_BEAT);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < 7; i++) begin
        tag1_q[i] <= '0;
      end
    end else begin
      tag1_q[0] <= issue1;
      for (int i = 1; i < 7; i++) begin
        tag1_q[i] <= tag1_q[i-1];
      end
    end
  end

  // Select the group, apply the block exponent, clear unused layers
  always_ff @(posedge clk) begin
    for (int a = 0; a < GROUP; a++) begin
      for (int l = 0; l < NLAYER; l++) begin
        int lane;
        logic [CPLX_W-1:0] entry;
        lane  = (int'(tag1_q[0].group) % GROUPS_PER_BEAT) * GROUP * NLAYER + a * NLAYER + l;
        entry = hram_rd_data[lane*CPLX_W+:CPLX_W];
        if (LAYER_W'(l) < layers1_q) begin
          hgroup_q[a][l][RE] <= entry[SMP_W-1:0] << hexp1_q;
          hgroup_q[a][l][IM] <= entry[CPLX_W-1:SMP_W] << hexp1_q;
        end else begin
          hgroup_q[a][l] <= '0;
        end
      end
    end
  end

  dn_filt_row #(
      .NLAYER(NLAYER),
      .GROUP (GROUP),
      .GW_W  (GW_W)
  ) u_row_mac (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(tag1_q[1].valid),
      .mi(mi_q),
      .h(hgroup_q),
      .out_valid(p1_valid),
      .gw(p1_gw)
  );

  // Keep the prepared H beside the rows for pass two, so the H store frees after pass one
  logic h2_rd_en;
  logic [ROW_ADDR_W-1:0] row2_rd_addr;
  logic [HROW_W-1:0] h2_rd_data;
  logic [ROW_W-1:0] gw_rd_data;

  dn_ram_1r1w #(
      .WIDTH(HROW_W),
      .DEPTH(ROW_DEPTH)
  ) u_hcopy (
      .clk(clk),
      .wr_en(tag1_q[1].valid),
      .wr_addr(row_addr(tag1_q[1].entry, tag1_q[1].group)),
      .wr_data(HROW_W'(hgroup_q)),
      .rd_en(h2_rd_en),
      .rd_addr(row2_rd_addr),
      .rd_data(h2_rd_data)
  );

  dn_ram_1r1w #(
      .WIDTH(ROW_W),
      .DEPTH(ROW_DEPTH)
  ) u_gw (
      .clk(clk),
      .wr_en(p1_valid),
      .wr_addr(row_addr(tag1_q[5].entry, tag1_q[5].group)),
      .wr_data(ROW_W'(p1_gw)),
      .rd_en(h2_rd_en),
      .rd_addr(row2_rd_addr),
      .rd_data(gw_rd_data)
  );

  // Merge the magnitudes of each row by OR. The result has the bit length of the row maximum,
  // which is all the row shift needs, without a comparator tree.
  always_ff @(posedge clk) begin
    for (int l = 0; l < NLAYER; l++) begin
      logic [GW_W-1:0] merged;
      merged = '0;
      for (int a = 0; a < GROUP; a++) begin
        for (int p = 0; p < 2; p++) begin
          logic signed [GW_W-1:0] value;
          value  = $signed(p1_gw[a][l][p]);
          merged = merged | (value[GW_W-1] ? GW_W'(-value) : GW_W'(value));
        end
      end
      abs_or_q[l] <= merged;
    end
    if (tag1_q[6].valid) begin
      row_or_q[tag1_q[6].entry] <= (tag1_q[6].first ? '0 : row_or_q[tag1_q[6].entry]) | abs_or_q;
    end
  end

  // Row shift sg = bitlen(max) - 23, zero for an empty row
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shift_calc_q <= 1'b0;
    end else begin
      shift_calc_q <= tag1_q[6].valid && tag1_q[6].last;
    end
    shift_entry_q <= tag1_q[6].entry;
    if (shift_calc_q) begin
      for (int l = 0; l < NLAYER; l++) begin
        if (row_or_q[shift_entry_q][l] == '0) begin
          ctx_shift_q[shift_entry_q][l] <= '0;
        end else begin
          ctx_shift_q[shift_entry_q][l] <= EXP_W'(bitlen(64'(row_or_q[shift_entry_q][l]))) -
              EXP_W'(MANT_W - 1);
        end
      end
    end
  end

  // Pass two, normalized rows and the gain sums

  logic active2_q;
  logic [GROUP_IDX_W-1:0] count2_q;
  logic [ENTRY_W-1:0] entry2_q;
  tag_t issue2;
  tag_t tag2_q[5];
  hgroup_t h2a_q;
  hgroup_t h2_q;
  gmgroup_t gm;
  logic [GROUP*NLAYER*2-1:0][GW_W-1:0] gm_in;
  logic [GROUP*NLAYER*2-1:0][EXP_W-1:0] gm_shift;
  logic [GROUP*NLAYER*2-1:0][MANT_W-1:0] gm_out;

  assign issue2 = issue_tag(active2_q, entry2_q, count2_q);

  assign h2_rd_en = issue2.valid;
  assign row2_rd_addr = row_addr(entry2_q, count2_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active2_q <= 1'b0;
      count2_q  <= '0;
      entry2_q  <= '0;
      for (int i = 0; i < 5; i++) begin
        tag2_q[i] <= '0;
      end
    end else begin
      if (!active2_q && shift_ready_q[entry2_q]) begin
        active2_q <= 1'b1;
        count2_q  <= '0;
      end else if (active2_q) begin
        count2_q <= count2_q + GROUP_IDX_W'(1);
        if (issue2.last) begin
          active2_q <= 1'b0;
          entry2_q  <= entry2_q + ENTRY_W'(1);
        end
      end
      tag2_q[0] <= issue2;
      for (int i = 1; i < 5; i++) begin
        tag2_q[i] <= tag2_q[i-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    h2a_q <= h2_rd_data;
    h2_q  <= h2a_q;
  end

  // Round Gw to 24 bits by each row shift
  always_comb begin
    for (int a = 0; a < GROUP; a++) begin
      for (int l = 0; l < NLAYER; l++) begin
        for (int p = 0; p < 2; p++) begin
          gm_in[(a*NLAYER+l)*2+p] = gw_rd_data[((a*NLAYER+l)*2+p)*GW_W+:GW_W];
          gm_shift[(a*NLAYER+l)*2+p] = ctx_shift_q[tag2_q[0].entry][l];
        end
      end
    end
  end

  dn_filt_round #(
      .COUNT  (GROUP * NLAYER * 2),
      .IN_W   (GW_W),
      .OUT_W  (MANT_W),
      .SHIFT_W(EXP_W)
  ) u_round_row (
      .clk(clk),
      .in_value(gm_in),
      .in_shift(gm_shift),
      .out_value(gm_out)
  );

  always_comb begin
    for (int a = 0; a < GROUP; a++) begin
      for (int l = 0; l < NLAYER; l++) begin
        for (int p = 0; p < 2; p++) begin
          gm[a][l][p] = gm_out[(a*NLAYER+l)*2+p];
        end
      end
    end
  end

  // Normalized rows for pass three
  logic rd3_en;
  logic [ROW_ADDR_W-1:0] row3_rd_addr;
  logic [GMROW_W-1:0] gm_rd_data;

  dn_ram_1r1w #(
      .WIDTH(GMROW_W),
      .DEPTH(ROW_DEPTH)
  ) u_gm (
      .clk(clk),
      .wr_en(tag2_q[2].valid),
      .wr_addr(row_addr(tag2_q[2].entry, tag2_q[2].group)),
      .wr_data(GMROW_W'(gm)),
      .rd_en(rd3_en),
      .rd_addr(row3_rd_addr),
      .rd_data(gm_rd_data)
  );

  // Gain products re(Gm) re(Hn) and im(Gm) im(Hn), then their sums
  logic signed [MANT_W+SMP_W-1:0] gprod_q[GROUP][NLAYER][2];
  logic signed [BW_W-1:0] gsum_q[NLAYER];
  logic [NLAYER-1:0][MANT_W-1:0] gmax_q;

  always_ff @(posedge clk) begin
    for (int a = 0; a < GROUP; a++) begin
      for (int l = 0; l < NLAYER; l++) begin
        gprod_q[a][l][RE] <= $signed(gm[a][l][RE]) * $signed(h2_q[a][l][RE]);
        gprod_q[a][l][IM] <= $signed(gm[a][l][IM]) * $signed(h2_q[a][l][IM]);
      end
    end
    for (int l = 0; l < NLAYER; l++) begin
      logic [MANT_W-1:0] largest;
      largest = '0;
      for (int a = 0; a < GROUP; a++) begin
        for (int p = 0; p < 2; p++) begin
          logic signed [MANT_W-1:0] value;
          logic [MANT_W-1:0] magnitude;
          value = $signed(gm[a][l][p]);
          magnitude = value[MANT_W-1] ? MANT_W'(-value) : MANT_W'(value);
          if (magnitude > largest) begin
            largest = magnitude;
          end
        end
      end
      gmax_q[l] <= largest;
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < NLAYER; l++) begin
      logic signed [BW_W-1:0] sum;
      sum = '0;
      for (int a = 0; a < GROUP; a++) begin
        sum = sum + BW_W'(gprod_q[a][l][RE]) - BW_W'(gprod_q[a][l][IM]);
      end
      gsum_q[l] <= sum;
    end
    if (tag2_q[3].valid) begin
      for (int l = 0; l < NLAYER; l++) begin
        if (tag2_q[3].first || (gmax_q[l] > ctx_gmax_q[tag2_q[3].entry][l])) begin
          ctx_gmax_q[tag2_q[3].entry][l] <= gmax_q[l];
        end
      end
    end
    if (tag2_q[4].valid) begin
      for (int l = 0; l < NLAYER; l++) begin
        ctx_bw_q[tag2_q[4].entry][l] <= (tag2_q[4].first ? '0 : ctx_bw_q[tag2_q[4].entry][l]) +
            gsum_q[l];
      end
    end
  end

  // Gain, SINR and weight scale, one layer per cycle

  logic active_gain_q;
  logic [LAYER_W-1:0] gain_in_layer;
  logic [ENTRY_W-1:0] entry_gain_q;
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
  logic signed [EXP_W-1:0] gain_in_inv_exp_q;
  logic signed [EXP_W-1:0] gain_in_aexp_q;
  logic [MANT_W-1:0] gain_in_gmax_q;
  logic [HEXP_W-1:0] gain_in_hexp_q;


  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_gain_q <= 1'b0;
      gain_in_layer <= '0;
      entry_gain_q <= '0;
      gain_out_count_q <= '0;
    end else begin
      if (!active_gain_q && sum_ready_q[entry_gain_q]) begin
        active_gain_q <= 1'b1;
        gain_in_layer <= '0;
      end else if (active_gain_q) begin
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
      gain_in_valid_q <= active_gain_q;
    end
    gain_in_layer_q <= gain_in_layer;
    gain_in_active_q <= gain_in_layer < ctx_layers_q[entry_gain_q];
    gain_in_entry_q <= entry_gain_q;
    gain_in_bw_q <= ctx_bw_q[entry_gain_q][gain_in_layer];
    gain_in_mi_diag_q <= ctx_mi_diag_q[entry_gain_q][gain_in_layer];
    gain_in_sigma_q <= ctx_sigma_q[entry_gain_q];
    gain_in_shift_q <= ctx_shift_q[entry_gain_q][gain_in_layer];
    gain_in_inv_exp_q <= EXP_W'($signed(ctx_inv_exp_q[entry_gain_q]));
    gain_in_aexp_q <= EXP_W'($signed(ctx_aexp_q[entry_gain_q]));
    gain_in_gmax_q <= ctx_gmax_q[entry_gain_q][gain_in_layer];
    gain_in_hexp_q <= ctx_hexp_q[entry_gain_q];
  end

  dn_filt_gain #(
      .BW_W (BW_W),
      .EXP_W(EXP_W),
      .TAG_W(ENTRY_W)
  ) u_gain (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(gain_in_valid_q),
      .in_layer(gain_in_layer_q),
      .in_active(gain_in_active_q),
      .in_bw(gain_in_bw_q),
      .in_mi_diag(gain_in_mi_diag_q),
      .in_sigma(gain_in_sigma_q),
      .in_gain_exp(gain_in_shift_q + gain_in_inv_exp_q - gain_in_aexp_q),
      .in_inv_exp(gain_in_inv_exp_q),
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

  logic active3_q;
  logic [GROUP_IDX_W-1:0] count3_q;
  logic [ENTRY_W-1:0] entry3_q;
  tag_t issue3;
  tag_t tag3_q[4];
  logic [GROUP*NLAYER*2-1:0][WP_W-1:0] wp_q;
  logic [GROUP*NLAYER*2-1:0][EXP_W-1:0] wp_shift;
  logic [GROUP*NLAYER*2-1:0][WGT_W-1:0] wm;
  logic [NLAYER-1:0][EQ_ANT_PER_CYCLE-1:0][2*WGT_W-1:0] word_q;
  logic word_write_q;
  logic word_last_q;
  logic [ENTRY_W-1:0] word_entry_q;
  logic [WORD_IDX_W-1:0] word_idx_q;
  logic meta_valid_q;
  logic [ENTRY_W-1:0] meta_entry_q;

  assign issue3 = issue_tag(active3_q, entry3_q, count3_q);

  assign rd3_en = issue3.valid;
  assign row3_rd_addr = row_addr(entry3_q, count3_q);

  // Start pass three only after a cycle without issue, which leaves the meta write its own cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active3_q <= 1'b0;
      count3_q  <= '0;
      entry3_q  <= '0;
      for (int i = 0; i < 4; i++) begin
        tag3_q[i] <= '0;
      end
      word_write_q <= 1'b0;
      word_last_q  <= 1'b0;
      meta_valid_q <= 1'b0;
    end else begin
      if (!active3_q && gain_ready_q[entry3_q]) begin
        active3_q <= 1'b1;
        count3_q  <= '0;
      end else if (active3_q) begin
        count3_q <= count3_q + GROUP_IDX_W'(1);
        if (issue3.last) begin
          active3_q <= 1'b0;
          entry3_q  <= entry3_q + ENTRY_W'(1);
        end
      end
      tag3_q[0] <= issue3;
      for (int i = 1; i < 4; i++) begin
        tag3_q[i] <= tag3_q[i-1];
      end
      word_write_q <= tag3_q[3].valid &&
          ((int'(tag3_q[3].group) % GROUPS_PER_WORD) == GROUPS_PER_WORD - 1);
      word_last_q <= tag3_q[3].valid && tag3_q[3].last;
      meta_valid_q <= word_last_q;
    end
  end

  // Multiply Gm by the gain reciprocal
  always_ff @(posedge clk) begin
    for (int a = 0; a < GROUP; a++) begin
      for (int l = 0; l < NLAYER; l++) begin
        for (int p = 0; p < 2; p++) begin
          logic signed [MANT_W-1:0] value;
          value = gm_rd_data[((a*NLAYER+l)*2+p)*MANT_W+:MANT_W];
          wp_q[(a*NLAYER+l)*2+p] <= $signed(value) * $signed({1'b0, ctx_rb_q[tag3_q[0].entry][l]});
        end
      end
    end
  end

  always_comb begin
    for (int a = 0; a < GROUP; a++) begin
      for (int l = 0; l < NLAYER; l++) begin
        for (int p = 0; p < 2; p++) begin
          wp_shift[(a*NLAYER+l)*2+p] = ctx_wshift_q[tag3_q[1].entry][l];
        end
      end
    end
  end

  dn_filt_round #(
      .COUNT  (GROUP * NLAYER * 2),
      .IN_W   (WP_W),
      .OUT_W  (WGT_W),
      .SHIFT_W(EXP_W)
  ) u_round_weight (
      .clk(clk),
      .in_value(wp_q),
      .in_shift(wp_shift),
      .out_value(wm)
  );

  // Gather groups into one bank word
  always_ff @(posedge clk) begin
    if (tag3_q[3].valid) begin
      for (int a = 0; a < GROUP; a++) begin
        for (int l = 0; l < NLAYER; l++) begin
          int position;
          position = (int'(tag3_q[3].group) % GROUPS_PER_WORD) * GROUP + a;
          word_q[l][position] <= {wm[(a*NLAYER+l)*2+IM], wm[(a*NLAYER+l)*2+RE]};
        end
      end
      word_idx_q   <= WORD_IDX_W'(int'(tag3_q[3].group) / GROUPS_PER_WORD);
      word_entry_q <= tag3_q[3].entry;
    end
    meta_entry_q <= word_entry_q;
  end

  // Entry state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= '0;
      shift_ready_q <= '0;
      sum_ready_q <= '0;
      gain_ready_q <= '0;
    end else begin
      if (gran_start) begin
        busy_q[entry1_q] <= 1'b1;
      end
      if (meta_valid_q) begin
        busy_q[meta_entry_q] <= 1'b0;
      end
      if (shift_calc_q) begin
        shift_ready_q[shift_entry_q] <= 1'b1;
      end
      if (!active2_q && shift_ready_q[entry2_q]) begin
        shift_ready_q[entry2_q] <= 1'b0;
      end
      if (tag2_q[4].valid && tag2_q[4].last) begin
        sum_ready_q[tag2_q[4].entry] <= 1'b1;
      end
      if (!active_gain_q && sum_ready_q[entry_gain_q]) begin
        sum_ready_q[entry_gain_q] <= 1'b0;
      end
      if (gain_valid && (gain_out_count_q == LAYER_W'(NLAYER - 1))) begin
        gain_ready_q[gain_entry] <= 1'b1;
      end
      if (!active3_q && gain_ready_q[entry3_q]) begin
        gain_ready_q[entry3_q] <= 1'b0;
      end
    end
  end

  // Bank writes and granule end

  logic [FLAG_W-1:0] meta_flags;

  assign meta_write = rst_n && meta_valid_q && write_ok_q;

  always_comb begin
    meta_flags = '0;
    meta_flags[FLAG_NEAR_SINGULAR] = ctx_singular_q[meta_entry_q] || ctx_gain_flag_q[meta_entry_q];
  end

  assign wbank_wr_bus.wr_en = rst_n && word_write_q && write_ok_q;
  assign wbank_wr_bus.wr_gidx = ctx_gidx_q[word_entry_q];
  assign wbank_wr_bus.wr_word = word_idx_q;
  assign wbank_wr_bus.wr_wgt = word_q;
  assign wbank_wr_bus.meta_en = meta_write;
  assign wbank_wr_bus.meta_gidx = ctx_gidx_q[meta_entry_q];
  assign wbank_wr_bus.meta_wexp = ctx_wexp_q[meta_entry_q];
  assign wbank_wr_bus.meta_sinr = ctx_sinr_q[meta_entry_q];
  assign wbank_wr_bus.meta_flags = meta_flags;

  assign hstore_rel = gran_drop || (rst_n && issue1.valid && issue1.last);
  assign stat_bus.ev_gran_singular = meta_write && meta_flags[FLAG_NEAR_SINGULAR];

endmodule
