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
  localparam int COUNT_W = 10;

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

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_LOAD,
    ST_PASS1,
    ST_SHIFT,
    ST_PASS2,
    ST_GAIN,
    ST_PASS3,
    ST_META
  } state_e;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [EPOCH_W-1:0] epoch;
    logic [GIDX_W:0] count;
  } close_t;

  typedef logic [GROUP-1:0][NLAYER-1:0][1:0][SMP_W-1:0] hgroup_t;
  typedef logic [GROUP-1:0][NLAYER-1:0][1:0][GW_W-1:0] rowgroup_t;
  typedef logic [GROUP-1:0][NLAYER-1:0][1:0][MANT_W-1:0] gmgroup_t;

  state_e state_q;
  logic [COUNT_W-1:0] count_q;
  logic [1:0] gap_q;

  // Granule context. Only the slot, layers, gidx and hexp fields of the header are used here.
  /* verilator lint_off UNUSEDSIGNAL */
  dn_gran_hdr_t hdr_q;
  /* verilator lint_on UNUSEDSIGNAL */
  dn_gram_info_t info_q;
  logic [NLAYER-1:0][NLAYER-1:0][1:0][MANT_W-1:0] mi_q;
  logic signed [BEXP_W-1:0] inv_exp_q;
  logic write_ok_q;
  logic gran_ready;
  logic gran_start;
  logic gran_drop;
  logic pipe_busy;
  logic issue;
  logic [GROUP_IDX_W-1:0] issue_group;

  // H store

  logic [HSLOT_W-1:0] hslot_q;
  logic [HSLOT_W:0] hfilled_q;
  logic hstore_rel;
  logic [HRAM_ADDR_W-1:0] hram_wr_addr;
  logic [HRAM_ADDR_W-1:0] hram_rd_addr;
  logic hram_rd_en;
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
      .rd_en(hram_rd_en),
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

  assign close_any = close_level_q != '0;
  assign close_head = close_fifo_q[close_rd_q];
  assign close_abandoned = close_any && abandon_q && (close_head.slot == abandon_slot_q);

  // Acquire for the oldest announced close, or else for the ring head
  always_comb begin
    acq_req   = 1'b0;
    acq_slot  = iring_bus.hdr.slot;
    acq_epoch = iring_bus.hdr.epoch;
    if (close_any) begin
      acq_slot  = close_head.slot;
      acq_epoch = close_head.epoch;
    end
    if (!held_q && (state_q == ST_IDLE)) begin
      if (close_any) begin
        acq_req = !close_abandoned;
      end else if (iring_bus.avail && (gap_q == '0)) begin
        acq_req = !(abandon_q && (iring_bus.hdr.slot == abandon_slot_q));
      end
    end
  end

  // Release as READY once every accepted granule of the closed slot is written
  assign bank_rel = held_q && close_any && (close_head.slot == held_slot_q) &&
      (written_q >= close_head.count) && (state_q == ST_IDLE) && !wbank_wr_bus.lost;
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

  // Granule sequence


  assign gran_ready = (state_q == ST_IDLE) && iring_bus.avail && (hfilled_q != '0) && (gap_q == '0);
  assign gran_drop = gran_ready && abandon_q && (iring_bus.hdr.slot == abandon_slot_q);
  assign gran_start = gran_ready && held_q && (iring_bus.hdr.slot == held_slot_q) &&
      !wbank_wr_bus.lost && !bank_rel;

  assign iring_bus.rd_en = gran_start;
  assign iring_bus.rd_blk = '0;
  assign iring_bus.rel = (state_q == ST_LOAD) || gran_drop;

  assign issue = ((state_q == ST_PASS1) || (state_q == ST_PASS2) || (state_q == ST_PASS3)) &&
      (count_q < COUNT_W'(NGROUP));
  assign issue_group = GROUP_IDX_W'(count_q);

  // Capture the granule and the inverse
  always_ff @(posedge clk) begin
    if (gran_start) begin
      hdr_q  <= iring_bus.hdr;
      info_q <= iring_bus.info;
    end
    if (state_q == ST_LOAD) begin
      // The lower entry of the diagonal block is taken as the conjugate of the upper one
      /* verilator lint_off UNUSEDSIGNAL */
      logic [3:0][1:0][MANT_W-1:0] block;
      /* verilator lint_on UNUSEDSIGNAL */
      block = iring_bus.rd_data;
      mi_q <= '0;
      mi_q[0][0] <= block[0];
      mi_q[0][1] <= block[1];
      mi_q[1][0][RE] <= block[1][RE];
      mi_q[1][0][IM] <= -block[1][IM];
      mi_q[1][1] <= block[3];
      if (hdr_q.layers < LAYER_W'(2)) begin
        mi_q[0][1] <= '0;
        mi_q[1][0] <= '0;
        mi_q[1][1] <= '0;
      end
      inv_exp_q <= iring_bus.rd_exp;
    end
  end

  // Sequence the passes of one granule
  logic gain_issue;
  logic gain_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      count_q <= '0;
      gap_q <= '0;
      write_ok_q <= 1'b0;
    end else begin
      // Hold off two cycles after a ring release, so the next head is read after the ring moves
      if (iring_bus.rel) begin
        gap_q <= 2'd2;
      end else if (gap_q != '0) begin
        gap_q <= gap_q - 2'd1;
      end
      if (wbank_wr_bus.lost) begin
        write_ok_q <= 1'b0;
      end
      unique case (state_q)
        ST_IDLE: begin
          if (gran_start) begin
            state_q <= ST_LOAD;
            write_ok_q <= 1'b1;
          end
        end
        ST_LOAD: begin
          state_q <= ST_PASS1;
          count_q <= '0;
        end
        ST_PASS1, ST_PASS2, ST_PASS3: begin
          if (issue) begin
            count_q <= count_q + 1'b1;
          end else if (!pipe_busy) begin
            count_q <= '0;
            unique case (state_q)
              ST_PASS1: state_q <= ST_SHIFT;
              ST_PASS2: state_q <= ST_GAIN;
              default:  state_q <= ST_META;
            endcase
          end
        end
        ST_SHIFT: state_q <= ST_PASS2;
        ST_GAIN: begin
          if (gain_issue) begin
            count_q <= count_q + 1'b1;
          end else if (gain_done) begin
            count_q <= '0;
            state_q <= ST_PASS3;
          end
        end
        ST_META:  state_q <= ST_IDLE;
        default:  state_q <= ST_IDLE;
      endcase
    end
  end

  // H group reads for passes one and two

  logic [GROUP_IDX_W-1:0] group1_q;
  logic read1_q;
  logic [HSLOT_W-1:0] gran_hslot;
  hgroup_t hgroup_q;
  logic [GROUP_IDX_W-1:0] hgroup_idx_q;
  logic hgroup_valid_q;

  assign gran_hslot = hslot_q;
  assign hram_rd_en = issue && (state_q != ST_PASS3);
  assign hram_rd_addr = HRAM_ADDR_W'(gran_hslot) * HRAM_ADDR_W'(BEATS) +
      HRAM_ADDR_W'(int'(issue_group) / GROUPS_PER_BEAT);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read1_q <= 1'b0;
      hgroup_valid_q <= 1'b0;
    end else begin
      read1_q <= hram_rd_en;
      hgroup_valid_q <= read1_q;
    end
  end

  // Select the group, apply the block exponent, clear unused layers
  always_ff @(posedge clk) begin
    group1_q <= issue_group;
    hgroup_idx_q <= group1_q;
    for (int a = 0; a < GROUP; a++) begin
      for (int l = 0; l < NLAYER; l++) begin
        int lane;
        logic [CPLX_W-1:0] entry;
        lane  = (int'(group1_q) % GROUPS_PER_BEAT) * GROUP * NLAYER + a * NLAYER + l;
        entry = hram_rd_data[lane*CPLX_W+:CPLX_W];
        if (LAYER_W'(l) < hdr_q.layers) begin
          hgroup_q[a][l][RE] <= entry[SMP_W-1:0] << hdr_q.hexp;
          hgroup_q[a][l][IM] <= entry[CPLX_W-1:SMP_W] << hdr_q.hexp;
        end else begin
          hgroup_q[a][l] <= '0;
        end
      end
    end
  end

  // Row buffer, Gw after pass one and Gm after pass two

  logic row_wr_en;
  logic [GROUP_IDX_W-1:0] row_wr_addr;
  logic [ROW_W-1:0] row_wr_data;
  logic row_rd_en;
  logic [ROW_W-1:0] row_rd_data;

  dn_ram_1r1w #(
      .WIDTH(ROW_W),
      .DEPTH(NGROUP)
  ) u_row (
      .clk(clk),
      .wr_en(row_wr_en),
      .wr_addr(row_wr_addr),
      .wr_data(row_wr_data),
      .rd_en(row_rd_en),
      .rd_addr(issue_group),
      .rd_data(row_rd_data)
  );

  assign row_rd_en = issue && (state_q != ST_PASS1);

  // Pass one, G rows before normalization

  logic p1_valid;
  rowgroup_t p1_gw;
  logic [GROUP_IDX_W-1:0] p1_idx_q[4];
  logic p1_in_valid;
  logic row_mac_busy;
  logic [NLAYER-1:0][GW_W-1:0] row_or_q;
  logic [NLAYER-1:0][GW_W-1:0] abs_or_q;
  logic abs_valid_q;
  logic [NLAYER-1:0][EXP_W-1:0] row_shift_q;

  assign p1_in_valid = hgroup_valid_q && (state_q == ST_PASS1);

  dn_filt_row #(
      .NLAYER(NLAYER),
      .GROUP (GROUP),
      .GW_W  (GW_W)
  ) u_row_mac (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(p1_in_valid),
      .mi(mi_q),
      .h(hgroup_q),
      .out_valid(p1_valid),
      .busy(row_mac_busy),
      .gw(p1_gw)
  );

  always_ff @(posedge clk) begin
    p1_idx_q[0] <= hgroup_idx_q;
    for (int i = 1; i < 4; i++) begin
      p1_idx_q[i] <= p1_idx_q[i-1];
    end
  end

  // Merge the magnitudes of each row by OR. The result has the bit length of the row maximum,
  // which is all the row shift needs, without a comparator tree.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abs_valid_q <= 1'b0;
    end else begin
      abs_valid_q <= p1_valid;
    end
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
    if (state_q == ST_LOAD) begin
      row_or_q <= '0;
    end else if (abs_valid_q) begin
      row_or_q <= row_or_q | abs_or_q;
    end
  end

  // Row shift sg = bitlen(max) - 23, zero for an empty row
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

  always_ff @(posedge clk) begin
    if (state_q == ST_SHIFT) begin
      for (int l = 0; l < NLAYER; l++) begin
        if (row_or_q[l] == '0) begin
          row_shift_q[l] <= '0;
        end else begin
          row_shift_q[l] <= EXP_W'(bitlen(64'(row_or_q[l]))) - EXP_W'(MANT_W - 1);
        end
      end
    end
  end

  // Pass two, normalized rows and the gain sums

  logic rd2_q;
  logic [GROUP_IDX_W-1:0] rd2_idx_q;
  logic [2:0] gm_valid_q;
  logic [GROUP_IDX_W-1:0] gm_idx_q[3];
  hgroup_t h2_q;
  gmgroup_t gm;
  logic [GROUP*NLAYER*2-1:0][GW_W-1:0] gm_in;
  logic [GROUP*NLAYER*2-1:0][EXP_W-1:0] gm_shift;
  logic [GROUP*NLAYER*2-1:0][MANT_W-1:0] gm_out;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd2_q <= 1'b0;
      gm_valid_q <= '0;
    end else begin
      rd2_q <= row_rd_en && (state_q == ST_PASS2);
      gm_valid_q <= {gm_valid_q[1:0], rd2_q};
    end
  end

  always_ff @(posedge clk) begin
    rd2_idx_q <= issue_group;
    gm_idx_q[0] <= rd2_idx_q;
    gm_idx_q[1] <= gm_idx_q[0];
    gm_idx_q[2] <= gm_idx_q[1];
    h2_q <= hgroup_q;
  end

  // Round Gw to 24 bits by each row shift
  always_comb begin
    for (int a = 0; a < GROUP; a++) begin
      for (int l = 0; l < NLAYER; l++) begin
        for (int p = 0; p < 2; p++) begin
          gm_in[(a*NLAYER+l)*2+p] = row_rd_data[((a*NLAYER+l)*2+p)*GW_W+:GW_W];
          gm_shift[(a*NLAYER+l)*2+p] = row_shift_q[l];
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

  // Write Gm back over Gw
  always_comb begin
    row_wr_en   = 1'b0;
    row_wr_addr = p1_idx_q[3];
    row_wr_data = ROW_W'(p1_gw);
    if (p1_valid) begin
      row_wr_en = 1'b1;
    end else if (gm_valid_q[1]) begin
      row_wr_en   = 1'b1;
      row_wr_addr = gm_idx_q[1];
      for (int a = 0; a < GROUP; a++) begin
        for (int l = 0; l < NLAYER; l++) begin
          for (int p = 0; p < 2; p++) begin
            row_wr_data[((a*NLAYER+l)*2+p)*GW_W+:GW_W] = GW_W'($signed(gm[a][l][p]));
          end
        end
      end
    end
  end

  // Gain products re(Gm) re(Hn) and im(Gm) im(Hn), then their sums
  logic signed [MANT_W+SMP_W-1:0] gprod_q[GROUP][NLAYER][2];
  logic signed [BW_W-1:0] gsum_q[NLAYER];
  logic [NLAYER-1:0][MANT_W-1:0] gmax_q;
  logic [NLAYER-1:0][MANT_W-1:0] gmax_row_q;
  logic [1:0] gsum_valid_q;
  logic [NLAYER-1:0][BW_W-1:0] bw_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gsum_valid_q <= '0;
    end else begin
      gsum_valid_q <= {gsum_valid_q[0], gm_valid_q[1]};
    end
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
    if (state_q == ST_SHIFT) begin
      bw_q <= '0;
      gmax_row_q <= '0;
    end else begin
      for (int l = 0; l < NLAYER; l++) begin
        if (gsum_valid_q[0] && (gmax_q[l] > gmax_row_q[l])) begin
          gmax_row_q[l] <= gmax_q[l];
        end
        if (gsum_valid_q[1]) begin
          bw_q[l] <= bw_q[l] + gsum_q[l];
        end
      end
    end
  end

  // Gain, SINR and weight scale, one layer per cycle

  logic gain_valid;
  logic [LAYER_W-1:0] gain_layer;
  logic [SINR_W-1:0] gain_sinr;
  logic [WEXP_W-1:0] gain_wexp;
  logic [RECIP_W-1:0] gain_rb;
  logic [EXP_W-1:0] gain_wshift;
  logic gain_flag;
  logic [LAYER_W-1:0] gain_in_layer;
  logic [LAYER_W:0] gain_out_count_q;
  logic [NLAYER-1:0][SINR_W-1:0] sinr_q;
  logic [NLAYER-1:0][WEXP_W-1:0] wexp_q;
  logic [NLAYER-1:0][RECIP_W-1:0] rb_q;
  logic [NLAYER-1:0][EXP_W-1:0] wshift_q;
  logic gain_flag_q;
  logic signed [EXP_W-1:0] gain_exp;

  assign gain_issue = (state_q == ST_GAIN) && (count_q < COUNT_W'(NLAYER));
  assign gain_in_layer = LAYER_W'(count_q);
  assign gain_done = gain_out_count_q == (LAYER_W + 1)'(NLAYER);
  assign gain_exp = row_shift_q[gain_in_layer] + EXP_W'(inv_exp_q) - EXP_W'(info_q.aexp);

  dn_filt_gain #(
      .BW_W (BW_W),
      .EXP_W(EXP_W)
  ) u_gain (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(gain_issue),
      .in_layer(gain_in_layer),
      .in_active(gain_in_layer < hdr_q.layers),
      .in_bw(bw_q[gain_in_layer]),
      .in_mi_diag(mi_q[gain_in_layer][gain_in_layer][RE]),
      .in_sigma(info_q.sigma_m),
      .in_gain_exp(gain_exp),
      .in_inv_exp(EXP_W'(inv_exp_q)),
      .in_mx_gm(gmax_row_q[gain_in_layer]),
      .in_hexp(hdr_q.hexp),
      .out_valid(gain_valid),
      .out_layer(gain_layer),
      .out_sinr(gain_sinr),
      .out_wexp(gain_wexp),
      .out_rb(gain_rb),
      .out_wshift(gain_wshift),
      .out_flag(gain_flag)
  );

  always_ff @(posedge clk) begin
    if (state_q == ST_SHIFT) begin
      gain_out_count_q <= '0;
      gain_flag_q <= 1'b0;
    end else if (gain_valid) begin
      gain_out_count_q <= gain_out_count_q + 1'b1;
      sinr_q[gain_layer] <= gain_sinr;
      wexp_q[gain_layer] <= gain_wexp;
      rb_q[gain_layer] <= gain_rb;
      wshift_q[gain_layer] <= gain_wshift;
      gain_flag_q <= gain_flag_q | gain_flag;
    end
  end

  // Pass three, unbiased weights into bank words

  logic rd3_q;
  logic [GROUP_IDX_W-1:0] rd3_idx_q;
  logic [2:0] w_valid_q;
  logic [GROUP_IDX_W-1:0] w_idx_q[3];
  logic [GROUP*NLAYER*2-1:0][WP_W-1:0] wp_q;
  logic [GROUP*NLAYER*2-1:0][EXP_W-1:0] wp_shift;
  logic [GROUP*NLAYER*2-1:0][WGT_W-1:0] wm;
  logic [NLAYER-1:0][EQ_ANT_PER_CYCLE-1:0][2*WGT_W-1:0] word_q;
  logic word_write_q;
  logic [WORD_IDX_W-1:0] word_idx_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd3_q <= 1'b0;
      w_valid_q <= '0;
      word_write_q <= 1'b0;
    end else begin
      rd3_q <= row_rd_en && (state_q == ST_PASS3);
      w_valid_q <= {w_valid_q[1:0], rd3_q};
      word_write_q <= w_valid_q[2] && ((int'(w_idx_q[2]) % GROUPS_PER_WORD) == GROUPS_PER_WORD - 1);
    end
  end

  // Multiply Gm by the gain reciprocal
  always_ff @(posedge clk) begin
    rd3_idx_q  <= issue_group;
    w_idx_q[0] <= rd3_idx_q;
    w_idx_q[1] <= w_idx_q[0];
    w_idx_q[2] <= w_idx_q[1];
    for (int a = 0; a < GROUP; a++) begin
      for (int l = 0; l < NLAYER; l++) begin
        for (int p = 0; p < 2; p++) begin
          logic signed [MANT_W-1:0] value;
          value = row_rd_data[((a*NLAYER+l)*2+p)*GW_W+:MANT_W];
          wp_q[(a*NLAYER+l)*2+p] <= $signed(value) * $signed({1'b0, rb_q[l]});
        end
      end
    end
  end

  always_comb begin
    for (int a = 0; a < GROUP; a++) begin
      for (int l = 0; l < NLAYER; l++) begin
        for (int p = 0; p < 2; p++) begin
          wp_shift[(a*NLAYER+l)*2+p] = wshift_q[l];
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
    if (w_valid_q[2]) begin
      for (int a = 0; a < GROUP; a++) begin
        for (int l = 0; l < NLAYER; l++) begin
          int position;
          position = (int'(w_idx_q[2]) % GROUPS_PER_WORD) * GROUP + a;
          word_q[l][position] <= {wm[(a*NLAYER+l)*2+IM], wm[(a*NLAYER+l)*2+RE]};
        end
      end
      word_idx_q <= WORD_IDX_W'(int'(w_idx_q[2]) / GROUPS_PER_WORD);
    end
  end

  // Bank writes and granule end

  logic [FLAG_W-1:0] gran_flags;

  assign pipe_busy = read1_q || hgroup_valid_q || (p1_valid || abs_valid_q) || row_mac_busy ||
      rd2_q || (|gm_valid_q) || (|gsum_valid_q) || rd3_q || (|w_valid_q) || word_write_q;

  assign meta_write = (state_q == ST_META) && write_ok_q;

  always_comb begin
    gran_flags = '0;
    gran_flags[FLAG_NEAR_SINGULAR] = info_q.near_singular || gain_flag_q;
  end

  assign wbank_wr_bus.wr_en = word_write_q && write_ok_q;
  assign wbank_wr_bus.wr_gidx = hdr_q.gidx;
  assign wbank_wr_bus.wr_word = word_idx_q;
  assign wbank_wr_bus.wr_wgt = word_q;
  assign wbank_wr_bus.meta_en = meta_write;
  assign wbank_wr_bus.meta_gidx = hdr_q.gidx;
  assign wbank_wr_bus.meta_wexp = wexp_q;
  assign wbank_wr_bus.meta_sinr = sinr_q;
  assign wbank_wr_bus.meta_flags = gran_flags;

  assign hstore_rel = gran_drop || ((state_q == ST_PASS2) && !issue && !pipe_busy);
  assign stat_bus.ev_gran_singular = meta_write && gran_flags[FLAG_NEAR_SINGULAR];

endmodule
