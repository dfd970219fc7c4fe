// Output formatter unit test

// Bookkeeping integers index small arrays, so their upper bits go unread
/* verilator lint_off UNUSEDSIGNAL */

module tb_dn_out;
  import dn_pkg::*;

  localparam longint WATCHDOG = 6_000_000;
  localparam longint CTR_MAX = 64'hFFFF_FFFF;
  localparam logic [FLAG_W-1:0] ZERO_FLAGS = FLAG_W'((1 << FLAG_EST_MISSING)
      | (1 << FLAG_EPOCH_MISMATCH) | (1 << FLAG_LATE) | (1 << FLAG_UNKNOWN_SLOT)
      | (1 << FLAG_ABORTED) | (1 << FLAG_TRUNCATED) | (1 << FLAG_COV_MISSING));

  `include "../dn_bench_clock.svh"

  dn_eqo_if eqo_bus ();
  dn_stat_if stat_bus ();
  dn_abort_if abort_bus ();

  logic abort_start = 1'b0;
  logic rx_old = 1'b0;
  logic [abort_bus.HELD_W-1:0] eq_held = '0;
  assign abort_bus.start   = abort_start;
  assign abort_bus.rx_old  = rx_old;
  assign abort_bus.eq_held = eq_held;

  logic m_tvalid;
  logic m_tready;
  logic [AXIS_OUT_W-1:0] m_tdata;
  logic m_tlast;
  logic [OUT_TUSER_W-1:0] m_tuser;
  logic irq;

  dn_out dut (
      .clk(clk),
      .rst_n(rst_n),
      .eqo_bus(eqo_bus.out),
      .m_axis_eq_tvalid(m_tvalid),
      .m_axis_eq_tready(m_tready),
      .m_axis_eq_tdata(m_tdata),
      .m_axis_eq_tlast(m_tlast),
      .m_axis_eq_tuser(m_tuser),
      .stat_bus(stat_bus.out),
      .abort_bus(abort_bus.out),
      .irq(irq)
  );

  `include "../dn_bench_watchdog.svh"

  // ---------------------------------------------------------------------------
  // Stimulus knobs

  int valid_pct;
  int ready_pct;
  int event_pct;
  int clear_pct;
  bit missing_flood;
  bit enable_random;

  typedef struct packed {
    logic last;
    logic [OUT_TUSER_W-1:0] user;
    logic [AXIS_OUT_W-1:0] data;
  } beat_t;

  beat_t sent_q[$];
  int beats_in;
  int beats_out;

  function automatic beat_t random_beat();
    beat_t beat;
    dn_out_user_t user;
    for (int i = 0; i < AXIS_OUT_W / 32; i++) beat.data[32*i+:32] = $urandom();
    for (int i = 0; i < OUT_TUSER_W / 32; i++) beat.user[32*i+:32] = $urandom();
    user = dn_out_user_t'(beat.user);
    user.flags = '0;
    if ($urandom_range(3) == 0) user.flags[FLAG_LATE] = 1'b1;
    if ($urandom_range(5) == 0) user.flags[FLAG_EPOCH_MISMATCH] = 1'b1;
    if ($urandom_range(7) == 0) user.flags[FLAG_UNKNOWN_SLOT] = 1'b1;
    if ($urandom_range(4) == 0) user.flags[FLAG_EST_MISSING] = 1'b1;
    if ($urandom_range(4) == 0) user.flags[FLAG_NEAR_SINGULAR] = 1'b1;
    if ($urandom_range(9) == 0) user.flags[FLAG_ABORTED] = 1'b1;
    if ($urandom_range(6) == 0) user.flags[FLAG_TRUNCATED] = 1'b1;
    if ($urandom_range(5) == 0) user.flags[FLAG_COV_MISSING] = 1'b1;
    beat.user = OUT_TUSER_W'(user);
    beat.last = 1'($urandom_range(1));
    return beat;
  endfunction

  // Offer beats on the equalizer side, holding each until taken
  initial begin
    beat_t beat;
    bit taken;
    eqo_bus.valid = 1'b0;
    beats_in = 0;
    forever begin
      @(posedge clk);
      taken = eqo_bus.valid && eqo_bus.ready;
      if (taken) begin
        sent_q.push_back(beat);
        beats_in++;
      end
      #1;
      if (taken) eqo_bus.valid = 1'b0;
      if (!eqo_bus.valid && rst_n && ($urandom_range(99) < valid_pct)) begin
        beat = random_beat();
        eqo_bus.valid = 1'b1;
        {eqo_bus.last, eqo_bus.user, eqo_bus.data} = beat;
      end
    end
  end

  // Take output beats under random backpressure
  initial begin
    beat_t want;
    m_tready  = 1'b0;
    beats_out = 0;
    forever begin
      @(posedge clk);
      if (m_tvalid && m_tready) begin
        beats_out++;
        if (sent_q.size() == 0) begin
          check(0, "output beat that was never sent");
        end else begin
          want = sent_q.pop_front();
          check({m_tlast, m_tuser, m_tdata} == want, $sformatf("beat %0d differs", beats_out - 1));
        end
      end
      #1;
      m_tready = ($urandom_range(99) < ready_pct);
    end
  end

  // ---------------------------------------------------------------------------
  // Counter and interrupt reference

  longint model_ctr[NCTR];
  longint hist1[NCTR];
  longint hist2[NCTR];
  logic [IRQ_W-1:0] model_irq;
  logic [IRQ_W-1:0] irq_hist1;
  logic [IRQ_W-1:0] enable_now;
  bit irq_hist_ok;
  bit model_ok;
  int truncated_out;
  int cov_missing_out;
  int cov_only_out;

  // Drive random events, clears and enables
  initial begin
    stat_bus.ev_gran_accepted = 1'b0;
    stat_bus.ev_gran_old = 1'b0;
    stat_bus.ev_gran_order = 1'b0;
    stat_bus.ev_gran_epoch = 1'b0;
    stat_bus.ev_gran_aborted = 1'b0;
    stat_bus.ev_gran_missing = '0;
    stat_bus.ev_cov_accepted = 1'b0;
    stat_bus.ev_cov_dropped = 1'b0;
    stat_bus.ev_cov_missing = '0;
    stat_bus.ev_re_uncovered = 1'b0;
    stat_bus.ev_gran_singular = 1'b0;
    stat_bus.ev_bank_expired = 1'b0;
    stat_bus.ev_shadow_locked = 1'b0;
    stat_bus.ev_commit_applied = 1'b0;
    stat_bus.ev_commit_rejected = 1'b0;
    stat_bus.ctr_clear = 1'b0;
    stat_bus.irq_clear = '0;
    stat_bus.irq_enable = '0;
    forever begin
      @(posedge clk);
      #1;
      stat_bus.ev_gran_accepted = ($urandom_range(99) < event_pct);
      stat_bus.ev_gran_old = ($urandom_range(99) < event_pct / 4);
      stat_bus.ev_gran_order = ($urandom_range(99) < event_pct / 4);
      stat_bus.ev_gran_epoch = ($urandom_range(99) < event_pct / 4);
      stat_bus.ev_gran_aborted = ($urandom_range(99) < event_pct / 4);
      if (missing_flood) stat_bus.ev_gran_missing = '1;
      else if ($urandom_range(99) < event_pct / 4)
        stat_bus.ev_gran_missing = CTR_INC_W'($urandom_range(1023));
      else stat_bus.ev_gran_missing = '0;
      stat_bus.ev_cov_accepted = ($urandom_range(99) < event_pct / 2);
      stat_bus.ev_cov_dropped = ($urandom_range(99) < event_pct / 4);
      if (missing_flood) stat_bus.ev_cov_missing = '1;
      else if ($urandom_range(99) < event_pct / 4)
        stat_bus.ev_cov_missing = CTR_INC_W'($urandom_range(80));
      else stat_bus.ev_cov_missing = '0;
      stat_bus.ev_re_uncovered = ($urandom_range(99) < event_pct);
      stat_bus.ev_gran_singular = ($urandom_range(99) < event_pct / 4);
      stat_bus.ev_bank_expired = ($urandom_range(99) < event_pct / 8);
      stat_bus.ev_shadow_locked = ($urandom_range(99) < event_pct / 8);
      stat_bus.ev_commit_applied = ($urandom_range(99) < event_pct / 8);
      stat_bus.ev_commit_rejected = ($urandom_range(99) < event_pct / 8);
      stat_bus.ctr_clear = ($urandom_range(999) < clear_pct);
      stat_bus.irq_clear = ($urandom_range(99) < 10 * clear_pct) ? IRQ_W'($urandom()) : '0;
      if (enable_random && ($urandom_range(99) < 3)) stat_bus.irq_enable = IRQ_W'($urandom());
    end
  end

  // Drive aborts: the symbol buffer holds old REs for a while, then the equalizer reports a
  // random count of REs that must still leave here
  int abort_pct;
  int abort_phase;
  int abort_left;
  int model_held;
  int aborts_done;
  int aborts_before_reset;

  initial begin
    int hold_cycles;
    abort_pct = 0;
    forever begin
      @(posedge clk);
      #1;
      abort_start = 1'b0;
      if (rst_n && (abort_phase == 0) && ($urandom_range(999) < abort_pct)) begin
        abort_start = 1'b1;
        rx_old = 1'b1;
        hold_cycles = $urandom_range(40);
        eq_held = '0;
        @(posedge clk);
        #1;
        abort_start = 1'b0;
        repeat (hold_cycles) @(posedge clk);
        #1;
        rx_old  = 1'b0;
        eq_held = abort_bus.HELD_W'($urandom_range(32));
        @(posedge clk);
        #1;
        eq_held = '0;
      end
    end
  end

  // Advance the reference at every edge and compare with the values it predicts
  function automatic longint sat_add(input longint value, input longint inc);
    return (value + inc > CTR_MAX) ? CTR_MAX : value + inc;
  endfunction

  initial begin
    longint inc[NCTR];
    logic [IRQ_W-1:0] set;
    dn_out_user_t user;
    bit fire;
    bit take;
    bit done;
    model_ok = 0;
    irq_hist_ok = 0;
    abort_phase = 0;
    abort_left = 0;
    model_held = 0;
    aborts_done = 0;
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        abort_phase = 0;
        abort_left  = 0;
        model_held  = 0;
        for (int i = 0; i < NCTR; i++) begin
          model_ctr[i] = 0;
          hist1[i] = 0;
          hist2[i] = 0;
        end
        model_irq = '0;
        irq_hist1 = '0;
        model_ok = 0;
        irq_hist_ok = 0;
      end else begin
        // Compare before the reference takes this edge's events
        // Format a message only on a mismatch, because this runs every cycle
        if (model_ok) begin
          for (int i = 0; i < NCTR; i++) begin
            if (longint'(stat_bus.ctr[i]) != hist2[i]) begin
              check(0, $sformatf("counter %0d is %0d, expected %0d", i, stat_bus.ctr[i], hist2[i]));
            end
          end
          passed++;
        end
        if (irq_hist_ok) begin
          if (stat_bus.irq_status != model_irq) begin
            check(0, $sformatf("irq_status %h, expected %h", stat_bus.irq_status, model_irq));
          end
          if (irq != |(irq_hist1 & enable_now)) check(0, "irq output");
        end

        fire = m_tvalid && m_tready;
        user = dn_out_user_t'(m_tuser);
        for (int i = 0; i < NCTR; i++) inc[i] = 0;
        inc[CTR_RE_OUT] = longint'(fire);
        inc[CTR_RE_UNCOVERED] = longint'(stat_bus.ev_re_uncovered);
        inc[CTR_RE_LATE] = longint'(fire && user.flags[FLAG_LATE]);
        inc[CTR_RE_EPOCH] = longint'(fire && user.flags[FLAG_EPOCH_MISMATCH]);
        inc[CTR_RE_UNKNOWN] = longint'(fire && user.flags[FLAG_UNKNOWN_SLOT]);
        inc[CTR_RE_MISSING] = longint'(fire && user.flags[FLAG_EST_MISSING]);
        inc[CTR_GRAN_ACCEPTED] = longint'(stat_bus.ev_gran_accepted);
        inc[CTR_GRAN_OLD] = longint'(stat_bus.ev_gran_old);
        inc[CTR_GRAN_ORDER] = longint'(stat_bus.ev_gran_order);
        inc[CTR_GRAN_MISSING] = longint'(stat_bus.ev_gran_missing);
        inc[CTR_GRAN_EPOCH] = longint'(stat_bus.ev_gran_epoch);
        inc[CTR_GRAN_SINGULAR] = longint'(stat_bus.ev_gran_singular);
        inc[CTR_SHADOW_LOCKED] = longint'(stat_bus.ev_shadow_locked);
        inc[CTR_COMMIT_APPLIED] = longint'(stat_bus.ev_commit_applied);
        inc[CTR_COMMIT_REJECTED] = longint'(stat_bus.ev_commit_rejected);
        inc[CTR_BANK_EXPIRED] = longint'(stat_bus.ev_bank_expired);
        inc[CTR_RE_EQUALIZED] = longint'(fire && ((user.flags & ZERO_FLAGS) == 0));
        inc[CTR_RE_ABORTED] = longint'(fire && user.flags[FLAG_ABORTED]);
        inc[CTR_GRAN_ABORTED] = longint'(stat_bus.ev_gran_aborted);
        inc[CTR_RE_TRUNCATED] = longint'(fire && user.flags[FLAG_TRUNCATED]);
        if (fire && user.flags[FLAG_TRUNCATED]) truncated_out++;
        inc[CTR_COV_ACCEPTED] = longint'(stat_bus.ev_cov_accepted);
        inc[CTR_COV_DROPPED] = longint'(stat_bus.ev_cov_dropped);
        inc[CTR_COV_MISSING] = longint'(stat_bus.ev_cov_missing);
        inc[CTR_RE_COV_MISSING] = longint'(fire && user.flags[FLAG_COV_MISSING]);
        if (fire && user.flags[FLAG_COV_MISSING]) cov_missing_out++;
        if (fire && (user.flags & ZERO_FLAGS) == FLAG_W'(1 << FLAG_COV_MISSING)) cov_only_out++;

        // The abort is done once the beats held here and those reported by the equalizer
        // when the symbol buffer ran out of old REs have all left
        take = eqo_bus.valid && eqo_bus.ready;
        done = (abort_phase == 2) && (abort_left == 0);
        inc[CTR_ABORT_DONE] = longint'(done);
        if (done) aborts_done++;
        case (abort_phase)
          0: if (abort_bus.start) abort_phase = 1;
          1:
          if (!abort_bus.rx_old) begin
            abort_left  = int'(abort_bus.eq_held) + model_held - int'(fire);
            abort_phase = 2;
          end
          default:
          if (abort_left == 0) abort_phase = 0;
          else if (fire) abort_left--;
        endcase
        model_held = model_held + int'(take) - int'(fire);

        set = '0;
        set[IRQ_COMMIT_APPLIED] = stat_bus.ev_commit_applied;
        set[IRQ_COMMIT_REJECTED] = stat_bus.ev_commit_rejected;
        set[IRQ_LATE] = fire && user.flags[FLAG_LATE];
        set[IRQ_NEAR_SINGULAR] = stat_bus.ev_gran_singular;
        set[IRQ_EST_ERROR] = stat_bus.ev_gran_old || stat_bus.ev_gran_order
            || (stat_bus.ev_gran_missing != 0) || stat_bus.ev_gran_epoch
            || stat_bus.ev_cov_dropped || (stat_bus.ev_cov_missing != 0);
        set[IRQ_EPOCH_MISMATCH] = fire && user.flags[FLAG_EPOCH_MISMATCH];
        set[IRQ_SHADOW_LOCKED] = stat_bus.ev_shadow_locked;
        set[IRQ_UNKNOWN_SLOT] = fire && user.flags[FLAG_UNKNOWN_SLOT];
        set[IRQ_ABORT_DONE] = done;

        // Shift the counter history, then apply this edge
        for (int i = 0; i < NCTR; i++) begin
          hist2[i] = hist1[i];
          hist1[i] = stat_bus.ctr_clear ? inc[i] : sat_add(model_ctr[i], inc[i]);
          model_ctr[i] = hist1[i];
        end
        irq_hist1 = model_irq;
        model_irq = (model_irq & ~stat_bus.irq_clear) | set;
        enable_now = stat_bus.irq_enable;
        model_ok = irq_hist_ok;
        irq_hist_ok = 1;
      end
    end
  end

  task automatic run_phase(input string name, input int cycles, input int vp, input int rp,
                           input int ep, input int cp);
    valid_pct = vp;
    ready_pct = rp;
    event_pct = ep;
    clear_pct = cp;
    repeat (cycles) @(posedge clk);
    $display("[%0d] %s: %0d beats in, %0d out, %0d passed, %0d failed", cycle, name, beats_in,
             beats_out, passed, failed);
  endtask

  task automatic quiesce();
    valid_pct = 0;
    event_pct = 0;
    clear_pct = 0;
    ready_pct = 100;
    repeat (10) @(posedge clk);
    check(sent_q.size() == 0 && !m_tvalid, "every beat delivered");
  endtask

  // Pulse one covariance event alone and check its interrupt in cycle e + 1 and its counters in
  // cycle e + 2
  task automatic covariance_event(input string name, input bit dropped,
                                  input logic [CTR_INC_W-1:0] missing);
    logic [NCTR-1:0][CTR_W-1:0] previous;
    @(negedge clk);
    stat_bus.irq_clear = '1;
    @(negedge clk);
    check(stat_bus.irq_status == '0, {name, ": interrupt status clear before the event"});
    previous = stat_bus.ctr;
    stat_bus.ev_cov_dropped = dropped;
    stat_bus.ev_cov_missing = missing;
    @(negedge clk);
    check(stat_bus.irq_status == IRQ_W'(1 << IRQ_EST_ERROR), $sformatf(
          "%s: interrupt status %h in cycle e + 1", name, stat_bus.irq_status));
    check(stat_bus.ctr == previous, {name, ": counters changed before cycle e + 2"});
    @(negedge clk);
    for (int i = 0; i < NCTR; i++) begin
      longint want = longint'(previous[i]);
      if (i == CTR_COV_DROPPED) want += longint'(dropped);
      if (i == CTR_COV_MISSING) want += longint'(missing);
      check(longint'(stat_bus.ctr[i]) == want, $sformatf(
            "%s: counter %0d is %0d in cycle e + 2, expected %0d", name, i, stat_bus.ctr[i], want));
    end
  endtask

  task automatic covariance_events();
    $display("[%0d] covariance events", cycle);
    valid_pct = 0;
    repeat (4) @(negedge clk);
    covariance_event("covariance entry dropped", 1'b1, '0);
    covariance_event("covariance groups missing", 1'b0, CTR_INC_W'(5));
    covariance_event("drop and miss together", 1'b1, CTR_INC_W'(80));
    @(negedge clk);
    stat_bus.irq_clear = '1;
    @(negedge clk);
    stat_bus.ev_cov_accepted = 1'b1;
    @(negedge clk);
    check(stat_bus.irq_status == '0, "an accepted covariance entry sets no interrupt");
    @(negedge clk);
    stat_bus.irq_clear = '1;
    @(negedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence

  initial begin
    passed = 0;
    failed = 0;
    rst_n = 1'b0;
    missing_flood = 0;
    enable_random = 1;
    valid_pct = 0;
    ready_pct = 0;
    event_pct = 0;
    clear_pct = 0;
    truncated_out = 0;
    cov_missing_out = 0;
    cov_only_out = 0;
    $urandom(32'd777);

    // Check the flag bits and counter indices of truncated REs and covariance entries
    check(FLAG_TRUNCATED == 6 && CTR_RE_TRUNCATED == 20, "TRUNCATED is flag 6 and counter 20");
    check(FLAG_COV_MISSING == 7 && CTR_COV_ACCEPTED == 21 && CTR_COV_DROPPED == 22
          && CTR_COV_MISSING == 23 && CTR_RE_COV_MISSING == 24 && NCTR == 25,
          "COV_MISSING is flag 7, covariance counters are 21 to 24 of 25");
    repeat (4) @(posedge clk);
    check(!m_tvalid && !irq && !eqo_bus.ready, "quiet in reset");
    rst_n = 1'b1;

    $display("[%0d] backpressure and counters", cycle);
    run_phase("full rate", 3000, 100, 100, 20, 0);
    run_phase("dense backpressure", 3000, 90, 20, 20, 0);
    run_phase("light backpressure", 3000, 70, 80, 30, 0);
    run_phase("sparse input", 3000, 10, 50, 5, 0);
    run_phase("alternate", 3000, 50, 50, 40, 0);
    quiesce();

    $display("[%0d] aborts under traffic", cycle);
    abort_pct = 20;
    run_phase("aborts, full rate", 3000, 100, 100, 20, 0);
    run_phase("aborts, backpressure", 3000, 80, 30, 20, 5);
    abort_pct = 0;
    quiesce();
    check(aborts_done > 10, $sformatf("%0d aborts completed", aborts_done));

    $display("[%0d] clears and interrupts", cycle);
    run_phase("clears", 5000, 80, 60, 30, 20);
    quiesce();

    // Directed interrupt cases: set and clear in one cycle, and enable gating
    $display("[%0d] directed interrupt cases", cycle);
    enable_random = 0;
    @(negedge clk);
    stat_bus.irq_enable = '0;
    stat_bus.irq_clear  = '1;
    @(negedge clk);
    stat_bus.irq_clear = '0;
    repeat (3) @(negedge clk);
    check(stat_bus.irq_status == '0 && !irq, "all interrupt bits cleared");
    stat_bus.ev_commit_rejected = 1'b1;
    stat_bus.irq_clear = IRQ_W'(1 << IRQ_COMMIT_REJECTED);
    @(negedge clk);
    repeat (2) @(negedge clk);
    check(stat_bus.irq_status[IRQ_COMMIT_REJECTED],
          "set and clear in one cycle leaves the bit set");
    check(!irq, "disabled bit does not raise irq");
    stat_bus.irq_enable = IRQ_W'(1 << IRQ_COMMIT_REJECTED);
    repeat (2) @(negedge clk);
    check(irq, "enabled bit raises irq");
    stat_bus.irq_clear = IRQ_W'(1 << IRQ_COMMIT_REJECTED);
    @(negedge clk);
    stat_bus.irq_clear = '0;
    repeat (2) @(negedge clk);
    check(!irq && !stat_bus.irq_status[IRQ_COMMIT_REJECTED], "write-one-to-clear drops irq");
    covariance_events();
    enable_random = 1;

    // Preload the missing-granule counter near its top, then flood it with the largest increment
    $display("[%0d] counter saturation", cycle);
    @(negedge clk);
    force stat_bus.ctr[CTR_GRAN_MISSING] = 32'hFFF0_0000;
    model_ctr[CTR_GRAN_MISSING] = 64'hFFF0_0000;
    hist1[CTR_GRAN_MISSING] = 64'hFFF0_0000;
    hist2[CTR_GRAN_MISSING] = 64'hFFF0_0000;
    @(posedge clk);
    #1;
    release stat_bus.ctr[CTR_GRAN_MISSING];
    missing_flood = 1;
    valid_pct = 30;
    ready_pct = 50;
    repeat (1100) @(posedge clk);
    missing_flood = 0;
    quiesce();
    check(stat_bus.ctr[CTR_GRAN_MISSING] == '1, "granule-missing counter saturates");
    $display("[%0d] counter saturation: %0d passed, %0d failed", cycle, passed, failed);

    // Reset in mid-traffic, then a beat in the first cycle after reset
    $display("[%0d] reset under traffic", cycle);
    abort_pct = 30;
    run_phase("before reset, with aborts", 500, 80, 40, 30, 0);
    abort_pct = 0;

    // Reset while an abort waits for the symbol buffer
    while (abort_phase != 0 || rx_old) @(negedge clk);
    abort_start = 1'b1;
    rx_old = 1'b1;
    @(negedge clk);
    abort_start = 1'b0;
    repeat (3) @(negedge clk);
    check(abort_phase == 1 && !abort_bus.done, "abort waiting for the symbol buffer at the reset");
    aborts_before_reset = aborts_done;
    rst_n = 1'b0;
    @(posedge clk);
    #1;
    sent_q.delete();
    repeat (3) @(posedge clk);
    check(!m_tvalid && !irq && !eqo_bus.ready, "quiet in reset under traffic");
    for (int i = 0; i < NCTR; i++) check(stat_bus.ctr[i] == '0, "counter cleared by reset");
    check(stat_bus.irq_status == '0, "interrupt status cleared by reset");
    rx_old = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    #1;
    check(eqo_bus.ready, "ready in the first cycle after reset");
    repeat (10) @(posedge clk);
    check(aborts_done == aborts_before_reset, "no abort completes after a reset ended it");
    run_phase("after reset", 2000, 60, 60, 20, 5);
    quiesce();

    $display("%0d beats in, %0d beats out", beats_in, beats_out);
    $display("%0d truncated REs out", truncated_out);
    check(truncated_out > 100, "truncated REs reach the output");
    $display("%0d REs out with COV_MISSING, %0d with no other zeroing flag", cov_missing_out,
             cov_only_out);
    check(cov_missing_out > 100 && cov_only_out > 50, "COV_MISSING REs reach the output");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_dn_out failed");
    $finish;
  end

endmodule
