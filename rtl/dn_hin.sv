// Channel estimate ingress

module dn_hin
  import dn_pkg::*;
#(
    parameter int NANT = 32,
    parameter int NLAYER = 8,
    parameter int NRB_MAX = 273
) (
    input logic clk,
    input logic rst_n,

    input  logic                   s_axis_est_tvalid,
    output logic                   s_axis_est_tready,
    input  logic [  AXIS_IN_W-1:0] s_axis_est_tdata,
    input  logic                   s_axis_est_tlast,
    input  logic [EST_TUSER_W-1:0] s_axis_est_tuser,

    dn_cfg_if.user     cfg_bus,
    dn_gstore_if.hin   gstore_bus,
    dn_hstore_if.hin   hstore_bus,
    dn_close_if.hin    close_bus,
    dn_deadline_if.hin deadline_bus,
    dn_stat_if.hin     stat_bus,
    dn_abort_if.hin    abort_bus,
    dn_cov_if.hin      cov_bus
);

  localparam int BEATS = (NANT * NLAYER) / BEAT_LANES;
  localparam int BEAT_W = (BEATS > 1) ? $clog2(BEATS) : 1;
  localparam int ENTRIES = NANT * NLAYER;
  localparam int HS_DEPTH = 96;
  localparam int HS_SLOT_W = $clog2(HS_DEPTH);
  localparam int HS_COUNT_W = $clog2(HS_DEPTH + 1);
  localparam int LIST_W = GIDX_W + 1;
  localparam int TIMER_W = BUDGET_W + 1;
  localparam int CBEATS = cov_beats(NANT);
  localparam int CBEAT_W = $clog2(CBEATS);
  localparam int POS_BEATS = (CBEATS > BEATS) ? CBEATS : BEATS;
  localparam int POS_W = $clog2(POS_BEATS);

  if ((NANT * NLAYER) % BEAT_LANES != 0) begin : g_geometry_check
    $error("NANT * NLAYER must fill whole beats");
  end

  // Outcome for the first beat of a granule
  typedef enum logic [2:0] {
    PICK_NONE,
    PICK_ACCEPT,
    PICK_OLD,
    PICK_EPOCH,
    PICK_ORDER,
    PICK_CLOSE,
    PICK_ABORTED
  } pick_e;

  // Input register
  logic front_valid;
  logic front_take;
  logic [AXIS_IN_W-1:0] front_data;
  logic front_last;
  // The reserved TUSER bits are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  dn_est_user_t front_user;
  /* verilator lint_on UNUSEDSIGNAL */

  // Intake of one slot
  logic intake_open;
  logic intake_prev;
  logic [SLOT_W-1:0] intake_slot;
  logic [EPOCH_W-1:0] intake_epoch;
  logic [LIST_W-1:0] list_ptr;
  logic [LIST_W-1:0] list_total;
  logic [LIST_W-1:0] cov_total;
  logic [LIST_W-1:0] accepted_count;
  logic [BUDGET_W-1:0] budget_q;
  logic [TIMER_W-1:0] idle_timer;
  logic timer_armed;
  logic cur_waiting;
  logic prev_waiting;
  logic [SLOT_W-1:0] intake_age;
  logic [SLOT_W-1:0] waiting_age;
  logic intake_expired;
  logic waiting_expired;
  logic [CTR_INC_W-1:0] waiting_gran;
  logic [CTR_INC_W-1:0] waiting_cov;
  logic prev_dropped;
  logic [GIDX_W:0] prev_gran_total;
  logic [GIDX_W-1:0] prev_cov_total;

  // Granule in progress
  logic in_granule;
  logic gran_accept;
  logic gran_cov;
  logic [POS_W-1:0] beat_idx;
  logic [LIST_W-1:0] gran_gidx;
  logic [MASK_W-1:0] gran_mask;
  dn_gran_hdr_t gran_hdr;

  // Store occupancy
  logic [1:0] gs_used;
  logic [HS_COUNT_W-1:0] hs_used;
  logic [HS_SLOT_W-1:0] hs_slot;

  // Beat to the stores
  logic mid_valid;
  logic mid_cov_valid;
  logic mid_cov_drop;
  logic [CBEAT_W-1:0] mid_cov_beat;
  logic mid_first;
  logic mid_push;
  logic mid_release;
  logic [BEAT_W-1:0] mid_beat;
  logic [HS_SLOT_W-1:0] mid_slot;
  logic [AXIS_IN_W-1:0] mid_data;
  logic [BEAT_LANES-1:0] mid_keep;
  dn_gran_hdr_t mid_hdr;
  logic [AXIS_IN_W-1:0] mid_masked;

  // Decision signals
  pick_e pick;
  // Only some fields of the selected table are needed here
  /* verilator lint_off UNUSEDSIGNAL */
  dn_slot_cfg_t table_sel;
  dn_slot_drv_t drv_sel;
  dn_alloc_t alloc_sel;
  /* verilator lint_on UNUSEDSIGNAL */
  dn_alloc_drv_t alloc_drv_sel;
  logic [LIST_W-1:0] pick_gidx;
  logic [LIST_W-1:0] pick_pos;
  logic pick_cov;
  logic [GIDX_W-1:0] cov_group_idx;
  logic [GIDX_W-1:0] irc_pos;
  logic [GIDX_W-1:0] mmse_pos;
  logic tag_irc;
  logic place_ok;
  logic room_ok;
  logic cov_room_plain;
  logic cov_room_skip;
  logic cov_run_room;
  logic pick_skip;
  logic cov_open;
  logic [LIST_W-1:0] skip_cov;
  logic [LIST_W-1:0] skip_gran;
  logic [LIST_W-1:0] close_cov;
  logic [LIST_W-1:0] close_gran;
  logic [LIST_W-1:0] ptr_gran;
  logic entry_cov;
  logic cov_done;
  logic cov_accept;
  logic cov_run_req;
  dn_cov_hdr_t cov_pick_hdr;
  dn_cov_hdr_t cov_skip_hdr;
  logic tag_open;
  logic tag_cur;
  logic tag_later;
  logic tag_aborted;
  logic [SLOT_W-1:0] slot_ahead;
  logic first_beat;
  logic hold;
  logic in_first;
  logic in_wait;
  logic [SLOT_W-1:0] in_ahead;
  /* verilator lint_off UNUSEDSIGNAL */
  dn_est_user_t in_user;
  /* verilator lint_on UNUSEDSIGNAL */
  logic open_now;
  logic open_prev;
  logic close_other;
  logic close_now;
  logic [deadline_bus.SLOTS-1:0] lead_hit;
  logic beat_accept;
  logic [POS_W-1:0] pos;
  logic [BEAT_W-1:0] gran_pos;
  logic pos_final;
  logic gran_done;
  logic gran_bad;
  logic gran_abort;
  dn_gran_hdr_t pick_hdr;
  logic [MASK_W-1:0] keep_mask;
  logic [LAYER_W-1:0] keep_layers;
  logic [ENTRIES-1:0] keep_all;
  logic [BEAT_LANES-1:0] keep_beat;

  // Select the table copy of the intake slot
  assign table_sel = intake_prev ? cfg_bus.previous : cfg_bus.active;
  assign drv_sel = intake_prev ? cfg_bus.previous_drv : cfg_bus.active_drv;
  assign alloc_sel = table_sel.alloc[front_user.alloc];
  assign alloc_drv_sel = drv_sel.alloc[front_user.alloc];

  // Classify the slot tag
  assign slot_ahead = front_user.slot - cfg_bus.cur.slot;
  assign tag_open = intake_open && (front_user.slot == intake_slot);
  assign tag_cur = (front_user.slot == cfg_bus.cur.slot);
  assign tag_later = (slot_ahead != '0) && !slot_ahead[SLOT_W-1];
  assign tag_aborted = (cfg_bus.cur.valid && abort_bus.cur_aborted
                        && (front_user.slot == cfg_bus.cur.slot))
      || (cfg_bus.prev.valid && abort_bus.prev_aborted && (front_user.slot == cfg_bus.prev.slot));

  // Take tuser[25] as a covariance entry only for an allocation with IRC set in its slot's table
  always_comb begin
    tag_irc = 1'b0;
    if (tag_open) begin
      tag_irc = alloc_sel.irc;
    end else if (tag_cur) begin
      tag_irc = cfg_bus.active.alloc[front_user.alloc].irc;
    end else if (cfg_bus.prev.valid && (front_user.slot == cfg_bus.prev.slot)) begin
      tag_irc = cfg_bus.previous.alloc[front_user.alloc].irc;
    end
  end

  assign pick_cov = front_user.cov && tag_irc;

  // Place the entry in the list, covariance groups first
  assign pick_gidx = LIST_W'(alloc_drv_sel.gran_base) + LIST_W'(front_user.gran);
  assign pick_pos = pick_cov ? LIST_W'(alloc_drv_sel.cov_base) + LIST_W'(front_user.gran)
      : cov_total + pick_gidx;
  assign place_ok = alloc_sel.enable && (pick_pos >= list_ptr) && (pick_cov
      ? (front_user.gran < alloc_drv_sel.cov_count) : (front_user.gran < alloc_drv_sel.gran_count));

  // Split the skipped positions into groups and granules
  assign ptr_gran = (list_ptr > cov_total) ? list_ptr : cov_total;
  assign pick_skip = (pick_pos > list_ptr);

  always_comb begin
    skip_cov = '0;
    if (list_ptr < cov_total) begin
      skip_cov = ((pick_pos < cov_total) ? pick_pos : cov_total) - list_ptr;
    end
    skip_gran  = (pick_pos > ptr_gran) ? pick_pos - ptr_gran : '0;
    close_cov  = (list_ptr < cov_total) ? cov_total - list_ptr : '0;
    close_gran = list_total - ptr_gran;
  end

  // A granule placed while groups are open queues their missing run. A granule always lies past
  // the groups, so this needs no subtract on the path to tready.
  assign cov_open = (list_ptr < cov_total);

  always_comb begin
    if (!pick_cov) begin
      room_ok = (gs_used != 2'd2) && (hs_used != HS_COUNT_W'(HS_DEPTH))
          && (!cov_open || cov_run_room);
    end else begin
      room_ok = pick_skip ? cov_room_skip : cov_room_plain;
    end
  end

  // Match the waiting symbols near their late release
  always_comb begin
    for (int r = 0; r < deadline_bus.SLOTS; r++) begin
      lead_hit[r] = deadline_bus.urgent[r] && (deadline_bus.slot[r] == intake_slot);
    end
  end

  // Expire slots two or more numbers behind a boundary. The slot unit has already moved cur and
  // prev, so a waiting current slot is now cfg_bus.prev with the previous table.
  assign intake_age = cfg_bus.cur.slot - intake_slot;
  assign waiting_age = cfg_bus.cur.slot - cfg_bus.prev.slot;
  assign intake_expired = cfg_bus.boundary && (intake_age > SLOT_W'(1));
  assign waiting_expired = cfg_bus.boundary && cur_waiting && (waiting_age > SLOT_W'(1))
      && !abort_bus.start;

  // Drop a previous slot still waiting at a boundary. It cannot open in a boundary cycle, and its
  // table has left the block, so its totals are kept from the boundary that made it previous.
  assign prev_dropped = cfg_bus.boundary && prev_waiting && !abort_bus.start;

  // Count every listed entry of an expired or dropped waiting slot missing
  assign waiting_gran = (waiting_expired ? CTR_INC_W'(cfg_bus.previous_drv.gran_total) : '0)
      + (prev_dropped ? CTR_INC_W'(prev_gran_total) : '0);
  assign waiting_cov = (waiting_expired ? CTR_INC_W'(cfg_bus.previous_drv.cov_total) : '0)
      + (prev_dropped ? CTR_INC_W'(prev_cov_total) : '0);

  // Close conditions other than a newer estimate
  assign close_other = intake_open && ((list_ptr == list_total)
      || (timer_armed && (idle_timer >= TIMER_W'(budget_q)))
      || (|lead_hit)
      || intake_expired);

  // Open the oldest waiting slot
  assign open_prev = prev_waiting && cfg_bus.prev.valid;
  assign open_now = !intake_open && !cfg_bus.boundary && !abort_bus.start
      && (open_prev || (cur_waiting && cfg_bus.cur.valid));

  // Decisions wait for a settled slot context
  assign first_beat = front_valid && !in_granule;
  assign hold = cfg_bus.boundary || close_other || open_now || !cfg_bus.cur.valid
      || abort_bus.start;

  always_comb begin
    pick = PICK_NONE;
    if (first_beat && !hold) begin
      if (tag_aborted) begin
        pick = PICK_ABORTED;
      end else if (tag_open) begin
        if (front_user.epoch != intake_epoch) begin
          pick = PICK_EPOCH;
        end else if (!place_ok) begin
          pick = PICK_ORDER;
        end else if (room_ok) begin
          pick = PICK_ACCEPT;
        end
      end else if (tag_cur) begin
        pick = (intake_open && intake_prev) ? PICK_CLOSE : PICK_OLD;
      end else if (!tag_later) begin
        pick = PICK_OLD;
      end
    end
  end

  // An abort closes the intake silently, because the units that take the close are cleared
  assign close_now = !abort_bus.start && (close_other || (pick == PICK_CLOSE));

  // Consume the front beat
  assign front_take = front_valid && (in_granule || ((pick != PICK_NONE) && (pick != PICK_CLOSE)));

  // Keep a granule of a later slot, or any granule before the first boundary,
  // on the bus. This is the one path from an input port to tready, through an
  // 8-bit subtract and compare.
  assign in_user = dn_est_user_t'(s_axis_est_tuser);
  assign in_ahead = in_user.slot - cfg_bus.cur.slot;
  assign in_first = front_valid ? front_last : !in_granule;
  assign in_wait = !cfg_bus.cur.valid || ((in_ahead != '0) && !in_ahead[SLOT_W-1]);
  assign s_axis_est_tready = rst_n && (!front_valid || front_take) && !(in_first && in_wait);

  // Check the framing of accepted entries
  assign entry_cov = in_granule ? gran_cov : pick_cov;
  assign pos = in_granule ? beat_idx : '0;
  assign gran_pos = (int'(pos) < BEATS) ? BEAT_W'(pos) : '0;
  assign pos_final = entry_cov ? (pos == POS_W'(CBEATS - 1)) : (pos == POS_W'(BEATS - 1));
  assign beat_accept = front_take && !abort_bus.start
      && (in_granule ? (gran_accept && !close_now) : (pick == PICK_ACCEPT));
  assign gran_done = beat_accept && pos_final && front_last && !entry_cov;
  assign cov_done = beat_accept && pos_final && front_last && entry_cov;
  assign gran_bad = beat_accept && (pos_final != front_last);
  assign gran_abort = in_granule && gran_accept && close_now;
  assign cov_accept = (pick == PICK_ACCEPT) && pick_cov;

  // Build the header of a new granule
  always_comb begin
    pick_hdr = '0;
    pick_hdr.slot = intake_slot;
    pick_hdr.epoch = intake_epoch;
    pick_hdr.alloc = front_user.alloc;
    pick_hdr.gidx = pick_gidx[GIDX_W-1:0];
    pick_hdr.layers = alloc_sel.layers;
    pick_hdr.psize = alloc_drv_sel.psize;
    pick_hdr.block_last = (int'(pick_gidx) < NRB_MAX)
        ? drv_sel.block_last[pick_gidx[GIDX_W-1:0]] : 1'b0;
    pick_hdr.noise_var = alloc_sel.noise_var;
    pick_hdr.det_floor = table_sel.det_floor;
    pick_hdr.irc = alloc_sel.irc;
    pick_hdr.cov_pos = alloc_sel.irc ? irc_pos : mmse_pos;
  end

  // Group of an IRC granule
  always_comb begin
    logic [GIDX_W+1:0] first_prb;
    first_prb = (GIDX_W + 2)'(front_user.gran) << alloc_sel.gran;
    cov_group_idx = GIDX_W'(first_prb >> (3'(alloc_sel.cov_group) + 3'd2));
    irc_pos = alloc_drv_sel.cov_base + cov_group_idx;
  end

  // An MMSE granule waits for every group ahead of the next IRC allocation
  always_comb begin
    mmse_pos = cov_total[GIDX_W-1:0];
    for (int a = NALLOC - 1; a >= 0; a--) begin
      if ((ALLOC_W'(a) > front_user.alloc) && table_sel.alloc[a].enable
          && table_sel.alloc[a].irc) begin
        mmse_pos = drv_sel.alloc[a].cov_base;
      end
    end
  end

  // Headers of covariance pushes
  always_comb begin
    cov_pick_hdr = '0;
    cov_pick_hdr.slot = intake_slot;
    cov_pick_hdr.epoch = intake_epoch;
    cov_pick_hdr.cov_pos = pick_pos[GIDX_W-1:0];
    cov_pick_hdr.run = GIDX_W'(1);
    cov_pick_hdr.ant_mask = alloc_sel.ant_mask;
    cov_pick_hdr.noise_var = alloc_sel.noise_var;
    cov_pick_hdr.det_floor = table_sel.det_floor;

    cov_skip_hdr = '0;
    cov_skip_hdr.slot = intake_slot;
    cov_skip_hdr.epoch = intake_epoch;
    cov_skip_hdr.cov_pos = list_ptr[GIDX_W-1:0];
    cov_skip_hdr.missing = 1'b1;
    cov_skip_hdr.run = skip_cov[GIDX_W-1:0];
  end

  // Queue the run of groups that an accepted granule skips. Groups still open at a close are
  // counted missing but never pushed, because every group of a slot is listed ahead of its
  // granules, so open groups at a close mean that no granule of the intake was accepted and
  // none can use them. A close therefore never adds to the run queue, and each run comes
  // with a judgment that passed run_room.
  assign cov_run_req = (pick == PICK_ACCEPT) && !pick_cov && (skip_cov != '0);

  // Keep entries of enabled antennas and used layers
  assign keep_mask = in_granule ? gran_mask : alloc_sel.ant_mask;
  assign keep_layers = in_granule ? gran_hdr.layers : alloc_sel.layers;

  always_comb begin
    for (int ant = 0; ant < NANT; ant++) begin
      for (int layer = 0; layer < NLAYER; layer++) begin
        keep_all[ant*NLAYER+layer] = keep_mask[ant] && (LAYER_W'(layer) < keep_layers);
      end
    end
    keep_beat = keep_all[BEAT_LANES*gran_pos+:BEAT_LANES];
  end

  // Front register. A held beat can be taken while tready is low for a later-slot first beat
  // on the input, so empty the register then or the beat would be judged again.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      front_valid <= 1'b0;
    end else if (s_axis_est_tready) begin
      front_valid <= s_axis_est_tvalid;
    end else if (front_take) begin
      front_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (s_axis_est_tready && s_axis_est_tvalid) begin
      front_data <= s_axis_est_tdata;
      front_last <= s_axis_est_tlast;
      front_user <= dn_est_user_t'(s_axis_est_tuser);
    end
  end

  // Keep the totals of the slot that becomes previous
  always_ff @(posedge clk) begin
    if (cfg_bus.boundary) begin
      prev_gran_total <= cfg_bus.previous_drv.gran_total;
      prev_cov_total  <= cfg_bus.previous_drv.cov_total;
    end
  end

  // Intake state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      intake_open <= 1'b0;
      intake_prev <= 1'b0;
      intake_slot <= '0;
      intake_epoch <= '0;
      list_ptr <= '0;
      list_total <= '0;
      accepted_count <= '0;
      budget_q <= '0;
      idle_timer <= '0;
      timer_armed <= 1'b0;
      cur_waiting <= 1'b0;
      prev_waiting <= 1'b0;
      cov_total <= '0;
    end else begin
      // Age the slot contexts. The slot unit has already moved cur and prev when
      // boundary is high, so an intake of the current slot becomes the previous
      // one here and an intake of the previous slot expires.
      if (cfg_bus.boundary) begin
        cur_waiting  <= 1'b1;
        prev_waiting <= cur_waiting && !waiting_expired;
        intake_prev  <= 1'b1;
      end

      // Open an intake
      if (open_now) begin
        intake_open <= 1'b1;
        intake_prev <= open_prev;
        intake_slot <= open_prev ? cfg_bus.prev.slot : cfg_bus.cur.slot;
        intake_epoch <= open_prev ? cfg_bus.prev.epoch : cfg_bus.cur.epoch;
        list_ptr <= '0;
        list_total <= open_prev
            ? cfg_bus.previous_drv.gran_total + LIST_W'(cfg_bus.previous_drv.cov_total)
            : cfg_bus.active_drv.gran_total + LIST_W'(cfg_bus.active_drv.cov_total);
        cov_total <= LIST_W'(open_prev ? cfg_bus.previous_drv.cov_total
            : cfg_bus.active_drv.cov_total);
        accepted_count <= '0;
        budget_q <= open_prev ? cfg_bus.previous.budget : cfg_bus.active.budget;
        timer_armed <= 1'b0;
        if (open_prev) begin
          prev_waiting <= 1'b0;
        end else begin
          cur_waiting <= 1'b0;
        end
      end

      // Close it
      if (close_now || abort_bus.start) begin
        intake_open <= 1'b0;
      end

      // Never open an aborted slot. A slot whose boundary came with the abort request
      // shows its boundary now and is not aborted.
      if (abort_bus.start) begin
        prev_waiting <= 1'b0;
        if (!cfg_bus.boundary) begin
          cur_waiting <= 1'b0;
        end
      end

      // Move the list pointer
      if (pick == PICK_ACCEPT) begin
        list_ptr <= pick_pos;
      end
      if (gran_done || cov_done) begin
        list_ptr <= (in_granule ? gran_gidx : pick_pos) + 1'b1;
      end
      if (gran_done) begin
        accepted_count <= accepted_count + 1'b1;
      end

      // Time the gap after the last accepted beat
      if (beat_accept) begin
        idle_timer  <= '0;
        timer_armed <= 1'b1;
      end else if (timer_armed && !idle_timer[TIMER_W-1]) begin
        idle_timer <= idle_timer + 1'b1;
      end
    end
  end

  // Granule state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_granule <= 1'b0;
      gran_accept <= 1'b0;
      gran_cov <= 1'b0;
      beat_idx <= '0;
    end else begin
      if (front_take) begin
        in_granule <= !front_last;
        beat_idx   <= pos + 1'b1;
        if (!in_granule) begin
          gran_cov <= pick_cov;
          gran_accept <= (pick == PICK_ACCEPT) && !gran_bad;
        end else if (gran_bad) begin
          gran_accept <= 1'b0;
        end
      end
      if (gran_abort || abort_bus.start) begin
        gran_accept <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pick == PICK_ACCEPT) begin
      gran_gidx <= pick_pos;
      gran_mask <= alloc_sel.ant_mask;
      gran_hdr  <= pick_hdr;
    end
  end

  // Reserve store space per granule. A dropped granule frees its space one
  // cycle late, after its last written beat has reached the H store.
  // Empty both stores with the clear of the units that read them
  always_ff @(posedge clk) begin
    if (!rst_n || abort_bus.start) begin
      gs_used <= '0;
      hs_used <= '0;
      hs_slot <= '0;
    end else begin
      gs_used <= gs_used + 2'((pick == PICK_ACCEPT) && !pick_cov) - 2'(mid_release)
          - 2'(gstore_bus.take);
      hs_used <= hs_used + HS_COUNT_W'((pick == PICK_ACCEPT) && !pick_cov)
          - HS_COUNT_W'(mid_release)
          - HS_COUNT_W'(hstore_bus.rel);
      if (gran_done) begin
        hs_slot <= (hs_slot == HS_SLOT_W'(HS_DEPTH - 1)) ? '0 : hs_slot + 1'b1;
      end
    end
  end

  // Stage the beat toward the stores
  always_ff @(posedge clk) begin
    if (!rst_n || abort_bus.start) begin
      mid_valid <= 1'b0;
      mid_cov_valid <= 1'b0;
      mid_cov_drop <= 1'b0;
      mid_push <= 1'b0;
      mid_release <= 1'b0;
    end else begin
      mid_valid <= beat_accept && !gran_bad && !entry_cov;
      mid_cov_valid <= beat_accept && !gran_bad && entry_cov;
      mid_cov_drop <= (gran_bad || gran_abort) && entry_cov;
      mid_push <= gran_done;
      mid_release <= (gran_bad || gran_abort) && !entry_cov;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_accept) begin
      mid_first <= !in_granule;
      mid_beat <= gran_pos;
      mid_cov_beat <= CBEAT_W'(pos);
      mid_slot <= hs_slot;
      mid_data <= front_data;
      mid_keep <= keep_beat;
      mid_hdr <= in_granule ? gran_hdr : pick_hdr;
    end
  end

  // Zero entries outside the mask
  always_comb begin
    for (int lane = 0; lane < BEAT_LANES; lane++) begin
      mid_masked[CPLX_W*lane+:CPLX_W] = mid_keep[lane] ? mid_data[CPLX_W*lane+:CPLX_W] : '0;
    end
  end

  dn_hin_gstore #(
      .NANT  (NANT),
      .NLAYER(NLAYER)
  ) u_gstore (
      .clk(clk),
      .rst_n(rst_n && !abort_bus.start),
      .wr_en(mid_valid),
      .wr_first(mid_first),
      .wr_beat(mid_beat),
      .wr_data(mid_masked),
      .push(mid_push),
      .push_hdr(mid_hdr),
      .gstore_bus(gstore_bus)
  );

  dn_hin_cov #(
      .NANT   (NANT),
      .NRB_MAX(NRB_MAX)
  ) u_cov (
      .clk(clk),
      .rst_n(rst_n && !abort_bus.start),
      .room_plain(cov_room_plain),
      .room_skip(cov_room_skip),
      .run_room(cov_run_room),
      .accept(cov_accept),
      .accept_skip(pick_skip),
      .accept_hdr(cov_pick_hdr),
      .skip_hdr(cov_skip_hdr),
      .done(cov_done),
      .drop(mid_cov_drop),
      .beat_valid(mid_cov_valid),
      .beat_idx(mid_cov_beat),
      .beat_data(mid_data),
      .run_req(cov_run_req),
      .run_hdr(cov_skip_hdr),
      .cov_bus(cov_bus)
  );

  // Write the H store, leaving IRC granules to the whitening unit
  always_ff @(posedge clk) begin
    if (!rst_n || abort_bus.start) begin
      hstore_bus.wr_en <= 1'b0;
    end else begin
      hstore_bus.wr_en <= mid_valid && !mid_hdr.irc;
    end
  end

  always_ff @(posedge clk) begin
    if (mid_valid) begin
      hstore_bus.wr_slot <= mid_slot;
      hstore_bus.wr_beat <= mid_beat;
      hstore_bus.wr_data <= mid_masked;
    end
  end

  // Report close and events
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      close_bus.valid <= 1'b0;
      stat_bus.ev_gran_accepted <= 1'b0;
      stat_bus.ev_gran_old <= 1'b0;
      stat_bus.ev_gran_order <= 1'b0;
      stat_bus.ev_gran_epoch <= 1'b0;
      stat_bus.ev_gran_aborted <= 1'b0;
      stat_bus.ev_gran_missing <= '0;
      stat_bus.ev_cov_accepted <= 1'b0;
      stat_bus.ev_cov_dropped <= 1'b0;
      stat_bus.ev_cov_missing <= '0;
    end else begin
      close_bus.valid <= close_now;
      stat_bus.ev_gran_accepted <= gran_done;
      stat_bus.ev_gran_old <= ((pick == PICK_OLD) && !pick_cov) || (gran_abort && !gran_cov);
      stat_bus.ev_gran_order <= ((pick == PICK_ORDER) && !pick_cov) || (gran_bad && !entry_cov);
      stat_bus.ev_gran_epoch <= (pick == PICK_EPOCH) && !pick_cov;
      stat_bus.ev_gran_aborted <= (pick == PICK_ABORTED)
          || (abort_bus.start && in_granule && gran_accept);
      stat_bus.ev_cov_accepted <= cov_done;
      stat_bus.ev_cov_dropped <= (pick_cov
          && ((pick == PICK_OLD) || (pick == PICK_ORDER) || (pick == PICK_EPOCH)))
          || (gran_abort && gran_cov) || (gran_bad && entry_cov);
      if (close_now) begin
        stat_bus.ev_gran_missing <= CTR_INC_W'(close_gran) + waiting_gran;
        stat_bus.ev_cov_missing  <= CTR_INC_W'(close_cov) + waiting_cov;
      end else if (pick == PICK_ACCEPT) begin
        stat_bus.ev_gran_missing <= CTR_INC_W'(skip_gran);
        stat_bus.ev_cov_missing  <= CTR_INC_W'(skip_cov);
      end else begin
        stat_bus.ev_gran_missing <= waiting_gran;
        stat_bus.ev_cov_missing  <= waiting_cov;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (close_now) begin
      close_bus.slot  <= intake_slot;
      close_bus.epoch <= intake_epoch;
      close_bus.count <= accepted_count;
      // Give the groups pushed to the covariance store for this intake, present or missing,
      // each of which the covariance inverter commits once to its ring. These are the groups
      // below list_ptr, and the close_cov groups left open are not pushed.
      close_bus.cov <= cov_total - close_cov;
    end
  end

endmodule
