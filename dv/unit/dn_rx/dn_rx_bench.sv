// Sample ingress and symbol buffer test bench

// Bookkeeping integers index small arrays, so their upper bits go unread
/* verilator lint_off UNUSEDSIGNAL */

module dn_rx_bench
  import dn_pkg::*;
#(
    parameter int NANT = 32,
    parameter int NRB_MAX = 25,
    parameter bit WRAP = 1'b0
);
  localparam int BEATS = smp_beats(NANT);
  localparam int DEPTH = NRB_MAX * SC_PER_PRB;
  localparam int RE_W = NANT * CPLX_W;
  localparam longint WATCHDOG = 2000000;
  localparam longint WRAP_HOLD = longint'(1) << 19;
  localparam int HOLD_DRAIN = BEATS * (DEPTH + 20) + 200;

  `include "../dn_bench_clock.svh"

  dn_cfg_if cfg_bus ();
  dn_stat_if stat_bus ();
  dn_deadline_if deadline_bus ();
  dn_abort_if abort_bus ();

  logic abort_start = 1'b0;
  logic abort_gen = 1'b0;
  logic cur_aborted = 1'b0;
  logic prev_aborted = 1'b0;
  assign abort_bus.start = abort_start;
  assign abort_bus.gen = abort_gen;
  assign abort_bus.cur_aborted = cur_aborted;
  assign abort_bus.prev_aborted = prev_aborted;
  dn_re_if #(.NANT(NANT)) re_bus ();
  dn_bank_if #(
      .NANT(NANT),
      .NLAYER(8),
      .EQ_ANT_PER_CYCLE(16)
  ) bank_bus ();

  logic s_tvalid;
  logic s_tready;
  logic [AXIS_IN_W-1:0] s_tdata;
  logic s_tlast;
  logic [SMP_TUSER_W-1:0] s_tuser;

  dn_rx #(
      .NANT(NANT),
      .NRB_MAX(NRB_MAX)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_smp_tvalid(s_tvalid),
      .s_axis_smp_tready(s_tready),
      .s_axis_smp_tdata(s_tdata),
      .s_axis_smp_tlast(s_tlast),
      .s_axis_smp_tuser(s_tuser),
      .cfg_bus(cfg_bus.user),
      .bank_status(bank_bus.status),
      .re_bus(re_bus.rx),
      .deadline_bus(deadline_bus.rx),
      .stat_bus(stat_bus.rx),
      .abort_bus(abort_bus.rx)
  );

  // Tie off the interface members this unit does not use
  assign stat_bus.ev_gran_accepted = 1'b0;
  assign stat_bus.ev_gran_old = 1'b0;
  assign stat_bus.ev_gran_order = 1'b0;
  assign stat_bus.ev_gran_epoch = 1'b0;
  assign stat_bus.ev_gran_aborted = 1'b0;
  assign stat_bus.ev_gran_missing = '0;
  assign stat_bus.ev_gran_singular = 1'b0;
  assign stat_bus.ev_bank_expired = 1'b0;
  assign stat_bus.ev_shadow_locked = 1'b0;
  assign stat_bus.ev_commit_applied = 1'b0;
  assign stat_bus.ev_commit_rejected = 1'b0;
  assign stat_bus.ctr = '0;
  assign stat_bus.ctr_clear = 1'b0;
  assign stat_bus.irq_status = '0;
  assign stat_bus.irq_enable = '0;
  assign stat_bus.irq_clear = '0;
  assign bank_bus.acq_req = 1'b0;
  assign bank_bus.acq_bank = 1'b0;
  assign bank_bus.acq_gnt = 1'b0;
  assign bank_bus.rel = 1'b0;
  assign bank_bus.rel_bank = 1'b0;
  assign bank_bus.rd_en = 1'b0;
  assign bank_bus.rd_bank = 1'b0;
  assign bank_bus.rd_gidx = '0;
  assign bank_bus.rd_word = '0;
  assign bank_bus.rd_wgt = '0;
  assign bank_bus.rd_wexp = '0;
  assign bank_bus.rd_sinr = '0;
  assign bank_bus.rd_flags = '0;
  assign bank_bus.rd_present = 1'b0;
  localparam int BANK_RD_LAT = bank_bus.RD_LAT;
  wire unused_tie = ^{cfg_bus.boundary, deadline_bus.slot,
                      stat_bus.ev_gran_accepted, stat_bus.ev_gran_old, stat_bus.ev_gran_order,
                      stat_bus.ev_gran_epoch, stat_bus.ev_gran_aborted, stat_bus.ev_gran_missing, stat_bus.ev_gran_singular,
                      stat_bus.ev_bank_expired, stat_bus.ev_shadow_locked,
                      stat_bus.ev_commit_applied, stat_bus.ev_commit_rejected, stat_bus.ctr,
                      stat_bus.ctr_clear, stat_bus.irq_status, stat_bus.irq_enable,
                      stat_bus.irq_clear, bank_bus.acq_req, bank_bus.acq_bank,
                      bank_bus.acq_gnt, bank_bus.rel, bank_bus.rel_bank, bank_bus.rd_en,
                      bank_bus.rd_bank, bank_bus.rd_gidx, bank_bus.rd_word, bank_bus.rd_wgt,
                      bank_bus.rd_wexp, bank_bus.rd_sinr, bank_bus.rd_flags,
                      bank_bus.rd_present, 32'(BANK_RD_LAT)};

  // ---------------------------------------------------------------------------
  // Slot contexts, tables and bank status

  dn_slot_cfg_t table_cur;
  dn_slot_cfg_t table_prev;
  dn_slot_drv_t drv_cur;
  dn_slot_drv_t drv_prev;

  assign cfg_bus.active = table_cur;
  assign cfg_bus.previous = table_prev;
  assign cfg_bus.active_drv = drv_cur;
  assign cfg_bus.previous_drv = drv_prev;

  // Granule bases follow the list order of the enabled allocations
  function automatic dn_slot_drv_t derive(input dn_slot_cfg_t cfg);
    dn_slot_drv_t drv;
    int base;
    int size;
    drv  = '0;
    base = 0;
    for (int a = 0; a < NALLOC; a++) begin
      if (cfg.alloc[a].enable) begin
        size = 1 << int'(cfg.alloc[a].gran);
        drv.alloc[a].gran_base = GIDX_W'(base);
        drv.alloc[a].gran_count = GIDX_W'((int'(cfg.alloc[a].prb_count) + size - 1) / size);
        base += int'(drv.alloc[a].gran_count);
      end
    end
    drv.gran_total = (GIDX_W + 1)'(base);
    return drv;
  endfunction

  function automatic dn_alloc_t alloc_of(input int start, input int count, input int layers,
                                         input int gran);
    dn_alloc_t alloc;
    alloc = '0;
    alloc.enable = 1'b1;
    alloc.prb_start = PRB_W'(start);
    alloc.prb_count = PRB_W'(count);
    alloc.layers = LAYER_W'(layers);
    alloc.gran = 2'(gran);
    alloc.noise_var = 32'd100;
    alloc.ant_mask = '1;
    return alloc;
  endfunction

  task automatic set_tables(input int budget_cur, input int budget_prev);
    table_cur = '0;
    table_cur.nrb = PRB_W'(NRB_MAX);
    table_cur.budget = BUDGET_W'(budget_cur);
    table_cur.out_shift = 5'd12;
    table_cur.det_floor = FLOOR_RESET;
    table_cur.alloc[0] = alloc_of(0, 6, 2, int'(GRAN_2PRB));
    table_cur.alloc[1] = alloc_of(6, 8, 8, int'(GRAN_1PRB));
    table_cur.alloc[5] = alloc_of(16, 9, 4, int'(GRAN_4PRB));
    table_cur.alloc[9] = alloc_of(14, 1, 1, int'(GRAN_1PRB));
    table_cur.alloc[9].enable = 1'b0;
    table_prev = '0;
    table_prev.nrb = PRB_W'(NRB_MAX);
    table_prev.budget = BUDGET_W'(budget_prev);
    table_prev.out_shift = 5'd9;
    table_prev.det_floor = FLOOR_RESET;
    table_prev.alloc[3] = alloc_of(0, 25, 1, int'(GRAN_4PRB));
    drv_cur = derive(table_cur);
    drv_prev = derive(table_prev);
  endtask

  logic [1:0][1:0] b_state;
  logic [1:0][SLOT_W-1:0] b_slot;
  logic [1:0][EPOCH_W-1:0] b_epoch;
  logic [1:0] b_expired;

  assign bank_bus.state = b_state;
  assign bank_bus.slot = b_slot;
  assign bank_bus.epoch = b_epoch;
  assign bank_bus.expired = b_expired;

  // Change bank states away from the clock edge
  task automatic set_banks(input logic [1:0][1:0] state);
    @(negedge clk);
    b_state = state;
  endtask

  // Index of the usable bank for a slot and epoch, or -1
  function automatic int bank_for(input logic [SLOT_W-1:0] slot, input logic [EPOCH_W-1:0] epoch);
    for (int b = 0; b < 2; b++) begin
      if ((b_state[b] == BANK_READY || b_state[b] == BANK_READ) && !b_expired[b]
          && b_slot[b] == slot && b_epoch[b] == epoch)
        return b;
    end
    return -1;
  endfunction

  // ---------------------------------------------------------------------------
  // Symbol generation with independent bookkeeping

  typedef struct {
    logic [AXIS_IN_W-1:0] data;
    logic last;
    logic [SMP_TUSER_W-1:0] user;
    bit first_of_symbol;
  } beat_t;

  typedef struct {
    logic [RE_W-1:0] data;
    logic [SLOT_W-1:0] slot;
    logic [EPOCH_W-1:0] epoch;
    logic [SYM_W-1:0] sym;
    logic [ALLOC_W-1:0] alloc;
    logic [GIDX_W-1:0] gidx;
    logic [LAYER_W-1:0] layers;
    logic [OSHIFT_W-1:0] out_shift;
    logic alloc_last;
    logic [FLAG_W-1:0] flags;
    bit late;
  } re_t;

  beat_t beat_q[$];
  re_t expect_q[$];
  int uncovered_expected;
  int uncovered_seen;
  int res_out;

  // Build one symbol of n_re REs and what each one must look like at the buffer output
  task automatic make_symbol(input logic [SLOT_W-1:0] slot, input logic [SYM_W-1:0] sym,
                             input logic [EPOCH_W-1:0] src_epoch, input int n_re, input bit late,
                             input bit cut = 0);
    dn_smp_user_t user;
    dn_slot_cfg_t cfg;
    dn_slot_drv_t drv;
    bit known;
    logic [EPOCH_W-1:0] ctx_epoch;
    user.slot = slot;
    user.sym = sym;
    user.epoch = src_epoch;
    known = 1'b1;
    if (cfg_bus.cur.valid && cfg_bus.cur.slot == slot) begin
      cfg = table_cur;
      drv = drv_cur;
      ctx_epoch = cfg_bus.cur.epoch;
    end else if (cfg_bus.prev.valid && cfg_bus.prev.slot == slot) begin
      cfg = table_prev;
      drv = drv_prev;
      ctx_epoch = cfg_bus.prev.epoch;
    end else begin
      known = 1'b0;
      cfg = '0;
      drv = '0;
      ctx_epoch = cfg_bus.cur.epoch;
    end

    // A cut symbol ends with TLAST on the first beat of one more RE, which is truncated
    for (int i = 0; i < n_re + int'(cut && BEATS > 1); i++) begin
      re_t re;
      int  prb;
      int  hit;
      bit  sym_last;
      bit  trunc;
      trunc = (i == n_re);
      for (int w = 0; w < RE_W / 32; w++) re.data[32*w+:32] = $urandom();
      prb = i / SC_PER_PRB;
      sym_last = trunc || ((i == n_re - 1) && !cut);
      for (int b = 0; b < (trunc ? 1 : BEATS); b++) begin
        beat_t beat;
        beat.data = '0;
        for (int j = 0; j < BEAT_LANES; j++) begin
          if (b * BEAT_LANES + j < NANT) begin
            beat.data[32*j+:32] = re.data[32*(b*BEAT_LANES+j)+:32];
          end else begin
            beat.data[32*j+:32] = $urandom();
          end
        end
        beat.last = sym_last && (trunc || (b == BEATS - 1));
        beat.user = SMP_TUSER_W'(user);
        beat.first_of_symbol = (i == 0) && (b == 0);
        beat_q.push_back(beat);
      end

      hit = -1;
      if (known) begin
        for (int a = 0; a < NALLOC; a++) begin
          if (cfg.alloc[a].enable && prb >= int'(cfg.alloc[a].prb_start)
              && prb < int'(cfg.alloc[a].prb_start) + int'(cfg.alloc[a].prb_count))
            hit = a;
        end
      end
      if (trunc) re.data = '0;
      re.slot = slot;
      re.epoch = ctx_epoch;
      re.sym = sym;
      re.flags = '0;
      re.flags[FLAG_TRUNCATED] = trunc;
      re.late = late && !trunc;
      re.alloc = '0;
      re.gidx = '0;
      re.layers = '0;
      re.out_shift = '0;
      re.alloc_last = sym_last;
      if (!known) begin
        re.flags[FLAG_UNKNOWN_SLOT] = 1'b1;
        expect_q.push_back(re);
      end else if (hit < 0) begin
        uncovered_expected++;
      end else begin
        int offset;
        offset = prb - int'(cfg.alloc[hit].prb_start);
        re.alloc = ALLOC_W'(hit);
        re.gidx = GIDX_W'(int'(drv.alloc[hit].gran_base) + (offset >> int'(cfg.alloc[hit].gran)));
        re.layers = cfg.alloc[hit].layers;
        re.out_shift = cfg.out_shift;
        re.alloc_last = sym_last || ((offset == int'(cfg.alloc[hit].prb_count) - 1)
                                     && (i % SC_PER_PRB == SC_PER_PRB - 1));
        re.flags[FLAG_EPOCH_MISMATCH] = (src_epoch != ctx_epoch);
        expect_q.push_back(re);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sample driver, holding each beat until it is taken

  int valid_pct;
  int ready_pct;
  longint first_beat_cycle;
  longint tready_low_cycles;
  int res_accepted;
  int res_at_first_stall;
  bit driver_flush;

  initial begin
    beat_t cur;
    bit have;
    bit taken;
    have = 0;
    s_tvalid = 1'b0;
    s_tdata = '0;
    s_tlast = 1'b0;
    s_tuser = '0;
    forever begin
      @(posedge clk);
      taken = s_tvalid && s_tready;
      #1;
      if (taken || driver_flush) begin
        have = 0;
        s_tvalid = 1'b0;
      end
      if (!have && beat_q.size() > 0 && ($urandom_range(99) < valid_pct)) begin
        cur  = beat_q.pop_front();
        have = 1;
      end
      if (have) begin
        s_tvalid = 1'b1;
        s_tdata  = cur.data;
        s_tlast  = cur.last;
        s_tuser  = cur.user;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Monitor: one loop samples both sides, so every cycle number has one meaning

  longint late_first_cycle;
  longint urgent_first_cycle;
  logic urgent_head_valid;
  logic [SLOT_W-1:0] urgent_head_slot;
  logic [SLOT_W-1:0] urgent_slot;
  int beat_index;
  logic [2*AXIS_IN_W-1:0] re_beats;
  re_t got;
  bit expect_bank_check;
  bit next_first;
  longint sym_start_cycle;
  longint abort_cycle;
  longint beat0_cycle;
  int accepted_total;
  int accepted_before;
  int accepted_before_prev;
  int abort_old;
  int abort_out_at_start;
  longint rx_old_fall;
  int rx_old_fall_out;

  initial begin
    cycle = 0;
    beat_index = 0;
    next_first = 1;
    sym_start_cycle = 0;
    res_out = 0;
    res_accepted = 0;
    uncovered_seen = 0;
    late_first_cycle = -1;
    urgent_first_cycle = -1;
    tready_low_cycles = 0;
    res_at_first_stall = -1;
    abort_cycle = -1;
    rx_old_fall = -1;
    accepted_before = 0;
    accepted_total = 0;
    re_bus.ready = 1'b0;
    forever begin
      @(posedge clk);
      cycle++;

      // REs whose last beat came two or more cycles before the start were tagged before it
      accepted_before_prev = accepted_before;
      accepted_before = accepted_total;
      if (rst_n && abort_start) begin
        abort_cycle = cycle;
        abort_old = accepted_before_prev;
        abort_out_at_start = res_out + uncovered_seen;
        rx_old_fall = -1;
      end
      if (rst_n && abort_cycle >= 0 && cycle > abort_cycle && rx_old_fall < 0
          && !abort_bus.rx_old) begin
        rx_old_fall = cycle;
        rx_old_fall_out = res_out + uncovered_seen;
      end
      if (cycle > WATCHDOG) begin
        $display("%0d passed, %0d failed", passed, failed + 1);
        $fatal(1, "watchdog expired at cycle %0d", cycle);
      end

      if (!rst_n && s_tready) check(0, "s_axis_smp_tready high in reset");
      if (rst_n && s_tvalid && !s_tready) begin
        tready_low_cycles++;
        if (res_at_first_stall < 0) res_at_first_stall = res_accepted;
      end
      if (!rst_n) begin
        beat_index = 0;
        next_first = 1;
      end
      if (s_tvalid && s_tready) begin
        if (next_first) sym_start_cycle = cycle;
        next_first = s_tlast;
        if (s_tlast || (beat_index == BEATS - 1)) begin
          beat_index = 0;
          res_accepted++;
          accepted_total++;
        end else begin
          beat_index++;
        end
      end
      if (rst_n && stat_bus.ev_re_uncovered) uncovered_seen++;
      if (rst_n && (|deadline_bus.urgent) && urgent_first_cycle < 0) begin
        urgent_first_cycle = cycle;
        urgent_head_valid  = re_bus.valid;
        urgent_head_slot   = re_bus.slot;
        for (int r = 0; r < deadline_bus.SLOTS; r++) begin
          if (deadline_bus.urgent[r]) urgent_slot = deadline_bus.slot[r];
        end
      end

      if (rst_n && re_bus.valid) begin
        if (re_bus.flags[FLAG_LATE] && late_first_cycle < 0) late_first_cycle = cycle;
        if (re_bus.ready) begin
          re_beats[AXIS_IN_W*int'(re_bus.beat)+:AXIS_IN_W] = re_bus.data;
          if (re_bus.beat == 0) begin
            beat0_cycle = cycle;
            got.slot = re_bus.slot;
            got.epoch = re_bus.epoch;
            got.sym = re_bus.sym;
            got.alloc = re_bus.alloc;
            got.gidx = re_bus.gidx;
            got.layers = re_bus.layers;
            got.out_shift = re_bus.out_shift;
            got.alloc_last = re_bus.alloc_last;
            got.flags = re_bus.flags;
            got.late = re_bus.flags[FLAG_LATE];
            if (expect_bank_check && !re_bus.flags[FLAG_LATE]
                && !re_bus.flags[FLAG_UNKNOWN_SLOT] && !re_bus.flags[FLAG_EPOCH_MISMATCH]
                && !re_bus.flags[FLAG_ABORTED] && !re_bus.flags[FLAG_TRUNCATED]) begin
              if (bank_for(re_bus.slot, re_bus.epoch) != int'(re_bus.bank))
                check(0, "RE released with the wrong bank index");
            end
          end else if (re_bus.flags != got.flags || re_bus.gidx != got.gidx) begin
            check(0, "RE tags changed between its beats");
          end
          if (re_bus.re_last) begin
            re_t want;
            res_out++;
            if (expect_q.size() == 0) begin
              check(0, "RE out that was never expected");
            end else begin
              want = expect_q.pop_front();
              want.flags[FLAG_LATE] = want.late;
              // A known RE offered from the abort start on leaves aborted, keeping only an
              // epoch mismatch
              if (abort_cycle >= 0 && beat0_cycle >= abort_cycle
                  && !want.flags[FLAG_UNKNOWN_SLOT]) begin
                want.flags = want.flags & FLAG_W'(1 << FLAG_EPOCH_MISMATCH);
                want.flags[FLAG_ABORTED] = 1'b1;
              end
              check(re_beats[RE_W-1:0] == want.data, $sformatf("RE %0d data", res_out - 1));
              check(
                  {got.slot, got.epoch, got.sym, got.alloc, got.gidx, got.layers,
                     got.out_shift, got.alloc_last, got.flags}
                    == {want.slot, want.epoch, want.sym, want.alloc, want.gidx, want.layers,
                        want.out_shift, want.alloc_last, want.flags},
                  $sformatf(
                  {
                    "RE %0d tags slot %0d sym %0d alloc %0d gidx %0d layers %0d ",
                    "shift %0d last %0d flags %b, expected %0d %0d %0d %0d %0d %0d ",
                    "%0d %b"
                  },
                  res_out - 1,
                  got.slot,
                  got.sym,
                  got.alloc,
                  got.gidx,
                  got.layers,
                  got.out_shift,
                  got.alloc_last,
                  got.flags,
                  want.slot,
                  want.sym,
                  want.alloc,
                  want.gidx,
                  want.layers,
                  want.out_shift,
                  want.alloc_last,
                  want.flags
                  ));
            end
          end
        end
      end
      #1;
      re_bus.ready = ($urandom_range(99) < ready_pct);
    end
  end

  // Take both contexts away for two cycles while idle, so the buffer forgets their deadlines
  task automatic forget_slots();
    dn_slot_ctx_t cur;
    dn_slot_ctx_t prev;
    @(negedge clk);
    cur = cfg_bus.cur;
    prev = cfg_bus.prev;
    cfg_bus.cur.valid = 1'b0;
    cfg_bus.prev.valid = 1'b0;
    repeat (2) @(negedge clk);
    cfg_bus.cur  = cur;
    cfg_bus.prev = prev;
  endtask

  // Start a scenario with a 2000-cycle budget in the current slot, from forgotten contexts
  task automatic start_short_budget(input string name, input int budget_prev,
                                    input logic [1:0][1:0] banks);
    $display("[%0d] %s", cycle, name);
    set_tables(2000, budget_prev);
    set_banks(banks);
    forget_slots();
  endtask

  // Start a slot at a boundary, from the next negative edge
  task automatic boundary_to(input logic [SLOT_W-1:0] slot, input logic [EPOCH_W-1:0] epoch);
    @(negedge clk);
    cfg_bus.prev = cfg_bus.cur;
    cfg_bus.cur = '{valid: 1'b1, slot: slot, epoch: epoch};
    cfg_bus.boundary = 1'b1;
    @(negedge clk);
    cfg_bus.boundary = 1'b0;
  endtask

  // Pulse the abort start, aborting both slot contexts when asked
  task automatic start_abort(input bit contexts);
    abort_start = 1'b1;
    abort_gen = !abort_gen;
    if (contexts) begin
      cur_aborted  = 1'b1;
      prev_aborted = 1'b1;
    end
    @(negedge clk);
    abort_start = 1'b0;
  endtask

  // Reset in mid-traffic, dropping the beats not yet driven
  task automatic reset_traffic();
    #2;
    rst_n = 1'b0;
    beat_q.delete();
    expect_q.delete();
    driver_flush = 1;
    repeat (3) @(posedge clk);
    driver_flush = 0;
  endtask

  task automatic drain(input string what, input int limit);
    int guard;
    guard = 0;
    while ((expect_q.size() != 0 || beat_q.size() != 0) && guard < limit) begin
      @(posedge clk);
      guard++;
    end
    repeat (10) @(posedge clk);
    check(expect_q.size() == 0, $sformatf("%s: %0d REs still expected", what, expect_q.size()));
    check(uncovered_seen == uncovered_expected, $sformatf(
          "%s: %0d uncovered REs counted, expected %0d", what, uncovered_seen, uncovered_expected));
    $display("[%0d] %s: %0d REs out, %0d passed, %0d failed", cycle, what, res_out, passed, failed);
  endtask

  // ---------------------------------------------------------------------------
  // Slot numbers 10, 137, 8 and 10 again, each boundary 1 to 127 numbers after the one before

  // A symbol of slot 10 waits with no bank while three boundaries bring the number round to a
  // new slot 10 of the same epoch. The bank of the new slot becomes ready before the old
  // symbol's deadline. The old symbol's slot has no bank and no context from the boundary of
  // slot 137 on, so its REs must leave late at their deadline, and a symbol of the new slot
  // after them is equalized.
  task automatic run_wrap();
    longint t0;
    $display("[%0d] slot number round to a waiting symbol", cycle);
    set_tables(20000, 20000);
    set_banks({BANK_FREE, BANK_FREE});
    @(negedge clk);
    b_slot = {8'd9, 8'd10};
    b_epoch = {4'd2, 4'd2};
    late_first_cycle = -1;
    ready_pct = 100;
    valid_pct = 100;
    make_symbol(8'd10, 4'd1, 4'd2, 2 * SC_PER_PRB, 1);
    wait (beat_q.size() == 0);
    t0 = sym_start_cycle;
    repeat (200) @(posedge clk);
    check(res_out == 0, "waiting symbol left with no bank");

    // Boundaries of slots 137, 8 and 10, 20 cycles apart
    boundary_to(8'd137, 4'd2);
    repeat (19) @(negedge clk);
    boundary_to(8'd8, 4'd2);
    repeat (19) @(negedge clk);
    boundary_to(8'd10, 4'd2);

    // The bank of the new slot 10 turns ready
    repeat (100) @(negedge clk);
    b_slot[0] = 8'd10;
    b_epoch[0] = 4'd2;
    b_state[0] = BANK_READY;
    drain("old symbol of slot 10", 40000);
    check(late_first_cycle - t0 == 20000, $sformatf(
          "first RE of the old slot 10 late after %0d cycles, expected 20000",
          late_first_cycle < 0 ? late_first_cycle : late_first_cycle - t0));

    // A symbol of the new slot takes the bank
    make_symbol(8'd10, 4'd2, 4'd2, 2 * SC_PER_PRB, 0);
    drain("symbol of the new slot 10", 20000);
    run_wrap_record();
  endtask

  // A symbol of slot 10 leaves late with no bank, and three boundaries bring the number round
  // again. A symbol with the same index, begun exactly 2^20 cycles later, has the same deadline
  // stamp modulo the stamp width, and its slot's bank is ready, so it must be equalized.
  task automatic run_wrap_record();
    longint t0;
    $display("[%0d] late mark of a slot whose number comes round", cycle);
    set_banks({BANK_FREE, BANK_FREE});
    late_first_cycle = -1;
    wait (beat_q.size() == 0);
    @(posedge clk);
    #2;
    make_symbol(8'd10, 4'd5, 4'd2, 2 * SC_PER_PRB, 1);
    drain("late symbol of slot 10", 40000);
    t0 = sym_start_cycle;
    check(late_first_cycle - t0 == 20000, $sformatf(
          "first RE of slot 10 late after %0d cycles, expected 20000",
          late_first_cycle < 0 ? late_first_cycle : late_first_cycle - t0));

    // Boundaries of slots 137, 8 and 10, 20 cycles apart
    boundary_to(8'd137, 4'd2);
    repeat (19) @(negedge clk);
    boundary_to(8'd8, 4'd2);
    repeat (19) @(negedge clk);
    boundary_to(8'd10, 4'd2);
    repeat (100) @(negedge clk);
    b_slot[0] = 8'd10;
    b_epoch[0] = 4'd2;
    b_state[0] = BANK_READY;

    // Offer the first beat so that it is taken exactly 2^20 cycles after the late symbol's
    while (cycle < t0 + (longint'(1) << 20) - 3) @(posedge clk);
    #2;
    make_symbol(8'd10, 4'd5, 4'd2, 2 * SC_PER_PRB, 0);
    wait (beat_q.size() == 0);
    check(sym_start_cycle - t0 == (longint'(1) << 20), $sformatf(
          "new symbol began %0d cycles after the late one, expected %0d",
          sym_start_cycle - t0, longint'(1) << 20));
    drain("same symbol index and stamp in the new slot 10", 20000);
  endtask

  // Tagging, buffering, late release, abort and reset cases
  task automatic run_main();
    longint t0;
    // Both contexts with their banks ready, under random backpressure
    $display("[%0d] tagging and order", cycle);
    for (int phase = 0; phase < 4; phase++) begin
      valid_pct = (phase == 0) ? 100 : 25 * phase + 20;
      ready_pct = (phase == 0) ? 100 : 30 * phase;
      make_symbol(8'd10, SYM_W'(phase), 4'd2, DEPTH, 0);
      make_symbol(8'd9, SYM_W'(phase + 4), 4'd1, DEPTH, 0);
      drain($sformatf("tagging phase %0d", phase), 20000);
    end

    // Unknown slot tags and source epoch mismatch pass without a bank
    $display("[%0d] unknown slot and source epoch", cycle);
    set_banks({BANK_FREE, BANK_FREE});
    ready_pct = 70;
    valid_pct = 80;
    make_symbol(8'd77, 4'd3, 4'd2, DEPTH, 0);
    make_symbol(8'd10, 4'd4, 4'd5, DEPTH, 0);
    make_symbol(8'd9, 4'd5, 4'd2, 40, 0);
    drain("unknown slot and epoch mismatch", 20000);

    // Switch slots while a symbol streams: its REs keep their own table through the switch
    $display("[%0d] slot boundary under traffic", cycle);
    set_banks({BANK_READ, BANK_READY});
    make_symbol(8'd10, 4'd12, 4'd2, DEPTH, 0);
    repeat (150) @(posedge clk);
    @(negedge clk);
    table_prev = table_cur;
    drv_prev = drv_cur;
    table_cur.alloc[0].layers = 4'd5;
    table_cur.alloc[1].enable = 1'b0;
    table_cur.out_shift = 5'd7;
    drv_cur = derive(table_cur);
    cfg_bus.prev = '{valid: 1'b1, slot: 8'd10, epoch: 4'd2};
    cfg_bus.cur = '{valid: 1'b1, slot: 8'd11, epoch: 4'd3};
    cfg_bus.boundary = 1'b1;
    b_slot[1] = 8'd11;
    b_epoch[1] = 4'd3;
    b_state[1] = BANK_READY;
    @(negedge clk);
    cfg_bus.boundary = 1'b0;
    make_symbol(8'd11, 4'd0, 4'd3, DEPTH, 0);
    make_symbol(8'd10, 4'd13, 4'd2, 60, 0);
    drain("slot boundary under traffic", 20000);
    set_tables(8000, 8000);
    @(negedge clk);
    cfg_bus.cur = '{valid: 1'b1, slot: 8'd10, epoch: 4'd2};
    cfg_bus.prev = '{valid: 1'b1, slot: 8'd9, epoch: 4'd1};
    b_state = {BANK_READ, BANK_READY};
    b_slot = {8'd9, 8'd10};
    b_epoch = {4'd1, 4'd2};

    // Early and missing TLAST resynchronize at the TLAST
    $display("[%0d] early and missing TLAST", cycle);
    set_banks({BANK_READ, BANK_READY});
    make_symbol(8'd10, 4'd6, 4'd2, 100, 0);
    make_symbol(8'd10, 4'd7, 4'd2, DEPTH + 30, 0);
    make_symbol(8'd10, 4'd8, 4'd2, DEPTH, 0);
    if (BEATS > 1) begin
      make_symbol(8'd10, 4'd9, 4'd2, 50, 0, 1);
      make_symbol(8'd10, 4'd10, 4'd2, DEPTH, 0);
    end
    drain("TLAST resynchronization", 20000);

    // Late release exactly one budget after the symbol's first beat
    start_short_budget("late release", 8000, {BANK_READ, BANK_FREE});
    ready_pct = 60;
    valid_pct = 100;
    late_first_cycle = -1;
    urgent_first_cycle = -1;
    wait (beat_q.size() == 0);
    @(posedge clk);
    #2;
    make_symbol(8'd10, 4'd9, 4'd2, DEPTH, 1);
    wait (late_first_cycle >= 0);
    t0 = sym_start_cycle;
    check(late_first_cycle - t0 == 2000, $sformatf(
          "first late RE after %0d cycles, expected 2000", late_first_cycle - t0));
    check(urgent_first_cycle - t0 == 2000 - 300 + 1, $sformatf(
          "urgent after %0d cycles, expected %0d", urgent_first_cycle - t0, 2000 - 300 + 1));
    // A bank that turns up after the release leaves the rest of the symbol late
    repeat (50) @(posedge clk);
    set_banks({BANK_READ, BANK_READY});
    drain("late symbol", 20000);
    make_symbol(8'd10, 4'd10, 4'd2, DEPTH, 0);
    drain("symbol after the late one", 20000);

    // A waiting symbol behind a head that moves slowly with its bank is reported urgent
    // one lead before its deadline, while the head still belongs to the other slot
    start_short_budget("urgent behind a moving head", 20000, {BANK_READ, BANK_FREE});
    ready_pct = 3;
    valid_pct = 100;
    urgent_first_cycle = -1;
    make_symbol(8'd9, 4'd1, 4'd1, 150, 0);
    make_symbol(8'd10, 4'd2, 4'd2, 100, 1);
    wait (urgent_first_cycle >= 0);
    t0 = sym_start_cycle;
    check(urgent_first_cycle - t0 == 2000 - 300 + 1, $sformatf(
          "urgent behind the head after %0d cycles, expected %0d",
          urgent_first_cycle - t0,
          2000 - 300 + 1
          ));
    check(urgent_slot == 8'd10, $sformatf("urgent for slot %0d, expected 10", urgent_slot));
    check(urgent_head_valid && urgent_head_slot == 8'd9, "head still in slot 9 when urgent");
    ready_pct = 100;
    drain("urgent behind a moving head", 40000);

    // With the lead above the budget the first waiting RE is urgent two cycles after its
    // last beat, so the intake closes in the third
    start_short_budget("lead above the budget", 20000, {BANK_READ, BANK_READY});
    @(negedge clk);
    cfg_bus.intake_lead = 16'd3000;
    urgent_first_cycle  = -1;
    wait (beat_q.size() == 0);
    @(posedge clk);
    #2;
    make_symbol(8'd10, 4'd3, 4'd2, 20, 0);
    wait (urgent_first_cycle >= 0);
    t0 = sym_start_cycle + longint'(BEATS) - 1;
    check(urgent_first_cycle - t0 == 3, $sformatf(
          "urgent %0d cycles after the first RE, expected 3", urgent_first_cycle - t0));
    check(urgent_slot == 8'd10, $sformatf("urgent for slot %0d, expected 10", urgent_slot));
    drain("lead above the budget", 20000);
    @(negedge clk);
    cfg_bus.intake_lead = 16'd300;

    // Truncated REs leave zeroed with TRUNCATED and the TLAST of their allocation, in
    // covered and uncovered PRBs, as a symbol's first RE, with an unknown slot or a
    // differing source epoch, and behind a late symbol without LATE
    if (BEATS > 1) begin
      start_short_budget("truncated REs", 20000, {BANK_READ, BANK_READY});
      ready_pct = 70;
      valid_pct = 80;
      make_symbol(8'd10, 4'd1, 4'd2, 7 * SC_PER_PRB + 5, 0, 1);
      make_symbol(8'd10, 4'd2, 4'd2, 14 * SC_PER_PRB + 3, 0, 1);
      make_symbol(8'd10, 4'd3, 4'd2, 0, 0, 1);
      make_symbol(8'd10, 4'd4, 4'd2, 6 * SC_PER_PRB - 1, 0, 1);
      make_symbol(8'd10, 4'd5, 4'd2, DEPTH, 0);
      make_symbol(8'd77, 4'd6, 4'd2, 30, 0, 1);
      make_symbol(8'd10, 4'd7, 4'd6, 40, 0, 1);
      make_symbol(8'd9, 4'd8, 4'd1, DEPTH - 1, 0, 1);
      drain("truncated REs", 40000);
      set_banks({BANK_READ, BANK_FREE});
      make_symbol(8'd10, 4'd9, 4'd2, 30, 1, 1);
      drain("truncated RE after a late symbol", 40000);
    end

    // Hold a symbol past 2^19 cycles behind a stalled output, with REs still outside the
    // full buffer, then take its bank away: every RE not yet offered leaves late at once
    start_short_budget("late release after a long hold", 20000, {BANK_READ, BANK_READY});
    expect_bank_check = 0;
    ready_pct = 0;
    valid_pct = 100;
    wait (beat_q.size() == 0);
    make_symbol(8'd10, 4'd10, 4'd2, DEPTH + 20, 1);
    expect_q[0].late = 0;
    wait (re_bus.valid);
    t0 = sym_start_cycle;
    while (cycle < t0 + 2000 + WRAP_HOLD + 1000) @(posedge clk);
    set_banks({BANK_READ, BANK_FREE});
    t0 = cycle;
    ready_pct = 100;
    drain("late release after a long hold", 40000);
    check(cycle - t0 < longint'(HOLD_DRAIN), $sformatf(
          "held symbol left in %0d cycles after the bank went", cycle - t0));
    expect_bank_check = 1;

    // Fill the buffer while the bank is missing: TREADY drops and nothing is lost
    $display("[%0d] full buffer", cycle);
    set_tables(20000, 20000);
    set_banks({BANK_FREE, BANK_FREE});
    tready_low_cycles = 0;
    res_at_first_stall = -1;
    res_accepted = 0;
    valid_pct = 100;
    ready_pct = 50;
    // The previous table covers every PRB, so every RE is stored
    make_symbol(8'd9, 4'd11, 4'd1, DEPTH, 0);
    make_symbol(8'd9, 4'd12, 4'd1, DEPTH, 0);
    repeat (4000) @(posedge clk);
    check(tready_low_cycles > 1000, $sformatf("TREADY held low %0d cycles", tready_low_cycles));
    check(res_at_first_stall >= DEPTH && res_at_first_stall <= DEPTH + 1, $sformatf(
          "buffer took %0d REs before TREADY dropped, expected %0d", res_at_first_stall, DEPTH));
    check(res_accepted == res_at_first_stall, "no RE accepted while the buffer is full");
    set_banks({BANK_READ, BANK_READY});
    drain("full buffer", 20000);

    // Abort with REs waiting and trickling out, between the beats of one RE
    $display("[%0d] abort mid-symbol", cycle);
    set_tables(20000, 20000);
    set_banks({BANK_READ, BANK_READY});
    valid_pct = 100;
    ready_pct = 10;
    make_symbol(8'd9, 4'd2, 4'd1, DEPTH, 0);
    make_symbol(8'd9, 4'd3, 4'd7, 40, 0);
    make_symbol(8'd9, 4'd4, 4'd1, DEPTH, 0);
    repeat (300) @(posedge clk);
    @(negedge clk);
    while (BEATS > 1 && beat_index != 1) @(negedge clk);
    check(res_out > 0, "some REs leave before the abort");
    start_abort(1);
    ready_pct   = 100;
    drain("abort mid-symbol", 40000);
    check(abort_old > abort_out_at_start, $sformatf(
          "%0d old REs, %0d out at the start", abort_old, abort_out_at_start));
    check(rx_old_fall > 0 && rx_old_fall_out == abort_old, $sformatf(
          "old REs reported gone after %0d REs left, expected %0d", rx_old_fall_out, abort_old));

    // After the contexts move on, a new slot runs normally under the new generation
    @(negedge clk);
    cur_aborted  = 1'b0;
    prev_aborted = 1'b0;
    abort_cycle  = -1;
    make_symbol(8'd10, 4'd5, 4'd2, DEPTH, 0);
    drain("symbol after the abort", 20000);

    // Abort with nothing waiting: the old REs are reported gone at once
    $display("[%0d] abort with no RE waiting", cycle);
    @(negedge clk);
    start_abort(0);
    repeat (4) @(posedge clk);
    check(rx_old_fall == abort_cycle + 1, $sformatf(
          "idle abort at %0d reported done at %0d", abort_cycle, rx_old_fall));
    abort_cycle = -1;

    // Reset during an abort drain ends it
    $display("[%0d] reset during an abort drain", cycle);
    set_banks({BANK_FREE, BANK_FREE});
    make_symbol(8'd9, 4'd6, 4'd1, DEPTH, 0);
    repeat (200) @(posedge clk);
    @(negedge clk);
    ready_pct = 5;
    start_abort(1);
    repeat (20) @(posedge clk);
    check(abort_bus.rx_old, "old REs still held before the reset");
    reset_traffic();
    #1;
    check(!abort_bus.rx_old && !s_tready && !re_bus.valid, "reset ends the drain");
    cur_aborted = 1'b0;
    prev_aborted = 1'b0;
    abort_gen = 1'b0;
    abort_cycle = -1;
    rst_n = 1'b1;
    ready_pct = 100;
    set_banks({BANK_READ, BANK_READY});
    make_symbol(8'd10, 4'd7, 4'd2, DEPTH, 0);
    drain("symbol after the reset in an abort", 20000);

    // Reset under traffic, then a beat in the first cycle after reset
    $display("[%0d] reset under traffic", cycle);
    set_tables(8000, 8000);
    make_symbol(8'd10, 4'd13, 4'd2, DEPTH, 0);
    repeat (200) @(posedge clk);
    reset_traffic();
    check(!s_tready && !re_bus.valid, "quiet in reset under traffic");
    uncovered_seen = 0;
    uncovered_expected = 0;
    make_symbol(8'd10, 4'd1, 4'd2, DEPTH, 0);
    @(negedge clk);
    // Offer the first beat as reset ends
    while (!s_tvalid) @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    check(s_tvalid && s_tready, "beat taken in the first cycle after reset");
    drain("after reset", 20000);

  endtask

  // ---------------------------------------------------------------------------
  // Test sequence

  initial begin
    passed = 0;
    failed = 0;
    uncovered_expected = 0;
    valid_pct = 100;
    ready_pct = 100;
    expect_bank_check = 1;
    driver_flush = 0;
    rst_n = 1'b0;
    set_tables(8000, 8000);
    cfg_bus.cur = '{valid: 1'b1, slot: 8'd10, epoch: 4'd2};
    cfg_bus.prev = '{valid: 1'b1, slot: 8'd9, epoch: 4'd1};
    cfg_bus.intake_lead = 16'd300;
    cfg_bus.boundary = 1'b0;
    b_state = {BANK_READ, BANK_READY};
    b_slot = {8'd9, 8'd10};
    b_epoch = {4'd1, 4'd2};
    b_expired = '0;
    $urandom(32'd4242);
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    if (WRAP) begin
      run_wrap();
    end else begin
      run_main();
    end

    $display("%0d REs out, TREADY low for %0d cycles", res_out, tready_low_cycles);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "dn_rx test failed");
    $finish;
  end

endmodule
