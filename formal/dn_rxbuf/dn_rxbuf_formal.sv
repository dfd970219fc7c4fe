// Symbol buffer formal harness

module dn_rxbuf_formal
  import dn_pkg::*;
#(
    parameter int NANT = 32,
    parameter int LEAVE_BOUND = 4 + smp_beats(NANT),
    parameter int BUDGET = 2
) (
    input logic clk,
    input logic rst_n,
    input logic smp_valid,
    input logic smp_last,
    input logic smp_known,
    input logic smp_epoch_ok,
    input logic track_pick,
    input logic [1:0][1:0] bank_state,
    input logic [1:0] bank_match,
    input logic [1:0] bank_expired,
    input logic abort_start,
    input logic abort_gen,
    input logic abort_cur,
    input logic re_ready
);

  // One PRB keeps the buffer at 12 REs, the least that dn_rx builds
  localparam int NRB_MAX = 1;
  localparam int DEPTH = NRB_MAX * SC_PER_PRB;
  localparam int BEATS = smp_beats(NANT);
  localparam int BEAT_IDX_W = (BEATS > 1) ? $clog2(BEATS) : 1;
  localparam int PTR_W = $clog2(DEPTH);
  localparam int CNT_W = $clog2(DEPTH + 1);
  localparam int FLIGHT_W = $clog2(DEPTH + 2);
  localparam int STAMP_W = BUDGET_W + 4;
  localparam int TICK_W = BUDGET_W;
  localparam int AGE_W = BUDGET_W + 1;
  localparam int SINCE_W = BUDGET_W + 2;
  localparam logic [AGE_W-1:0] AGE_OLD = AGE_W'(2 ** TICK_W + 1);
  localparam int STORE_SINCE = 2 ** TICK_W + 8;
  localparam int RE_W = NANT * CPLX_W;

  // Bit positions in a stored entry, checked against the head tag below
  localparam int SYM_POS = RE_W + FLAG_W + 2 + OSHIFT_W + LAYER_W + GIDX_W + ALLOC_W;
  localparam int STALE_POS = SYM_POS + SYM_W + EPOCH_W + SLOT_W;
  localparam int DEADLINE_POS = STALE_POS + 1;
  localparam int MARKS = BEATS * BEATS;
  localparam logic [SLOT_W-1:0] SLOT = 8'd5;
  localparam logic [EPOCH_W-1:0] EPOCH = 4'd3;

  // Marker bits of a whole RE, bit b of beat b
  function automatic logic [MARKS-1:0] beat_marks();
    logic [MARKS-1:0] marks = '0;
    for (int b = 0; b < BEATS; b++) begin
      marks[b*BEATS+b] = 1'b1;
    end
    return marks;
  endfunction

  typedef enum logic [1:0] {
    TRACK_IDLE,
    TRACK_HELD,
    TRACK_GONE
  } track_state_t;

  dn_cfg_if cfg_bus ();
  dn_stat_if stat_bus ();
  dn_deadline_if deadline_bus ();
  dn_abort_if abort_bus ();
  dn_re_if #(.NANT(NANT)) re_bus ();
  dn_bank_if #(
      .NANT(2),
      .NLAYER(2),
      .EQ_ANT_PER_CYCLE(2)
  ) bank_bus ();

  logic s_tready;
  logic [AXIS_IN_W-1:0] s_tdata;
  dn_smp_user_t s_user;

  // Drive one known slot with one allocation over the only PRB
  always_comb begin
    cfg_bus.active = '0;
    cfg_bus.active.nrb = PRB_W'(NRB_MAX);
    cfg_bus.active.budget = BUDGET_W'(BUDGET);
    cfg_bus.active.alloc[0].enable = 1'b1;
    cfg_bus.active.alloc[0].prb_count = PRB_W'(1);
    cfg_bus.active.alloc[0].layers = LAYER_W'(1);
    cfg_bus.previous = '0;
    cfg_bus.active_drv = '0;
    cfg_bus.previous_drv = '0;
    cfg_bus.intake_lead = '0;
    cfg_bus.cur.valid = 1'b1;
    cfg_bus.cur.slot = SLOT;
    cfg_bus.cur.epoch = EPOCH;
    cfg_bus.prev = '0;
    cfg_bus.boundary = 1'b0;
    abort_bus.start = abort_start;
    abort_bus.gen = abort_gen;
    abort_bus.cur_aborted = abort_cur;
    abort_bus.prev_aborted = 1'b0;
    for (int b = 0; b < 2; b++) begin
      bank_bus.state[b] = bank_state[b];
      bank_bus.slot[b] = bank_match[b] ? SLOT : SLOT + 8'd1;
      bank_bus.epoch[b] = EPOCH;
      bank_bus.expired[b] = bank_expired[b];
    end
    re_bus.ready = re_ready;
  end

  dn_rx #(
      .NANT(NANT),
      .NRB_MAX(NRB_MAX)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_smp_tvalid(smp_valid),
      .s_axis_smp_tready(s_tready),
      .s_axis_smp_tdata(s_tdata),
      .s_axis_smp_tlast(smp_last),
      .s_axis_smp_tuser(SMP_TUSER_W'(s_user)),
      .cfg_bus(cfg_bus.user),
      .bank_status(bank_bus.status),
      .re_bus(re_bus.rx),
      .deadline_bus(deadline_bus.rx),
      .stat_bus(stat_bus.rx),
      .abort_bus(abort_bus.rx)
  );

  // Input side
  logic started_q = 1'b0;
  logic [BEAT_IDX_W-1:0] in_beat_q;
  logic [3:0] sym_res_q;
  logic sym_first_q;
  logic [AGE_W-1:0] sym_age_q;
  logic [TICK_W-1:0] tick_q;
  logic accept;
  logic in_last_beat;
  logic in_done;

  assign accept = smp_valid && s_tready;
  assign in_last_beat = (in_beat_q == BEAT_IDX_W'(BEATS - 1));
  assign in_done = accept && (in_last_beat || smp_last);

  // Tracked RE and the REs ahead of it
  track_state_t track_q;
  logic track_open_q;
  logic track_full_q;
  logic [FLIGHT_W-1:0] ahead_q;
  logic [SINCE_W-1:0] track_since_q;
  logic track_known_q;
  logic track_stale_q;
  logic [1:0] track_ticks_q;
  logic [STAMP_W-1:0] track_stamp;
  logic [STAMP_W-1:0] track_deadline;
  logic track_stored;
  logic [TICK_W-1:0] tick_last;
  logic track_start;
  logic track_mark;
  logic track_front;

  assign track_start = (track_q == TRACK_IDLE) && track_pick && (in_beat_q == '0);
  assign track_mark  = track_start || track_open_q;
  assign track_front = (track_q == TRACK_HELD) && (ahead_q == '0);

  // Mark the tracked RE in its tag and in bit b of beat b
  always_comb begin
    s_tdata = '0;
    for (int b = 0; b < BEATS; b++) begin
      s_tdata[b] = track_mark && (in_beat_q == BEAT_IDX_W'(b));
    end
    s_user = '0;
    s_user.slot = smp_known ? SLOT : SLOT + 8'd2;
    s_user.epoch = smp_epoch_ok ? EPOCH : EPOCH + 4'd1;
    s_user.sym = SYM_W'(track_mark);
  end

  // Output side
  logic [FLIGHT_W-1:0] flight_q;
  logic [BEAT_IDX_W-1:0] out_beat_q;
  logic [3:0] wait_q;
  logic beat_out;
  logic leave;
  logic track_due;

  assign beat_out = re_bus.valid && re_bus.ready;
  assign leave = beat_out && re_bus.re_last;
  assign track_due = track_front && !track_open_q && (track_since_q >= SINCE_W'(BUDGET));

  // An RE of an unknown slot is stamped without the budget and leaves at once
  assign track_stamp = u_dut.now_q - STAMP_W'(track_since_q);
  assign track_deadline = track_stamp + (track_known_q ? STAMP_W'(BUDGET) : '0);

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    if (!rst_n) begin
      tick_q <= '0;
      in_beat_q <= '0;
      sym_res_q <= '0;
      sym_first_q <= 1'b1;
      sym_age_q <= '0;
      track_q <= TRACK_IDLE;
      track_open_q <= 1'b0;
      track_full_q <= 1'b0;
      ahead_q <= '0;
      track_since_q <= '0;
      track_known_q <= 1'b0;
      track_stale_q <= 1'b0;
      track_ticks_q <= '0;
      flight_q <= '0;
      out_beat_q <= '0;
      wait_q <= '0;
    end else begin
      tick_q <= tick_q + 1'b1;
      if (!sym_first_q && (sym_age_q != AGE_OLD)) begin
        sym_age_q <= sym_age_q + 1'b1;
      end
      if (track_since_q != '1) begin
        track_since_q <= track_since_q + 1'b1;
      end

      // Follow the beats and REs of the symbol
      if (accept) begin
        in_beat_q <= (in_last_beat || smp_last) ? '0 : in_beat_q + 1'b1;
        if ((in_beat_q == '0) && sym_first_q) begin
          sym_age_q <= AGE_W'(1);
        end
        if (in_beat_q == '0) begin
          sym_first_q <= 1'b0;
        end
        if (smp_last) begin
          sym_first_q <= 1'b1;
        end
      end
      if (in_done) begin
        sym_res_q <= smp_last ? '0 : sym_res_q + 1'b1;
      end

      // Count the REs between the end of their last beat and their last beat out
      flight_q <= flight_q + FLIGHT_W'(in_done) - FLIGHT_W'(leave);
      if (beat_out) begin
        out_beat_q <= re_bus.re_last ? '0 : out_beat_q + 1'b1;
      end

      // Pick the tracked RE on its first beat and count down the REs ahead of it
      if (accept && track_start) begin
        track_q <= TRACK_HELD;
        ahead_q <= flight_q - FLIGHT_W'(leave);
        track_since_q <= (sym_first_q ? '0 : SINCE_W'(sym_age_q)) + 1'b1;
        track_known_q <= smp_known;
        track_ticks_q <= '0;
      end else if (leave && (track_q == TRACK_HELD)) begin
        if (ahead_q == '0) begin
          track_q <= TRACK_GONE;
        end else begin
          ahead_q <= ahead_q - 1'b1;
        end
      end
      if (accept && track_mark) begin
        track_open_q  <= !(in_last_beat || smp_last);
        track_full_q  <= in_last_beat;
        track_stale_q <= !sym_first_q && (sym_age_q == AGE_OLD);
      end

      // Count the age ticks that find the tracked RE stored
      if ((tick_q == '0) && track_stored && (track_ticks_q != 2'd2)) begin
        track_ticks_q <= track_ticks_q + 1'b1;
      end

      // Count the cycles the tracked RE waits at the front past its deadline with the
      // output ready
      if (leave || !re_ready || !track_due) begin
        wait_q <= '0;
      end else if (wait_q != '1) begin
        wait_q <= wait_q + 1'b1;
      end
    end
  end

  // Follow the tracked RE through the tagging stages, the RAM and the output register
  logic [4:1] track_stage_q;
  logic track_ram_q;
  logic track_head_q;
  logic [PTR_W-1:0] track_addr_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      track_stage_q <= '0;
      track_ram_q   <= 1'b0;
      track_head_q  <= 1'b0;
      track_addr_q  <= '0;
    end else begin
      track_stage_q <= {track_stage_q[3:1], in_done && track_mark};
      if (track_stage_q[4] && u_dut.wr_en) begin
        track_ram_q  <= 1'b1;
        track_addr_q <= u_dut.wptr_q;
      end
      if (track_ram_q && u_dut.rd_go && (u_dut.rptr_q == track_addr_q)) begin
        track_ram_q  <= 1'b0;
        track_head_q <= 1'b1;
      end
      if (track_head_q && leave) begin
        track_head_q <= 1'b0;
      end
    end
  end

  assign tick_last = tick_q - 1'b1;
  assign track_stored = (track_stage_q[4] && u_dut.wr_en) || track_ram_q
      || (track_head_q && !leave);

  // Count the wraps of the write pointer
  logic [1:0] wraps_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wraps_q <= '0;
    end else if (u_dut.wr_en && (u_dut.wptr_q == PTR_W'(DEPTH - 1)) && (wraps_q != '1)) begin
      wraps_q <= wraps_q + 1'b1;
    end
  end

  // Start in reset and keep a symbol within the carrier
  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
    if (smp_valid && (sym_res_q == 4'(DEPTH - 1)) && in_last_beat) begin
      assume (smp_last);
    end
  end

  // Occupancy the buffer reports
  logic [CNT_W:0] stage_count;
  logic [PTR_W:0] wptr_expect;
  logic [PTR_W:0] track_gap;
  logic [FLIGHT_W-1:0] ahead_t4;
  logic [FLIGHT_W-1:0] ahead_t3;
  logic [FLIGHT_W-1:0] ahead_t2;
  logic [FLIGHT_W-1:0] ahead_t1;
  logic [6:0] track_place;

  assign stage_count = (CNT_W + 1)'(u_dut.t1_valid) + (CNT_W + 1)'(u_dut.t2_valid)
      + (CNT_W + 1)'(u_dut.t3_valid) + (CNT_W + 1)'(u_dut.t4_valid);
  assign wptr_expect = (PTR_W + 1)'(u_dut.rptr_q) + (PTR_W + 1)'(u_dut.ram_count_q);
  assign track_gap = (track_addr_q >= u_dut.rptr_q)
      ? (PTR_W + 1)'(track_addr_q - u_dut.rptr_q)
      : (PTR_W + 1)'(track_addr_q) + (PTR_W + 1)'(DEPTH) - (PTR_W + 1)'(u_dut.rptr_q);
  assign ahead_t4 = FLIGHT_W'(u_dut.head_valid_q) + FLIGHT_W'(u_dut.ram_count_q);
  assign ahead_t3 = ahead_t4 + FLIGHT_W'(u_dut.t4_valid);
  assign ahead_t2 = ahead_t3 + FLIGHT_W'(u_dut.t3_valid);
  assign ahead_t1 = ahead_t2 + FLIGHT_W'(u_dut.t2_valid);
  assign track_place = {track_open_q, track_stage_q, track_ram_q, track_head_q};

  // Markers held in every place an RE can be
  logic [4:1] stage_valid;
  logic [4:1] stage_sym;
  logic [4:1][MARKS-1:0] stage_data;
  logic head_sym;
  logic [MARKS-1:0] head_data;
  logic [4:1] stage_ok;
  logic head_ok;
  logic [DEPTH-1:0] ram_ok;
  logic [DEPTH-1:0][STAMP_W-1:0] ram_deadline;
  logic [DEPTH-1:0] ram_stale;
  logic [MARKS-1:0] full_data;

  assign full_data = track_full_q ? beat_marks() : '0;
  assign stage_valid = {u_dut.t4_valid, u_dut.t3_valid, u_dut.t2_valid, u_dut.t1_valid};
  assign stage_sym = {
    u_dut.t4_entry[SYM_POS], u_dut.t3_user.sym[0], u_dut.t2_user.sym[0], u_dut.t1_user.sym[0]
  };
  assign head_sym = u_dut.head_tag.sym[0];

  always_comb begin
    for (int m = 0; m < MARKS; m++) begin
      stage_data[1][m] = u_dut.t1_data[(m/BEATS)*AXIS_IN_W+m%BEATS];
      stage_data[2][m] = u_dut.t2_data[(m/BEATS)*AXIS_IN_W+m%BEATS];
      stage_data[3][m] = u_dut.t3_data[(m/BEATS)*AXIS_IN_W+m%BEATS];
      stage_data[4][m] = u_dut.t4_entry[(m/BEATS)*AXIS_IN_W+m%BEATS];
      head_data[m] = u_dut.head_data[(m/BEATS)*AXIS_IN_W+m%BEATS];
    end
    for (int i = 1; i <= 4; i++) begin
      stage_ok[i] = !stage_valid[i] || ((stage_sym[i] == track_stage_q[i])
          && (stage_data[i] == (full_data & {MARKS{track_stage_q[i]}})));
    end
    head_ok = !u_dut.head_valid_q || ((head_sym == track_head_q)
        && (head_data == (full_data & {MARKS{track_head_q}})));
  end

  for (genvar a = 0; a < DEPTH; a++) begin : g_entry
    logic [PTR_W:0] gap;
    logic here;
    logic sym;
    logic [MARKS-1:0] data;

    assign gap = (PTR_W'(a) >= u_dut.rptr_q) ? (PTR_W + 1)'(PTR_W'(a) - u_dut.rptr_q)
        : (PTR_W + 1)'(a + DEPTH) - (PTR_W + 1)'(u_dut.rptr_q);
    assign here = track_ram_q && (track_addr_q == PTR_W'(a));
    assign sym = u_dut.g_bank[a%2].u_ram.mem[a/2][SYM_POS];
    assign ram_deadline[a] = u_dut.g_bank[a%2].u_ram.mem[a/2][DEADLINE_POS+:STAMP_W];
    assign ram_stale[a] = u_dut.g_bank[a%2].u_ram.mem[a/2][STALE_POS];
    for (genvar m = 0; m < MARKS; m++) begin : g_mark
      assign data[m] = u_dut.g_bank[a%2].u_ram.mem[a/2][(m/BEATS)*AXIS_IN_W+m%BEATS];
    end
    assign ram_ok[a] = (gap >= (PTR_W + 1)'(u_dut.ram_count_q))
        || ((sym == here) && (data == (full_data & {MARKS{here}})));
  end

  // Markers of a two-beat RE between its beats
  logic open_ok;

  if (BEATS > 1) begin : g_open
    assign open_ok = (!track_open_q || (in_beat_q != '0))
        && ((in_beat_q == '0) || ((u_dut.g_two_beats.beat0_q[BEATS-1:0] == BEATS'(track_open_q))
        && (u_dut.user_q.sym[0] == track_open_q)));
  end else begin : g_closed
    assign open_ok = !track_open_q;
  end

  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      // Every RE is covered, so none is consumed
      assert (!stat_bus.ev_re_uncovered);

      // Nothing is offered that did not arrive, and the beats of an RE leave in order
      assert (!re_bus.valid || (flight_q != '0));
      assert (!re_bus.valid || (re_bus.beat == out_beat_q));

      // The tracked RE leaves after exactly the REs ahead of it, once, and whole
      assert (!beat_out || (re_bus.sym[0] == track_front));
      assert (!beat_out || (re_bus.data[BEATS-1:0] == ((track_front && track_full_q)
          ? BEATS'(1) << out_beat_q : '0)));

      // Every RE that ended its beats is in a tagging stage, in the RAM or at the output
      assert ((CNT_W + 1)'(u_dut.held_q) == stage_count + (CNT_W + 1)'(u_dut.ram_count_q));
      assert (flight_q == FLIGHT_W'(u_dut.held_q) + FLIGHT_W'(u_dut.head_valid_q));
      assert (u_dut.held_q <= CNT_W'(DEPTH));
      assert (u_dut.space_q == (u_dut.held_q < CNT_W'(DEPTH)));
      assert (u_dut.rptr_q < PTR_W'(DEPTH));
      assert (u_dut.wptr_q == PTR_W'((wptr_expect >= (PTR_W + 1)'(DEPTH))
          ? wptr_expect - (PTR_W + 1)'(DEPTH) : wptr_expect));

      // Induction invariants: the symbol position and the coverage of every tagged RE
      assert ((u_dut.prb_q == '0) && (u_dut.sc_q == sym_res_q) && (sym_res_q <= 4'(DEPTH - 1)));
      assert (!u_dut.t1_valid || (u_dut.t1_prb == '0));
      assert (!u_dut.t2_valid || ((u_dut.t2_prb == '0) && (!u_dut.t2_known || u_dut.t2_hit[0])));
      assert (!u_dut.t3_valid || u_dut.t3_store);
      assert (u_dut.t4_store == u_dut.t4_valid);

      // Induction invariants: the output register and the beat being driven
      assert ((u_dut.beat_q == in_beat_q) && (in_beat_q <= BEAT_IDX_W'(BEATS - 1)));
      assert ((u_dut.head_beat_q == out_beat_q) && (out_beat_q <= BEAT_IDX_W'(BEATS - 1)));
      assert (u_dut.head_valid_q || !u_dut.open_q);
      assert ((out_beat_q == '0) || u_dut.open_q);

      // Induction invariants: where the tracked RE is and how many REs are ahead of it
      assert ((track_q == TRACK_HELD) == (track_place != '0));
      assert ((track_place & (track_place - 1'b1)) == '0);
      assert (!track_open_q || (ahead_q == flight_q));
      assert (!track_stage_q[1] || (u_dut.t1_valid && (ahead_q == ahead_t1)));
      assert (!track_stage_q[2] || (u_dut.t2_valid && (ahead_q == ahead_t2)));
      assert (!track_stage_q[3] || (u_dut.t3_valid && (ahead_q == ahead_t3)));
      assert (!track_stage_q[4] || (u_dut.t4_valid && (ahead_q == ahead_t4)));
      assert (track_addr_q < PTR_W'(DEPTH));
      assert (!track_ram_q || ((track_gap < (PTR_W + 1)'(u_dut.ram_count_q))
          && (ahead_q == FLIGHT_W'(u_dut.head_valid_q) + FLIGHT_W'(track_gap))));
      assert (!track_head_q || (u_dut.head_valid_q && (ahead_q == '0)));

      // Induction invariants: only the tracked RE carries the markers
      assert (u_dut.bank_rdata[u_dut.head_bank_q][SYM_POS] == head_sym);
      assert (open_ok);
      assert (&stage_ok);
      assert (&ram_ok);
      assert (head_ok);

      // The tracked RE leaves within the bound once at the front past its deadline
      assert (wait_q <= 4'(LEAVE_BOUND));

      // Induction invariants: the age of the symbol and the tick phase
      assert (u_dut.now_q[TICK_W-1:0] == tick_q);
      assert (u_dut.sym_first_q == sym_first_q);
      assert (sym_age_q <= AGE_OLD);
      assert (sym_first_q || ((u_dut.sym_old_q == (sym_age_q == AGE_OLD))
          && ((sym_age_q == AGE_OLD)
          || (u_dut.now_q - u_dut.sym_ts_q == STAMP_W'(sym_age_q)))));

      // Induction invariants: the stamps of the tracked RE
      assert (!track_open_q || (!sym_first_q && ((u_dut.user_q.slot == SLOT) == track_known_q)
          && ((sym_age_q == AGE_OLD) || (track_since_q == SINCE_W'(sym_age_q)))));
      assert (!track_stage_q[1] || (((u_dut.t1_user.slot == SLOT) == track_known_q)
          && (u_dut.t1_stale == track_stale_q)
          && (track_stale_q || (u_dut.t1_ts == track_stamp))));
      assert (!track_stage_q[2] || ((u_dut.t2_stale == track_stale_q)
          && (track_stale_q || (u_dut.t2_deadline == track_deadline))));
      assert (!track_stage_q[3] || ((u_dut.t3_stale == track_stale_q)
          && (track_stale_q || (u_dut.t3_deadline == track_deadline))));
      assert (!track_stage_q[4] || ((u_dut.t4_entry[STALE_POS] == track_stale_q)
          && (track_stale_q || (u_dut.t4_entry[DEADLINE_POS+:STAMP_W] == track_deadline))));
      assert (!track_ram_q || ((ram_stale[track_addr_q] == track_stale_q)
          && (track_stale_q || (track_since_q == '1)
          || (ram_deadline[track_addr_q] == track_deadline))));
      assert (!track_head_q || ((u_dut.head_tag.stale == track_stale_q)
          && (track_stale_q || (track_since_q == '1)
          || (u_dut.head_tag.deadline == track_deadline))));
      assert ({u_dut.bank_rdata[u_dut.head_bank_q][DEADLINE_POS+:STAMP_W],
               u_dut.bank_rdata[u_dut.head_bank_q][STALE_POS]}
          == {u_dut.head_tag.deadline, u_dut.head_tag.stale});

      // Induction invariants: a fresh RE is stored soon after its symbol began, and the
      // age ticks since then are counted in the aged REs
      for (int i = 1; i <= 4; i++) begin
        assert (!track_stage_q[i] || track_stale_q
            || (track_since_q <= SINCE_W'(AGE_OLD) + SINCE_W'(i - 1)));
      end
      assert (!(track_ram_q || track_head_q) || track_stale_q || (track_ticks_q == 2'd2)
          || (track_since_q <= SINCE_W'(STORE_SINCE) + SINCE_W'(tick_last)
              + {track_ticks_q[0], TICK_W'(0)}));
      assert ((u_dut.aged_b_q <= u_dut.aged_a_q)
          && (u_dut.aged_a_q <= u_dut.ram_count_q + CNT_W'(u_dut.head_valid_q)));
      assert (!(track_ram_q || track_head_q) || (track_ticks_q == '0)
          || (FLIGHT_W'(u_dut.aged_a_q) > ahead_q));
      assert (!(track_ram_q || track_head_q) || (track_ticks_q != 2'd2)
          || (FLIGHT_W'(u_dut.aged_b_q) > ahead_q));
      assert (track_ticks_q != 2'd3);
      assert ((track_q != TRACK_HELD) || track_ram_q || track_head_q || (track_ticks_q == '0));

      // The tracked RE at the output register past its deadline is overdue
      assert (!track_head_q || !track_due || u_dut.head_overdue);

      // Induction invariants: how long the tracked RE can have waited in each place
      assert ((wait_q == '0) || track_front);
      assert (!track_open_q || (wait_q == '0));
      assert (!track_stage_q[1] || (wait_q == '0));
      assert (!track_stage_q[2] || (wait_q <= 4'd1));
      assert (!track_stage_q[3] || (wait_q <= 4'd2));
      assert (!track_stage_q[4] || (wait_q <= 4'd3));
      assert (!track_ram_q || (wait_q <= 4'd4));
      assert (!track_head_q || (wait_q <= 4'd5 + 4'(out_beat_q)));

      // Induction invariant: the tracked RE at the front of the RAM is never held back by a
      // write to its bank, because the REs behind it alternate banks
      assert (!track_ram_q || (ahead_q != '0) || u_dut.ram_count_q[0]);

      // Reachability
      cover (!s_tready);
      cover (leave && re_bus.flags[FLAG_LATE]);
      cover (leave && track_front && !track_full_q);
      cover (leave && track_front && (flight_q == FLIGHT_W'(DEPTH + 1)));
      cover (leave && track_front && track_full_q && (wraps_q != '0));
      cover (wait_q == 4'(LEAVE_BOUND));
    end
  end

endmodule
