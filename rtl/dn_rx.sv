// Sample ingress and symbol buffer

module dn_rx
  import dn_pkg::*;
#(
    parameter int NANT = 32,
    parameter int NRB_MAX = 273
) (
    input logic clk,
    input logic rst_n,

    input  logic                   s_axis_smp_tvalid,
    output logic                   s_axis_smp_tready,
    input  logic [  AXIS_IN_W-1:0] s_axis_smp_tdata,
    input  logic                   s_axis_smp_tlast,
    input  logic [SMP_TUSER_W-1:0] s_axis_smp_tuser,

    dn_cfg_if.user    cfg_bus,
    dn_bank_if.status bank_status,
    dn_re_if.rx       re_bus,
    dn_deadline_if.rx deadline_bus,
    dn_stat_if.rx     stat_bus,
    dn_abort_if.rx    abort_bus
);

  localparam int BEATS = smp_beats(NANT);
  localparam int BEAT_IDX_W = (BEATS > 1) ? $clog2(BEATS) : 1;
  localparam int RE_W = NANT * CPLX_W;
  localparam int DEPTH = NRB_MAX * SC_PER_PRB;
  localparam int BANK_DEPTH = DEPTH / 2;
  localparam int PTR_W = $clog2(DEPTH);
  localparam int CNT_W = $clog2(DEPTH + 1);
  localparam int OLD_W = $clog2(DEPTH + 2);
  localparam int ADDR_W = (BANK_DEPTH > 1) ? $clog2(BANK_DEPTH) : 1;
  localparam int TS_W = BUDGET_W + 4;
  localparam int AGE_BIT = BUDGET_W;
  localparam logic [PRB_W-1:0] PRB_TOP = '1;
  localparam logic [3:0] SC_TOP = 4'(SC_PER_PRB - 1);

  // Tags stored with every RE
  typedef struct packed {
    logic [TS_W-1:0] deadline;
    logic stale;
    logic [SLOT_W-1:0] slot;
    logic [EPOCH_W-1:0] epoch;
    logic [SYM_W-1:0] sym;
    logic [ALLOC_W-1:0] alloc;
    logic [GIDX_W-1:0] gidx;
    logic [LAYER_W-1:0] layers;
    logic [OSHIFT_W-1:0] out_shift;
    logic alloc_last;
    logic gen;
    logic [FLAG_W-1:0] flags;
  } rx_tag_t;

  // Per-allocation fields used by the tagging pipeline
  typedef struct packed {
    logic [LAYER_W-1:0] layers;
    logic [1:0] gran;
    logic [GIDX_W-1:0] gran_base;
    logic [PRB_W-1:0] prb_start;
    logic [PRB_W-1:0] prb_count;
  } rx_alloc_t;

  localparam int ENTRY_W = RE_W + $bits(rx_tag_t);

  initial begin
    assert (BEATS <= 2)
    else $fatal(1, "dn_rx supports at most two beats per RE");
  end

  // Count cycles for arrival stamps
  logic [TS_W-1:0] now_q;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
    end
  end

  // Accept beats while the buffer has room
  logic space_q;
  logic accept;
  dn_smp_user_t tuser_in;

  assign s_axis_smp_tready = rst_n && space_q;
  assign accept = s_axis_smp_tvalid && s_axis_smp_tready;
  assign tuser_in = dn_smp_user_t'(s_axis_smp_tuser);

  logic [BEAT_IDX_W-1:0] beat_q;
  logic sym_first_q;
  logic [3:0] sc_q;
  logic [PRB_W-1:0] prb_q;
  logic [TS_W-1:0] sym_ts_q;
  logic [TS_W-1:0] sym_age;
  logic sym_old_q;
  dn_smp_user_t user_q;

  logic first_beat;
  logic last_beat;
  logic re_done;
  dn_smp_user_t re_user;
  logic [TS_W-1:0] re_ts;
  logic re_stale;
  // Lanes past NANT in the last beat are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BEATS*AXIS_IN_W-1:0] re_beats;
  /* verilator lint_on UNUSEDSIGNAL */

  assign first_beat = (beat_q == '0);
  assign last_beat = (beat_q == BEAT_IDX_W'(BEATS - 1));
  assign re_done = accept && (last_beat || s_axis_smp_tlast);
  assign re_user = first_beat ? tuser_in : user_q;
  assign re_ts = (first_beat && sym_first_q) ? now_q : sym_ts_q;
  assign re_stale = !(first_beat && sym_first_q) && sym_old_q;

  // Mark a symbol begun more than a budget ago, so its deadline has passed whatever the stamps
  // read after they wrap
  assign sym_age = now_q - sym_ts_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sym_old_q <= 1'b0;
    end else if (accept && first_beat && sym_first_q) begin
      sym_old_q <= 1'b0;
    end else if (!sym_first_q && sym_age[AGE_BIT]) begin
      sym_old_q <= 1'b1;
    end
  end

  // Hold the earlier beats of a two-beat RE
  if (BEATS > 1) begin : g_two_beats
    logic [AXIS_IN_W-1:0] beat0_q;
    always_ff @(posedge clk) begin
      if (accept && first_beat) begin
        beat0_q <= s_axis_smp_tdata;
      end
    end
    assign re_beats = {s_axis_smp_tdata, beat0_q};
  end else begin : g_one_beat
    assign re_beats = s_axis_smp_tdata;
  end

  // Track the position within the symbol
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_q <= '0;
      sym_first_q <= 1'b1;
      sc_q <= '0;
      prb_q <= '0;
      sym_ts_q <= '0;
      user_q <= '0;
    end else if (accept) begin
      if (first_beat) begin
        user_q <= tuser_in;
      end
      if (first_beat && sym_first_q) begin
        sym_ts_q <= now_q;
        sym_first_q <= 1'b0;
      end
      if (s_axis_smp_tlast) begin
        beat_q <= '0;
        sym_first_q <= 1'b1;
        sc_q <= '0;
        prb_q <= '0;
      end else if (last_beat) begin
        beat_q <= '0;
        if (sc_q == SC_TOP) begin
          sc_q <= '0;
          if (prb_q != PRB_TOP) begin
            prb_q <= prb_q + 1'b1;
          end
        end else begin
          sc_q <= sc_q + 1'b1;
        end
      end else begin
        beat_q <= beat_q + 1'b1;
      end
    end
  end

  // Register the assembled RE
  logic t1_valid;
  logic t1_partial;
  logic t1_stale;
  logic [RE_W-1:0] t1_data;
  dn_smp_user_t t1_user;
  logic [PRB_W-1:0] t1_prb;
  logic [3:0] t1_sc;
  logic [TS_W-1:0] t1_ts;
  logic t1_sym_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      t1_valid <= 1'b0;
    end else begin
      t1_valid <= re_done;
    end
  end

  always_ff @(posedge clk) begin
    if (re_done) begin
      t1_partial <= !last_beat;
      t1_stale <= re_stale;
      t1_data <= last_beat ? re_beats[RE_W-1:0] : '0;
      t1_user <= re_user;
      t1_prb <= prb_q;
      t1_sc <= sc_q;
      t1_ts <= re_ts;
      t1_sym_last <= s_axis_smp_tlast;
    end
  end

  // Match the slot context and every allocation
  logic ctx_cur;
  logic ctx_prev;
  // Only the allocation fields, budget and output scale are read here
  /* verilator lint_off UNUSEDSIGNAL */
  dn_slot_cfg_t ctx_cfg;
  dn_slot_drv_t ctx_drv;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NALLOC-1:0] ctx_hit;
  rx_alloc_t [NALLOC-1:0] ctx_alloc;

  assign ctx_cur  = cfg_bus.cur.valid && (t1_user.slot == cfg_bus.cur.slot);
  assign ctx_prev = !ctx_cur && cfg_bus.prev.valid && (t1_user.slot == cfg_bus.prev.slot);
  assign ctx_cfg  = ctx_cur ? cfg_bus.active : cfg_bus.previous;
  assign ctx_drv  = ctx_cur ? cfg_bus.active_drv : cfg_bus.previous_drv;

  always_comb begin
    for (int a = 0; a < NALLOC; a++) begin
      ctx_alloc[a].layers = ctx_cfg.alloc[a].layers;
      ctx_alloc[a].gran = ctx_cfg.alloc[a].gran;
      ctx_alloc[a].gran_base = ctx_drv.alloc[a].gran_base;
      ctx_alloc[a].prb_start = ctx_cfg.alloc[a].prb_start;
      ctx_alloc[a].prb_count = ctx_cfg.alloc[a].prb_count;
      ctx_hit[a] = ctx_cfg.alloc[a].enable
          && (t1_prb >= ctx_cfg.alloc[a].prb_start)
          && ({1'b0, t1_prb} < ({1'b0, ctx_cfg.alloc[a].prb_start}
                                + {1'b0, ctx_cfg.alloc[a].prb_count}));
    end
  end

  logic t2_valid;
  logic t2_partial;
  logic t2_stale;
  logic t2_known;
  logic t2_aborted;
  logic t2_gen;
  logic [NALLOC-1:0] t2_hit;
  rx_alloc_t [NALLOC-1:0] t2_alloc;
  logic [EPOCH_W-1:0] t2_epoch;
  logic [OSHIFT_W-1:0] t2_out_shift;
  logic [BUDGET_W-1:0] t2_budget;
  logic [RE_W-1:0] t2_data;
  dn_smp_user_t t2_user;
  logic [PRB_W-1:0] t2_prb;
  logic [3:0] t2_sc;
  logic [TS_W-1:0] t2_ts;
  logic t2_sym_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      t2_valid <= 1'b0;
    end else begin
      t2_valid <= t1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (t1_valid) begin
      t2_partial <= t1_partial;
      t2_stale <= t1_stale;
      t2_known <= ctx_cur || ctx_prev;
      t2_aborted <= (ctx_cur && abort_bus.cur_aborted) || (ctx_prev && abort_bus.prev_aborted);
      t2_gen <= abort_bus.gen;
      t2_hit <= (ctx_cur || ctx_prev) ? ctx_hit : '0;
      t2_alloc <= ctx_alloc;
      t2_epoch <= ctx_cur ? cfg_bus.cur.epoch : (ctx_prev ? cfg_bus.prev.epoch : cfg_bus.cur.epoch);
      t2_out_shift <= ctx_cfg.out_shift;
      t2_budget <= ctx_cfg.budget;
      t2_data <= t1_data;
      t2_user <= t1_user;
      t2_prb <= t1_prb;
      t2_sc <= t1_sc;
      t2_ts <= t1_ts;
      t2_sym_last <= t1_sym_last;
    end
  end

  // Find the REs that will wait for weights
  logic [TS_W-1:0] t2_deadline;
  logic t2_wait;

  assign t2_deadline = t2_ts + TS_W'(t2_budget);
  assign t2_wait = t2_valid && !t2_partial && t2_known && (|t2_hit) && !t2_aborted
      && (t2_user.epoch == t2_epoch);

  // Select the covering allocation
  rx_alloc_t hit_alloc;
  logic [ALLOC_W-1:0] hit_index;

  always_comb begin
    hit_alloc = '0;
    hit_index = '0;
    for (int a = 0; a < NALLOC; a++) begin
      if (t2_hit[a]) begin
        hit_alloc = rx_alloc_t'(hit_alloc | t2_alloc[a]);
        hit_index = hit_index | ALLOC_W'(a);
      end
    end
  end

  logic t3_valid;
  logic t3_partial;
  logic t3_stale;
  logic t3_known;
  logic t3_aborted;
  logic t3_gen;
  logic t3_covered;
  logic [ALLOC_W-1:0] t3_alloc;
  logic [LAYER_W-1:0] t3_layers;
  logic [1:0] t3_gran;
  logic [GIDX_W-1:0] t3_gran_base;
  logic [PRB_W-1:0] t3_offset;
  logic t3_prb_last;
  logic [TS_W-1:0] t3_deadline;
  logic [EPOCH_W-1:0] t3_epoch;
  logic [OSHIFT_W-1:0] t3_out_shift;
  logic [RE_W-1:0] t3_data;
  dn_smp_user_t t3_user;
  logic t3_sc_last;
  logic t3_sym_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      t3_valid <= 1'b0;
    end else begin
      t3_valid <= t2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (t2_valid) begin
      t3_partial <= t2_partial;
      t3_stale <= t2_stale;
      t3_known <= t2_known;
      t3_aborted <= t2_aborted;
      t3_gen <= t2_gen;
      t3_covered <= |t2_hit;
      t3_alloc <= hit_index;
      t3_layers <= hit_alloc.layers;
      t3_gran <= hit_alloc.gran;
      t3_gran_base <= hit_alloc.gran_base;
      t3_offset <= t2_prb - hit_alloc.prb_start;
      t3_prb_last <= (t2_prb == hit_alloc.prb_start + hit_alloc.prb_count - 1'b1);
      t3_deadline <= t2_deadline;
      t3_epoch <= t2_epoch;
      t3_out_shift <= t2_out_shift;
      t3_data <= t2_data;
      t3_user <= t2_user;
      t3_sc_last <= (t2_sc == SC_TOP);
      t3_sym_last <= t2_sym_last;
    end
  end

  // Form the granule address, framing and flags
  logic t3_store;
  logic [GIDX_W-1:0] t3_gidx;
  rx_tag_t t3_tag;

  assign t3_store = !t3_known || t3_covered;
  assign t3_gidx  = t3_gran_base + (t3_offset >> t3_gran);

  always_comb begin
    t3_tag = '0;
    t3_tag.deadline = t3_deadline;
    t3_tag.stale = t3_stale;
    t3_tag.slot = t3_user.slot;
    t3_tag.epoch = t3_epoch;
    t3_tag.sym = t3_user.sym;
    t3_tag.alloc_last = t3_sym_last;
    t3_tag.gen = t3_gen;
    t3_tag.flags[FLAG_TRUNCATED] = t3_partial;
    if (!t3_known) begin
      t3_tag.flags[FLAG_UNKNOWN_SLOT] = 1'b1;
    end else begin
      t3_tag.alloc = t3_alloc;
      t3_tag.gidx = t3_gidx;
      t3_tag.layers = t3_layers;
      t3_tag.out_shift = t3_out_shift;
      t3_tag.alloc_last = t3_sym_last || (t3_prb_last && t3_sc_last);
      t3_tag.flags[FLAG_EPOCH_MISMATCH] = (t3_user.epoch != t3_epoch);
      t3_tag.flags[FLAG_ABORTED] = t3_aborted;
    end
  end

  logic t4_valid;
  logic t4_store;
  logic [ENTRY_W-1:0] t4_entry;
  logic t4_gen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      t4_valid <= 1'b0;
      t4_store <= 1'b0;
    end else begin
      t4_valid <= t3_valid;
      t4_store <= t3_valid && t3_store;
    end
  end

  always_ff @(posedge clk) begin
    if (t3_valid) begin
      t4_entry <= {t3_tag, t3_data};
      t4_gen   <= t3_gen;
    end
  end

  // Count REs that are not stored
  assign stat_bus.ev_re_uncovered = t4_valid && !t4_store;

  // Write every stored RE, read the next one as the head leaves
  logic wr_en;
  logic rd_go;
  logic head_pop;
  logic [PTR_W-1:0] wptr_q;
  logic [PTR_W-1:0] rptr_q;
  logic [CNT_W-1:0] ram_count_q;
  logic [CNT_W-1:0] held_q;
  logic [CNT_W-1:0] held_next;
  logic head_valid_q;
  logic head_bank_q;
  logic [1:0][ENTRY_W-1:0] bank_rdata;

  assign wr_en = t4_store;

  // Writes never wait, so a read of the bank being written waits one cycle
  assign rd_go = (ram_count_q != '0) && (!head_valid_q || head_pop)
      && !(wr_en && (wptr_q[0] == rptr_q[0]));

  // Interleave REs over two one-port banks by entry parity
  for (genvar b = 0; b < 2; b++) begin : g_bank
    logic bank_wr;
    logic bank_rd;
    logic [ADDR_W-1:0] bank_addr;

    assign bank_wr   = wr_en && (wptr_q[0] == 1'(b));
    assign bank_rd   = rd_go && (rptr_q[0] == 1'(b));
    assign bank_addr = bank_wr ? ADDR_W'(wptr_q >> 1) : ADDR_W'(rptr_q >> 1);

    dn_ram_1p #(
        .WIDTH(ENTRY_W),
        .DEPTH(BANK_DEPTH)
    ) u_ram (
        .clk(clk),
        .en(bank_wr || bank_rd),
        .we(bank_wr),
        .addr(bank_addr),
        .wdata(t4_entry),
        .rdata(bank_rdata[b])
    );
  end

  // Advance pointers and occupancy
  always_comb begin
    held_next = held_q;
    if (re_done) begin
      held_next = held_next + 1'b1;
    end
    if (t4_valid && !t4_store) begin
      held_next = held_next - 1'b1;
    end
    if (rd_go) begin
      held_next = held_next - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wptr_q <= '0;
      rptr_q <= '0;
      ram_count_q <= '0;
      held_q <= '0;
      space_q <= 1'b1;
      head_valid_q <= 1'b0;
      head_bank_q <= 1'b0;
    end else begin
      if (wr_en) begin
        wptr_q <= (wptr_q == PTR_W'(DEPTH - 1)) ? '0 : wptr_q + 1'b1;
      end
      if (rd_go) begin
        rptr_q <= (rptr_q == PTR_W'(DEPTH - 1)) ? '0 : rptr_q + 1'b1;
      end
      ram_count_q <= ram_count_q + CNT_W'(wr_en) - CNT_W'(rd_go);
      held_q <= held_next;
      space_q <= (held_next < CNT_W'(DEPTH));
      if (rd_go) begin
        head_valid_q <= 1'b1;
        head_bank_q  <= rptr_q[0];
      end else if (head_pop) begin
        head_valid_q <= 1'b0;
      end
    end
  end

  // Count the stored REs written before each of the last two age ticks, one tick every 2^16
  // cycles. An RE counted at the older tick has waited more than a budget.
  logic age_tick;
  logic [CNT_W-1:0] stored_next;
  logic [CNT_W-1:0] aged_a_q;
  logic [CNT_W-1:0] aged_b_q;
  logic [CNT_W-1:0] aged_a_next;
  logic [CNT_W-1:0] aged_b_next;
  logic head_aged;

  assign age_tick = (now_q[AGE_BIT-1:0] == '0);
  assign stored_next = ram_count_q + CNT_W'(head_valid_q) + CNT_W'(wr_en) - CNT_W'(head_pop);
  assign aged_a_next = aged_a_q - CNT_W'(head_pop && (aged_a_q != '0));
  assign aged_b_next = aged_b_q - CNT_W'(head_pop && (aged_b_q != '0));
  assign head_aged = (aged_b_q != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aged_a_q <= '0;
      aged_b_q <= '0;
    end else if (age_tick) begin
      aged_a_q <= stored_next;
      aged_b_q <= aged_a_next;
    end else begin
      aged_a_q <= aged_a_next;
      aged_b_q <= aged_b_next;
    end
  end

  // Count the stored REs tagged before each of the last two boundaries, with the REs still
  // in the tagging stages. A head counted at the older boundary is of an expired slot, so it
  // matches no bank even when a later slot with its number has one.
  logic [CNT_W-1:0] tagged_next;
  logic [CNT_W-1:0] bound_a_q;
  logic [CNT_W-1:0] bound_b_q;
  logic [CNT_W-1:0] bound_a_next;
  logic [CNT_W-1:0] bound_b_next;
  logic head_expired;

  assign tagged_next = stored_next + CNT_W'(t3_valid && t3_store)
      + CNT_W'(t2_valid && (!t2_known || (|t2_hit)));
  assign bound_a_next = bound_a_q - CNT_W'(head_pop && (bound_a_q != '0));
  assign bound_b_next = bound_b_q - CNT_W'(head_pop && (bound_b_q != '0));
  assign head_expired = (bound_b_q != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bound_a_q <= '0;
      bound_b_q <= '0;
    end else if (cfg_bus.boundary) begin
      bound_a_q <= tagged_next;
      bound_b_q <= bound_a_next;
    end else begin
      bound_a_q <= bound_a_next;
      bound_b_q <= bound_b_next;
    end
  end

  rx_tag_t head_tag;
  logic [RE_W-1:0] head_data;
  logic head_old;
  logic head_aborted;
  logic [BEAT_IDX_W-1:0] head_beat_q;
  logic head_zeroed;
  logic [1:0] bank_avail;
  logic head_avail;
  logic [TS_W-1:0] late_diff;
  logic head_overdue;
  logic head_late_sym;
  logic head_late;
  logic head_go;
  logic [FLAG_W-1:0] head_flags;

  logic open_q;
  logic open_hold;
  logic [FLAG_W-1:0] open_flags_q;
  logic open_bank_q;

  logic late_valid_q;
  logic [SLOT_W-1:0] late_slot_q;
  logic [SYM_W-1:0] late_sym_q;
  logic [TS_W-1:0] late_deadline_q;
  logic [SLOT_W-1:0] late_age;

  // Read the head RE from the output register of its bank
  assign {head_tag, head_data} = bank_rdata[head_bank_q];
  assign head_zeroed = head_tag.flags[FLAG_UNKNOWN_SLOT] || head_tag.flags[FLAG_EPOCH_MISMATCH]
      || head_tag.flags[FLAG_TRUNCATED];

  // A known RE tagged before the latest abort, or tagged with an aborted slot, leaves at once
  assign head_old = (head_tag.gen != abort_bus.gen);
  assign head_aborted = !head_tag.flags[FLAG_UNKNOWN_SLOT]
      && (head_old || head_tag.flags[FLAG_ABORTED]);

  // Match the head against both weight banks
  for (genvar b = 0; b < 2; b++) begin : g_avail
    assign bank_avail[b] = ((bank_status.state[b] == BANK_READY)
                            || (bank_status.state[b] == BANK_READ))
        && !bank_status.expired[b] && !head_expired
        && (bank_status.slot[b] == head_tag.slot)
        && (bank_status.epoch[b] == head_tag.epoch);
  end
  assign head_avail = |bank_avail;

  // Compare deadlines modulo the stamp width only for a head stored less than two age ticks
  // ago from a symbol begun less than a budget before it. Any older head is past its deadline.
  assign late_diff = now_q - head_tag.deadline;
  assign head_overdue = head_tag.stale || head_aged || !late_diff[TS_W-1];

  assign late_age = cfg_bus.cur.slot - late_slot_q;
  assign head_late_sym = late_valid_q && (late_slot_q == head_tag.slot)
      && (late_sym_q == head_tag.sym) && (late_deadline_q == head_tag.deadline);
  assign head_late = !head_zeroed && !head_aborted
      && (head_late_sym || (!head_avail && head_overdue));
  assign head_go = head_valid_q && (head_zeroed || head_aborted || head_avail || head_late);

  always_comb begin
    head_flags = head_tag.flags;
    if (head_aborted) begin
      head_flags = '0;
      head_flags[FLAG_EPOCH_MISMATCH] = head_tag.flags[FLAG_EPOCH_MISMATCH];
      head_flags[FLAG_ABORTED] = 1'b1;
    end else if (head_late) begin
      head_flags[FLAG_LATE] = 1'b1;
    end
  end

  // Drive the RE beats, holding the release decision until the last beat leaves. An abort
  // takes the decision back while the first beat is still offered, because the equalizer
  // zeroes only the REs it had started.
  assign open_hold = open_q && !(abort_bus.start && (head_beat_q == '0));
  assign re_bus.valid = open_q || head_go;
  assign re_bus.flags = open_hold ? open_flags_q : head_flags;
  assign re_bus.bank = open_hold ? open_bank_q : !bank_avail[0];
  assign re_bus.beat = head_beat_q;
  assign re_bus.re_last = (head_beat_q == BEAT_IDX_W'(BEATS - 1));
  assign re_bus.slot = head_tag.slot;
  assign re_bus.epoch = head_tag.epoch;
  assign re_bus.sym = head_tag.sym;
  assign re_bus.alloc = head_tag.alloc;
  assign re_bus.gidx = head_tag.gidx;
  assign re_bus.layers = head_tag.layers;
  assign re_bus.out_shift = head_tag.out_shift;
  assign re_bus.alloc_last = head_tag.alloc_last;

  if (BEATS > 1) begin : g_head_two
    logic [2*AXIS_IN_W-1:0] head_wide;
    assign head_wide = (2 * AXIS_IN_W)'(head_data);
    assign re_bus.data = head_beat_q[0] ? head_wide[AXIS_IN_W+:AXIS_IN_W] : head_wide[0+:AXIS_IN_W];
  end else begin : g_head_one
    assign re_bus.data = AXIS_IN_W'(head_data);
  end

  assign head_pop = re_bus.valid && re_bus.ready && re_bus.re_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_beat_q <= '0;
      open_q <= 1'b0;
      open_flags_q <= '0;
      open_bank_q <= 1'b0;
      late_valid_q <= 1'b0;
      late_slot_q <= '0;
      late_sym_q <= '0;
      late_deadline_q <= '0;
    end else begin
      if (re_bus.valid && re_bus.ready) begin
        head_beat_q <= re_bus.re_last ? '0 : head_beat_q + 1'b1;
      end
      if (!open_hold) begin
        open_flags_q <= head_flags;
        open_bank_q  <= !bank_avail[0];
      end
      if (re_bus.valid) begin
        open_q <= !(re_bus.ready && re_bus.re_last);
      end
      // Mark the symbol late at its deadline even while the output stalls, so a bank that
      // turns up later does not decide the outcome. Drop the mark once its slot expires, so
      // a later slot with the same number, symbol and stamp is not taken for it.
      if (!open_q && head_valid_q && head_late && !head_aborted && !head_expired) begin
        late_valid_q <= 1'b1;
        late_slot_q <= head_tag.slot;
        late_sym_q <= head_tag.sym;
        late_deadline_q <= head_tag.deadline;
      end else if (late_age > SLOT_W'(1)) begin
        late_valid_q <= 1'b0;
      end
    end
  end

  // Keep the deadline of the first waiting RE of each slot context. While the intake of a
  // slot is open its waiting REs can leave only late, so the first one stays the oldest.
  localparam int NREC = deadline_bus.SLOTS;

  logic [NREC-1:0] rec_valid_q;
  logic [NREC-1:0][SLOT_W-1:0] rec_slot_q;
  logic [NREC-1:0][TS_W-1:0] rec_deadline_q;
  logic [NREC-1:0] rec_urgent_q;
  logic [NREC-1:0] rec_stale;
  logic [NREC-1:0] rec_hit;
  logic [NREC-1:0] rec_alloc;
  logic [NREC-1:0][TS_W-1:0] rec_lead_diff;
  logic [TS_W-1:0] new_lead_diff;

  // Drop a record once its slot is neither context
  always_comb begin
    for (int r = 0; r < NREC; r++) begin
      rec_stale[r] = !((cfg_bus.cur.valid && (cfg_bus.cur.slot == rec_slot_q[r]))
                       || (cfg_bus.prev.valid && (cfg_bus.prev.slot == rec_slot_q[r])));
      rec_hit[r] = rec_valid_q[r] && !rec_stale[r] && (rec_slot_q[r] == t2_user.slot);
      rec_lead_diff[r] = now_q + TS_W'(cfg_bus.intake_lead) - rec_deadline_q[r];
    end
  end

  // Take the first free record for a slot without one
  always_comb begin
    rec_alloc = '0;
    if (t2_wait && !(|rec_hit)) begin
      for (int r = NREC - 1; r >= 0; r--) begin
        if (!rec_valid_q[r] || rec_stale[r]) begin
          rec_alloc = '0;
          rec_alloc[r] = 1'b1;
        end
      end
    end
  end

  assign new_lead_diff = now_q + TS_W'(cfg_bus.intake_lead) - t2_deadline;

  // Compare within the stamp range and hold the result, so a record never wraps back
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rec_valid_q <= '0;
      rec_urgent_q <= '0;
      rec_slot_q <= '0;
      rec_deadline_q <= '0;
    end else begin
      for (int r = 0; r < NREC; r++) begin
        if (rec_alloc[r]) begin
          rec_valid_q[r] <= 1'b1;
          rec_urgent_q[r] <= t2_stale || !new_lead_diff[TS_W-1];
          rec_slot_q[r] <= t2_user.slot;
          rec_deadline_q[r] <= t2_deadline;
        end else if (rec_stale[r]) begin
          rec_valid_q[r]  <= 1'b0;
          rec_urgent_q[r] <= 1'b0;
        end else if (rec_valid_q[r] && !rec_lead_diff[r][TS_W-1]) begin
          rec_urgent_q[r] <= 1'b1;
        end
      end
    end
  end

  // Warn the estimate intake before a waiting symbol goes late
  assign deadline_bus.urgent = rec_valid_q & rec_urgent_q;
  assign deadline_bus.slot   = rec_slot_q;

  // Count the REs tagged before the abort that have not left. An RE still in the first
  // pipeline stage at the start is tagged with the aborted contexts, so it is not counted.
  logic [OLD_W-1:0] old_q;
  logic [1:0] old_leave;

  assign old_leave[0] = t4_valid && !t4_store && (t4_gen != abort_bus.gen);
  assign old_leave[1] = head_pop && head_old;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      old_q <= '0;
    end else if (abort_bus.start) begin
      old_q <= OLD_W'(held_q) - OLD_W'(t1_valid) + OLD_W'(head_valid_q) - OLD_W'(old_leave[0])
          - OLD_W'(old_leave[1]);
    end else begin
      old_q <= old_q - OLD_W'(old_leave[0]) - OLD_W'(old_leave[1]);
    end
  end

  assign abort_bus.rx_old = (old_q != '0);

endmodule
