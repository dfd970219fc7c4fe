// Slot numbers that come round again

class tb_test_slot_wrap extends tb_test;
  string mode;
  int passes;
  int gap_min;
  int gap_max;
  int traffic_slots;
  int empty_banks;
  longint equalized_total;

  function new(tb_env env, string name);
    super.new(env, name);
    if (!$value$plusargs("mode=%s", mode)) mode = "irc";
    if (!$value$plusargs("passes=%d", passes)) passes = (mode == "mmse") ? 2 : 1;
    if (!$value$plusargs("gap_min=%d", gap_min)) gap_min = 30;
    if (!$value$plusargs("gap_max=%d", gap_max)) gap_max = 80;
    if (!$test$plusargs("first_slot=")) first_slot = 4;

    // Keep the reset intake lead, because a lead above the MMSE budget of 3,000 cycles would close
    // each intake a few cycles after the first RE of the slot arrives
    if (!$test$plusargs("lead=")) intake_lead = int'(LEAD_RESET);
  endfunction

  // Four PRBs, in one IRC allocation or in two MMSE allocations
  function tb_slot_cfg wrap_cfg();
    tb_slot_cfg cfg = base_cfg();
    cfg.nrb = 4;
    case (mode)
      "irc": begin
        cfg.budget = 20000;
        cfg.set_alloc(0, 2, 2, 0, 4, stim.noise_for(snr_db), all_antennas());
        cfg.set_irc(0, 4);
      end
      "mmse": begin
        cfg.budget = 3000;
        cfg.set_alloc(0, 2, 2, 0, 2, stim.noise_for(snr_db), all_antennas());
        cfg.set_alloc(1, 1, 1, 2, 2, stim.noise_for(snr_db), all_antennas());
      end
      default: $fatal(1, "unknown slot_wrap mode %s", mode);
    endcase
    return cfg;
  endfunction

  // Bring on boundaries with no traffic, each 30 to 80 cycles after the one before. After more
  // than one, the slot before the next one had no traffic and its intake is still open. The first
  // granule of the next slot closes it, so it takes a bank with no granules that no RE takes, and
  // counter 15 counts that bank when it expires.
  task advance(int count);
    if (count > 1) empty_banks++;
    for (int n = 0; n < count; n++) begin
      int want = (env.sb.current().slot_num + 1) % 256;
      env.strobe.boundary_in($urandom_range(gap_max, gap_min));
      env.wait_boundary();
      env.state.check(env.sb.current().slot_num == want, $sformatf(
                      "slot %0d began, expected slot %0d", env.sb.current().slot_num, want));
      if ((n + 1) % 64 == 0 || n + 1 == count) begin
        $display("[%0d] %0d of %0d boundaries without traffic, now slot %0d", env.state.cycle(),
                 n + 1, count, want);
      end
    end
  endtask

  // Send one slot's entries and one symbol at its start, then require every RE equalized
  task traffic_slot(tb_slot_cfg cfg);
    tb_granule list[$];
    tb_slot_rec rec = env.sb.current();
    longint open_before = env.model.ambiguous;
    longint covered = 0;
    int tag = rec.slot_num;

    for (int a = 0; a < NALLOC; a++) if (cfg.enable[a]) covered += cfg.prb_count[a] * SC_PER_PRB;
    stim.make_granules(cfg, tag, env.epoch, list);
    foreach (list[i]) env.est.send(list[i]);
    env.smp.send(stim.make_symbol(cfg, list, tag, 0, env.epoch));
    $display("[%0d] slot %0d (boundary %0d): %0d entries and %0d REs queued", env.state.cycle(), tag,
             rec.index, list.size(), covered);

    // Late REs leave only at their deadline, so the drain allows the whole budget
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

  virtual task run();
    tb_slot_cfg cfg = wrap_cfg();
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

    setup();
    env.configure(cfg);
    env.axil.read_check(REG_ESTIMATE, estimate);
    $display("[%0d] %s table: %0d granules, %0d covariance entries, BUDGET %0d, ESTIMATE %0d",
             env.state.cycle(), mode, cfg.list_total() - cfg.cov_total(), cfg.cov_total(),
             cfg.budget, estimate[19:0]);
    env.strobe.start(first_slot, 20);
    env.wait_boundary();

    for (int pass = 0; pass < passes; pass++) begin
      // Return to the first slot number after the slots of the pass before
      if (pass > 0) advance((first_slot - env.sb.current().slot_num + 256) % 256);
      $display("[%0d] pass %0d of %0d", env.state.cycle(), pass + 1, passes);
      traffic_slot(cfg);

      // The number comes round to the same slot with no traffic in between
      advance(256);
      traffic_slot(cfg);
      for (int n = 1; n <= 3; n++) begin
        advance(1);
        traffic_slot(cfg);
      end
    end

    // Compare every counter, then those that this traffic must leave at zero
    env.check_counters();
    foreach (zero_counters[i]) expect_count(zero_counters[i], 0);
    expect_count(CTR_BANK_EXPIRED, empty_banks);
    expect_count(CTR_RE_OUT, equalized_total);
    expect_count(CTR_RE_EQUALIZED, equalized_total);
    expect_count(CTR_GRAN_ACCEPTED, longint'(traffic_slots) * (cfg.list_total() - cfg.cov_total()));
    expect_count(CTR_COV_ACCEPTED, longint'(traffic_slots) * cfg.cov_total());
    $display("[%0d] %0d slots with traffic, %0d REs equalized, no RE late or zeroed, %0d empty banks expired",
             env.state.cycle(), traffic_slots, equalized_total, empty_banks);
    report();
  endtask
endclass
