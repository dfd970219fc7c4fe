// Ring entries of a slot whose granules never come

class tb_test_ring_order extends tb_test;
  string mode;
  int gap_min;
  int gap_max;
  int re_delay;
  tb_slot_cfg cfg;
  int traffic_slots;
  int empty_slots;
  longint equalized_total;
  longint last_boundary;

  // Longest run of an offered estimate beat with s_axis_est_tready low
  longint stall_longest;
  longint stall_from;
  longint entries_taken;

  function new(tb_env env, string name);
    super.new(env, name);
    if (!$value$plusargs("mode=%s", mode)) mode = "order";
    if (!$value$plusargs("gap_min=%d", gap_min)) gap_min = 30;
    if (!$value$plusargs("gap_max=%d", gap_max)) gap_max = 80;
    if (!$value$plusargs("re_delay=%d", re_delay)) re_delay = 50;
    if (!$test$plusargs("lead=")) intake_lead = int'(LEAD_RESET);

    // Keep symbol strobes from bringing a boundary of their own while a slot drains
    if (!$test$plusargs("syms=")) syms_per_slot = 14;
    env.strobe.syms_per_slot = syms_per_slot;
  endfunction

  // One IRC allocation of 2 layers over 12 PRBs: 3 groups of 4 PRBs, 6 granules of 2
  function tb_slot_cfg ring_cfg();
    tb_slot_cfg c = base_cfg();
    c.nrb = 12;
    c.budget = 20000;
    c.set_alloc(0, 2, 2, 0, 12, stim.noise_for(snr_db), all_antennas());
    c.set_irc(0, 4);
    return c;
  endfunction

  // Log every entry whose first beat is taken, and keep the longest estimate stall
  task watch_est();
    longint run_from = -1;
    bit first = 1'b1;
    forever begin
      @(posedge env.ctl.clk);
      if (env.est_vif.tvalid && !env.est_vif.tready) begin
        if (run_from < 0) run_from = env.state.cycle();
        if (env.state.cycle() - run_from + 1 > stall_longest) begin
          stall_longest = env.state.cycle() - run_from + 1;
          stall_from = run_from;
        end
      end else begin
        run_from = -1;
      end
      if (env.est_vif.tvalid && env.est_vif.tready) begin
        if (first) begin
          $display("[%0d] entry slot %0d alloc %0d index %0d%0s: first beat taken, %0d cycles after the last boundary",
                   env.state.cycle(), env.est_vif.tuser[7:0], env.est_vif.tuser[15:12],
                   env.est_vif.tuser[24:16], env.est_vif.tuser[25] ? " (covariance)" : "",
                   env.state.cycle() - last_boundary);
        end
        if (env.est_vif.tlast) entries_taken++;
        first = env.est_vif.tlast;
      end
    end
  endtask

  // Wait for the next boundary and check its slot number
  task next_slot(int want);
    env.wait_boundary();
    last_boundary = env.sb.current().boundary;
    env.state.check(env.sb.current().slot_num == want, $sformatf(
                    "slot %0d began, expected slot %0d", env.sb.current().slot_num, want));
  endtask

  // Send a slot's covariance entries and none of its granules
  task send_covs();
    tb_granule list[$];
    int tag = env.sb.current().slot_num;
    stim.make_covs(cfg, tag, env.epoch, list);
    foreach (list[i]) env.est.send(list[i]);
    $display("[%0d] slot %0d: %0d covariance entries queued, no granules", env.state.cycle(), tag,
             list.size());
  endtask

  // Send a slot's whole list, then one symbol, and require every RE equalized
  task traffic_slot();
    tb_granule list[$];
    tb_slot_rec rec = env.sb.current();
    longint open_before = env.model.ambiguous;
    longint taken_before = entries_taken;
    longint covered = 0;
    longint first_sample;
    longint deadline;
    int accepted;
    int tag = rec.slot_num;

    for (int a = 0; a < NALLOC; a++) if (cfg.enable[a]) covered += cfg.prb_count[a] * SC_PER_PRB;
    stim.make_granules(cfg, tag, env.epoch, list);
    foreach (list[i]) env.est.send(list[i]);
    $display("[%0d] slot %0d (boundary %0d): %0d entries queued", env.state.cycle(), tag, rec.index,
             list.size());

    // Send the symbol after the entries have started
    env.state.wait_cycles(re_delay);
    env.smp.send(stim.make_symbol(cfg, list, tag, 0, env.epoch));
    do @(posedge env.ctl.clk); while (!(env.smp_vif.tvalid && env.smp_vif.tready));
    first_sample = env.state.cycle();
    deadline = first_sample + cfg.budget;
    $display("[%0d] slot %0d: symbol of %0d REs started, deadline in cycle %0d", env.state.cycle(),
             tag, covered, deadline);

    // Every entry must be accepted, ahead of any timed close, for the REs to be equalized
    while (env.est.busy > 0 && env.state.cycle() < deadline - 1) @(posedge env.ctl.clk);
    env.state.wait_cycles(2);
    accepted = 0;
    foreach (rec.result[p]) if (rec.result[p] != null && !rec.missing[p] && !rec.either[p]) accepted++;
    env.state.check(accepted == list.size(), $sformatf(
                    "slot %0d: %0d of %0d entries accepted, %0d taken by cycle %0d (deadline %0d); s_axis_est_tready low with a beat offered for %0d cycles from cycle %0d",
                    tag, accepted, list.size(), entries_taken - taken_before, env.state.cycle(),
                    deadline, stall_longest, stall_from));
    $display("[%0d] slot %0d: all %0d entries accepted, longest estimate stall so far %0d cycles from cycle %0d",
             env.state.cycle(), tag, list.size(), stall_longest, stall_from);

    env.drain(cfg.budget + 8000);
    env.state.check(rec.equalized == covered && env.model.ambiguous == open_before, $sformatf(
                    "slot %0d (boundary %0d): %0d of %0d REs equalized, %0d left open by the model",
                    tag, rec.index, rec.equalized, covered, env.model.ambiguous - open_before));
    equalized_total += covered;
    traffic_slots++;
    $display("[%0d] slot %0d (boundary %0d): %0d REs equalized with its own weights",
             env.state.cycle(), tag, rec.index, covered);
  endtask

  // Read a counter that must hold a given value, and compare it with the model where it decides
  task expect_count(int index, longint want);
    logic [31:0] value;
    env.model.settle(env.state.cycle());
    env.axil.read_check(REG_CTR_BASE + 12'(4 * index), value);
    env.state.check(longint'(value) == want, $sformatf(
                    "counter %0d is %0d, expected %0d", index, value, want));
    if (!env.model.check_counter(index, value)) begin
      $display("[%0d] counter %0d = %0d, left open by the model", env.state.cycle(), index, value);
    end
  endtask

  // Slots 0, 127, 254 and 1, where slot 0 sends its covariance entries alone
  task run_order();
    int numbers[$] = '{127, 254, 1};
    env.strobe.planned = '{0, 127, 254, 1};
    env.strobe.gaps = '{3 * cov_beats(env.nant) + 34, 30, 30};
    env.strobe.start(0, 20);
    next_slot(0);
    send_covs();
    foreach (numbers[i]) begin
      longint prior = last_boundary;
      next_slot(numbers[i]);
      $display("[%0d] boundary of slot %0d, %0d cycles after the one before", env.state.cycle(),
               numbers[i], last_boundary - prior);
    end
    env.strobe.stop();
    empty_slots = 2;
    traffic_slot();
  endtask

  // Slot 0 with its covariance entries alone, then 256 boundaries whose numbers come round to
  // slot 4, then slots 4 to 7 with traffic
  task run_wrap();
    env.strobe.planned = '{0};
    for (int n = 5; n < 256 + 5; n++) env.strobe.planned.push_back(n % 256);

    // Leave time for slot 0's entries before the first short gap
    env.strobe.gaps = '{3 * cov_beats(env.nant) + 34};
    for (int n = 1; n < 256; n++) env.strobe.gaps.push_back($urandom_range(gap_max, gap_min));
    env.strobe.start(0, 20);
    next_slot(0);
    send_covs();
    for (int n = 0; n < 256; n++) begin
      next_slot((n + 5) % 256);
      if ((n + 1) % 64 == 0 || n == 255) begin
        $display("[%0d] %0d of 256 boundaries without estimates, now slot %0d", env.state.cycle(),
                 n + 1, (n + 5) % 256);
      end
    end
    empty_slots = 255;
    traffic_slot();
    for (int n = 5; n <= 7; n++) begin
      env.strobe.boundary_in($urandom_range(gap_max, gap_min));
      next_slot(n);
      traffic_slot();
    end
    env.strobe.stop();
  endtask

  virtual task run();
    logic [31:0] estimate;
    int zero_counters[] = '{
        CTR_RE_UNCOVERED,
        CTR_RE_LATE,
        CTR_RE_EPOCH,
        CTR_RE_UNKNOWN,
        CTR_RE_MISSING,
        CTR_GRAN_OLD,
        CTR_GRAN_ORDER,
        CTR_GRAN_EPOCH,
        CTR_RE_ABORTED,
        CTR_GRAN_ABORTED,
        CTR_RE_TRUNCATED,
        CTR_COV_DROPPED,
        CTR_RE_COV_MISSING
    };
    int grans;
    int groups;

    cfg = ring_cfg();
    grans = cfg.list_total() - cfg.cov_total();
    groups = cfg.cov_total();
    setup();
    env.configure(cfg);
    env.axil.read_check(REG_ESTIMATE, estimate);
    $display("[%0d] mode %s: %0d granules, %0d covariance entries, BUDGET %0d, ESTIMATE %0d",
             env.state.cycle(), mode, grans, groups, cfg.budget, estimate[19:0]);
    fork
      watch_est();
    join_none
    case (mode)
      "order": run_order();
      "wrap": run_wrap();
      default: $fatal(1, "unknown ring_order mode %s", mode);
    endcase

    // Compare every counter, then those that this traffic fixes
    env.check_counters();
    foreach (zero_counters[i]) expect_count(zero_counters[i], 0);
    expect_count(CTR_RE_OUT, equalized_total);
    expect_count(CTR_RE_EQUALIZED, equalized_total);
    expect_count(CTR_GRAN_ACCEPTED, longint'(traffic_slots) * grans);
    expect_count(CTR_COV_ACCEPTED, longint'(traffic_slots + 1) * groups);
    expect_count(CTR_GRAN_MISSING, longint'(empty_slots + 1) * grans);
    expect_count(CTR_COV_MISSING, longint'(empty_slots) * groups);
    $display("[%0d] %0d slots with traffic, %0d REs equalized, longest estimate stall %0d cycles from cycle %0d",
             env.state.cycle(), traffic_slots, equalized_total, stall_longest, stall_from);
    report();
  endtask
endclass
