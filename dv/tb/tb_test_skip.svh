// Skipped slot numbers

class tb_test_skip extends tb_test;
  int nrb_short;

  function new(tb_env env, string name);
    super.new(env, name);
    if (!$value$plusargs("nrb=%d", nrb_short)) nrb_short = (env.nrb_max < 24) ? env.nrb_max : 24;
  endfunction

  // One allocation at each edge of the carrier, with the middle uncovered
  function tb_slot_cfg edge_cfg();
    tb_slot_cfg cfg = base_cfg();
    int quarter = nrb_short / 4;
    cfg.nrb = nrb_short;
    cfg.set_alloc(0, layers, 2, 0, quarter, stim.noise_for(snr_db), all_antennas());
    cfg.set_alloc(1, (layers == 1) ? 2 : 1, 2, nrb_short - quarter, quarter, stim.noise_for(snr_db),
                  all_antennas());
    return cfg;
  endfunction

  // Wait for every RE to leave, which must happen before the next boundary
  task settle_slot(string what);
    longint limit = env.strobe.next_boundary();
    while ((env.smp.busy > 0 || env.sb.expected.size() > 0) && env.state.cycle() < limit) begin
      @(posedge env.ctl.clk);
    end
    env.state.check(env.smp.busy == 0 && env.sb.expected.size() == 0, $sformatf(
                    "%0d symbols not taken and %0d REs still outstanding at the boundary of cycle %0d after %s",
                    env.smp.busy, env.sb.expected.size(), limit, what));
    $display("[%0d] %s: every RE has left", env.state.cycle(), what);
  endtask

  // Send one symbol of a slot and let its REs leave
  task send_symbol(tb_slot_cfg cfg, tb_granule list[$], int tag, int sym, string what);
    env.smp.send(stim.make_symbol(cfg, list, tag, sym, env.epoch));
    $display("[%0d] slot %0d symbol %0d sent, %s", env.state.cycle(), tag, sym, what);
    settle_slot(what);
  endtask

  virtual task run();
    tb_slot_cfg cfg = edge_cfg();
    tb_granule list[$];
    tb_granule skipped;
    longint late_before;
    longint covered = longint'(2 * (nrb_short / 4) * SC_PER_PRB);
    int numbers[$] = '{3, 4, 6, 9};

    setup();
    env.configure(cfg);
    foreach (numbers[i]) env.strobe.planned.push_back(numbers[i]);
    env.strobe.start(first_slot, 20);

    // Slot 3 equalizes one symbol
    env.wait_boundary();
    stim.make_granules(cfg, 3, env.epoch, list);
    foreach (list[i]) env.est.send(list[i]);
    send_symbol(cfg, list, 3, 0, "slot 3 before the skip");

    // Slot 4 gets no estimates, so its intake is still open at boundary 6. A granule of the
    // skipped slot 5 waits with tready low until then and is dropped.
    env.wait_boundary();
    env.state.check(env.sb.current().slot_num == 4, "slot 4 did not follow slot 3");
    wait_symbol(syms_per_slot - 1);
    skipped = new(5, env.epoch, 0, 0);
    stim.rayleigh(skipped, layers);
    env.est.send(skipped);
    $display("[%0d] granule of the skipped slot 5 queued", env.state.cycle());

    // Boundary 6 closes the intake of slot 4 and expires it while it becomes previous, so its
    // REs are known but have no bank and leave late
    env.wait_boundary();
    env.state.check(env.sb.current().slot_num == 6, "slot 6 did not follow slot 4");
    stim.make_granules(cfg, 4, env.epoch, list);
    late_before = env.sb.ctr[CTR_RE_LATE];
    send_symbol(cfg, list, 4, 1, "slot 4 after its expiry");
    env.state.check(env.sb.ctr[CTR_RE_LATE] - late_before == covered, $sformatf(
                    "%0d late REs of slot 4, expected %0d", env.sb.ctr[CTR_RE_LATE] - late_before,
                    covered));
    stim.make_granules(cfg, 6, env.epoch, list);
    foreach (list[i]) env.est.send(list[i]);
    send_symbol(cfg, list, 6, 2, "slot 6 after the skip");

    // Boundary 9 expires slot 6 at once, so its REs leave late too
    env.wait_boundary();
    env.state.check(env.sb.current().slot_num == 9, "slot 9 did not follow slot 6");
    late_before = env.sb.ctr[CTR_RE_LATE];
    send_symbol(cfg, list, 6, 0, "slot 6 after its expiry");
    env.state.check(env.sb.ctr[CTR_RE_LATE] - late_before == covered, $sformatf(
                    "%0d late REs of slot 6, expected %0d", env.sb.ctr[CTR_RE_LATE] - late_before,
                    covered));
    stim.make_granules(cfg, 9, env.epoch, list);
    foreach (list[i]) env.est.send(list[i]);
    send_symbol(cfg, list, 9, 1, "slot 9");

    // Slot 10 follows in order, so slot 9 keeps its bank as the previous slot
    env.wait_boundary();
    env.state.check(env.sb.current().slot_num == 10, "slot 10 did not follow slot 9");
    send_symbol(cfg, list, 9, 2, "slot 9 as the previous slot");
    stim.make_granules(cfg, 10, env.epoch, list);
    foreach (list[i]) env.est.send(list[i]);
    send_symbol(cfg, list, 10, 0, "slot 10");
    env.drain();
    env.check_counters();
    env.state.check(env.sb.ctr[CTR_RE_LATE] == 2 * covered, $sformatf(
                    "%0d late REs, expected %0d", env.sb.ctr[CTR_RE_LATE], 2 * covered));
    report();
  endtask
endclass
