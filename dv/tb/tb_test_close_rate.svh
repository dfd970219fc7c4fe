// Slot boundaries faster than closes drain

class tb_test_close_rate extends tb_test_ring_order;
  int boundaries;
  int first_gap;
  int gap;
  bit gap_mix;
  tb_slot_cfg empty_cfg;

  function new(tb_env env, string name);
    super.new(env, name);
    if (!$test$plusargs("mode=")) mode = "irc";
    if (!$value$plusargs("boundaries=%d", boundaries)) boundaries = 8;
    if (!$value$plusargs("first_gap=%d", first_gap)) first_gap = 64;
    if (!$value$plusargs("gap=%d", gap)) gap = 20;
    gap_mix = $test$plusargs("gap_mix");
    if (!$test$plusargs("re_delay=")) re_delay = 0;
  endfunction

  // One IRC allocation of 2 layers over 4 PRBs (one group, two granules), or one MMSE
  // allocation of 4 layers with a single granule
  function tb_slot_cfg rate_cfg();
    tb_slot_cfg c = base_cfg();
    c.budget = 20000;
    case (mode)
      "irc", "empty": begin
        c.nrb = 4;
        c.set_alloc(0, 2, 2, 0, 4, stim.noise_for(snr_db), all_antennas());
        c.set_irc(0, 4);
      end
      "mmse": begin
        c.nrb = 2;
        c.set_alloc(0, 4, 2, 0, 2, stim.noise_for(snr_db), all_antennas());
      end
      default: $fatal(1, "unknown close_rate mode %s", mode);
    endcase
    return c;
  endfunction

  // Wait for a boundary and print its gap
  task next_rate_slot(int want);
    longint prior = last_boundary;
    next_slot(want);
    $display("[%0d] boundary of slot %0d, %0d cycles after the one before", env.state.cycle(), want,
             last_boundary - prior);
  endtask

  // Send a slot's whole list and nothing else
  task send_list();
    tb_granule list[$];
    int tag = env.sb.current().slot_num;
    stim.make_granules(cfg, tag, env.epoch, list);
    foreach (list[i]) env.est.send(list[i]);
    $display("[%0d] slot %0d: %0d entries queued, no REs", env.state.cycle(), tag, list.size());
  endtask

  // Commit a table by its allocation 0 word, the only shadow field that differs
  task commit_word(tb_slot_cfg next);
    env.axil.write_check(REG_SH_DESC_BASE, next.desc_word(0, 0));
    env.commit(next);
  endtask

  // Bring slots 1 to the last gap cycles apart, or 1, 2 and 3 cycles in turn with gap_mix. Only
  // MMSE slots send estimates on the way.
  task run_fast();
    env.strobe.planned = '{0};
    env.strobe.gaps = '{first_gap};
    for (int n = 1; n <= boundaries; n++) begin
      env.strobe.planned.push_back(n);
      if (n < boundaries) env.strobe.gaps.push_back(gap_mix ? 1 + (n - 1) % 3 : gap);
    end
    env.strobe.start(0, 20);
    next_slot(0);
    send_list();
    for (int n = 1; n < boundaries; n++) begin
      next_rate_slot(n);
      if (mode == "mmse") send_list();
    end
    next_rate_slot(boundaries);
    env.strobe.stop();
  endtask

  // Run the slots between the first and the last with an empty table. Each table change needs a
  // validation of V cycles, so slot 1 comes V cycles after slot 0, and the last slot V cycles
  // after slot 1.
  task run_empty();
    empty_cfg = cfg.copy();
    empty_cfg.enable[0] = 1'b0;
    env.strobe.planned = '{0};
    for (int n = 1; n <= boundaries; n++) env.strobe.planned.push_back(n);
    env.strobe.start(0, 20);
    next_slot(0);
    send_list();
    commit_word(empty_cfg);
    env.strobe.boundary_in(int'(env.commit_ready - env.state.cycle()) + 4);

    for (int n = 1; n < boundaries - 1; n++) env.strobe.gaps.push_back(gap);
    next_rate_slot(1);
    env.state.check(env.sb.current().nlist == 0, "slot 1 does not run the empty table");
    commit_word(cfg);
    for (int n = 2; n < boundaries; n++) next_rate_slot(n);
    env.strobe.boundary_in(int'(env.commit_ready - env.state.cycle()) + 4);
    next_rate_slot(boundaries);
    env.strobe.stop();
    env.state.check(env.sb.current().nlist == cfg.list_total(), $sformatf(
                    "slot %0d does not run the table of slot 0", boundaries));
  endtask

  virtual task run();
    logic [31:0] estimate;
    int zero_counters[] = '{
        CTR_RE_UNCOVERED,
        CTR_RE_LATE,
        CTR_RE_EPOCH,
        CTR_RE_UNKNOWN,
        CTR_RE_MISSING,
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
    int middle_slots;
    logic [31:0] dropped;

    cfg = rate_cfg();
    grans = cfg.list_total() - cfg.cov_total();
    groups = cfg.cov_total();
    env.state.check(cfg.layers[0] <= env.nlayer, $sformatf(
                    "mode %s needs %0d layers, the build has %0d", mode, cfg.layers[0], env.nlayer));
    setup();
    env.configure(cfg);
    env.axil.read_check(REG_ESTIMATE, estimate);
    $display("[%0d] mode %s: %0d granules, %0d covariance entries, BUDGET %0d, ESTIMATE %0d, slots 1 to %0d %0s cycles apart",
             env.state.cycle(), mode, grans, groups, cfg.budget, estimate[19:0], boundaries,
             gap_mix ? "1, 2 and 3" : $sformatf("%0d", gap));
    fork
      watch_est();
    join_none
    if (mode == "empty") run_empty();
    else run_fast();
    traffic_slot();

    // Slots between the first and the last with the table and no estimates leave their whole list
    // missing
    middle_slots = (mode == "empty") ? 0 : boundaries - 1;
    empty_slots = (mode == "mmse") ? 0 : middle_slots;
    env.check_counters();
    foreach (zero_counters[i]) expect_count(zero_counters[i], 0);
    expect_count(CTR_RE_OUT, equalized_total);
    expect_count(CTR_RE_EQUALIZED, equalized_total);
    expect_count(CTR_COV_ACCEPTED, 2 * groups);
    expect_count(CTR_COV_MISSING, longint'(empty_slots) * groups);

    // A full granule store can hold an MMSE granule past its slot's close, which drops it on
    // counter 7 and leaves it missing on counter 9. Every other granule must be accepted.
    if (mode == "mmse") begin
      env.axil.read_check(REG_CTR_BASE + 12'(4 * CTR_GRAN_OLD), dropped);
      $display("[%0d] %0d granules of slots 1 to %0d dropped after their slot closed",
               env.state.cycle(), dropped, boundaries - 1);
    end else begin
      dropped = 0;
    end
    expect_count(CTR_GRAN_OLD, dropped);
    expect_count(CTR_GRAN_ACCEPTED, longint'(2 + middle_slots - empty_slots) * grans - dropped);
    expect_count(CTR_GRAN_MISSING, longint'(empty_slots) * grans + dropped);
    $display("[%0d] slot %0d: %0d REs equalized, longest estimate stall %0d cycles from cycle %0d",
             env.state.cycle(), boundaries, equalized_total, stall_longest, stall_from);
    report();
  endtask
endclass
