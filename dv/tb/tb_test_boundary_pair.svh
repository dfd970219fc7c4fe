// Slot boundaries a few cycles apart

class tb_test_boundary_pair extends tb_test_est_skip;
  int gap;
  int write_latency;

  function new(tb_env env, string name);
    super.new(env, name);
    if (!$value$plusargs("gap=%d", gap)) gap = 1;
    if (!$test$plusargs("mode=")) mode = "idle";
  endfunction

  // Judgment cycle of a first beat taken in boundary cycle b1 with the next boundary in b2. The
  // cycles after b1 and b2 are blocked, and so are b1 + 2, where slot 11 opens after slot 10
  // closes in b1 + 1 (the cycle after b2 at a gap of 1), and b2 + 2, where slot 12 opens after
  // slot 11 closes in b2 + 1.
  function longint judge_expected(longint b1, longint b2);
    longint d = b1 + 1;
    while (d == b1 + 1 || d == b1 + 2 || d == b2 + 1 || d == b2 + 2) d++;
    return d;
  endfunction

  // Measure how many cycles the slave takes to accept a write issued from an idle port
  task measure_write();
    longint start;
    env.state.wait_cycles(4);
    start = env.state.cycle();
    env.axil.write_check(REG_IRQ_ENABLE, 32'd0, AXI_OKAY, 0);
    write_latency = int'(env.axil.last_write_cycle - start);
    env.state.wait_cycles(4);
  endtask

  // Clear EST_ERROR with a write accepted in a given cycle
  task clear_at(longint target);
    env.state.check(env.state.cycle() <= target - write_latency, $sformatf(
                    "no time left to clear EST_ERROR in cycle %0d", target));
    env.state.wait_until(target - write_latency);
    env.axil.write_check(REG_IRQ_STATUS, 32'(1 << IRQ_EST_ERROR), AXI_OKAY, 0);
    env.state.check(env.axil.last_write_cycle == target, $sformatf(
                    "EST_ERROR clear landed in cycle %0d, not %0d", env.axil.last_write_cycle,
                    target));
  endtask

  // Wait for a beat of the bus to be taken and return its cycle
  task wait_taken(longint limit, output longint taken);
    do @(posedge env.ctl.clk); while (!env.est_vif.tready && env.state.cycle() < limit);
    taken = env.est_vif.tready ? env.state.cycle() : -1;
  endtask

  // Check counter 15, or in mode current only report it. There slot 10 closes in the cycle of
  // boundary 12, which expires it, and the interface leaves open whether its bank was taken by then.
  task check_expired(longint want, string what);
    logic [31:0] value;
    if (mode != "current") begin
      env.expect_counter(CTR_BANK_EXPIRED, want, what);
      return;
    end
    env.axil.read_check(REG_CTR_BASE + 12'(4 * CTR_BANK_EXPIRED), value);
    $display("[%0d] counter 15 = %0d, not checked, because slot 10 closed in the cycle of boundary 12",
             env.state.cycle(), value);
  endtask

  // Offer the first beat of slot 11's granule for the boundary cycle b1 and follow it. Slot 11 is
  // the current slot up to that boundary, so the beat is taken there without closing slot 10. With
  // ahead set the beat comes in b1 - 1 instead and is judged in b1 as a granule of the current
  // slot, which closes slot 10 in b1. Slot 11 then opens in b1 + 2, because b1 + 1 follows a
  // boundary, so the judgment falls on the same cycle as in the first case.
  task hold_pair_beat(tb_granule granule, longint b1, longint b2, bit ahead);
    int beats = est_beats(env.nant, env.nlayer);
    longint judged = judge_expected(b1, b2);
    longint aim = ahead ? b1 - 1 : b1;
    longint first;
    longint second;
    longint last;

    env.state.wait_until(aim - 1);
    offer(granule, 0);
    wait_taken(b1 + 64, first);
    env.state.check(first == aim, $sformatf(
                    "first beat of slot 11 taken in cycle %0d, expected %0d (boundary 12 in %0d)",
                    first, aim, b1));

    // Check that the next beat waits for the judgment
    offer(granule, 1);
    wait_taken(judged + 64, second);
    env.state.check(second >= judged, $sformatf(
                    "second beat of slot 11 taken in cycle %0d, before its judgment in cycle %0d",
                    second, judged));
    if (beats > 2) drive(granule, 2, second + beats + 64, last);
    else last = second;
    env.est.idle();
    $display("[%0d] slot 11 granule 0: first beat in %0d, judged in %0d by the interface, second beat in %0d, last in %0d",
             env.state.cycle(), first, judged, second, last);
  endtask

  virtual task run();
    tb_granule list10[$];
    tb_granule list11[$];
    longint b;
    longint b1;
    longint b2;
    longint equalized;
    logic [31:0] value;

    // Three granules in 8 PRBs
    cfg = base_cfg();
    cfg.nrb = 8;
    cfg.set_alloc(0, 2, 2, 0, 6, stim.noise_for(snr_db), all_antennas());
    setup();
    env.configure(cfg);
    measure_read();
    measure_write();
    env.state.check(gap >= 1 && gap <= 3, $sformatf("gap of %0d cycles, expected 1 to 3", gap));
    env.state.check(mode == "idle" || mode == "beat" || mode == "current", $sformatf(
                    "unknown mode %s", mode));
    $display("[%0d] mode %s, boundaries 12 and 13 %0d cycles apart, budget %0d, slot of %0d cycles",
             env.state.cycle(), mode, gap, cfg.budget, sym_cycles * syms_per_slot);

    // Run slots 10 and 11, then bring boundary 13 in gap cycles after boundary 12
    env.strobe.planned = '{10, 11, 12, 13};
    env.strobe.start(10, 20);
    wait_slot(10, b);
    stim.make_granules(cfg, 10, env.epoch, list10);
    wait_slot(11, b);
    stim.make_granules(cfg, 11, env.epoch, list11);
    env.strobe.gaps = '{gap};
    b1 = env.strobe.next_boundary();
    b2 = b1 + gap;

    // Leave slot 10 open with granule 0 taken 64 cycles ahead of boundary 12, and slot 11 waiting
    // behind it. The reads below must end before the pair.
    send_ahead(list10[0], b1 - 60);
    expect_no_error("slot 10 after granule 0");
    env.axil.read_check(REG_CTR_BASE + 12'(4 * CTR_GRAN_MISSING), value);
    env.state.check(value == 0, $sformatf("counter 9 reads %0d before boundary 12", value));

    // Slot 10 closes in b1 + 1, or in b1 where slot 11's first beat comes ahead of boundary 12,
    // and slot 11 in b2 + 1, with all their outstanding granules missing
    if (mode == "beat" || mode == "current") begin
      fork
        hold_pair_beat(list11[0], b1, b2, mode == "current");
        check_boundary_close(b2, 5, 1'b0, "boundary of slot 13");
      join
    end else begin
      // Clear EST_ERROR in b2 + 2, the event cycle of slot 11's missing granules, which must win
      // over the clear. Slot 10's event comes earlier, in b1 + 2.
      clear_at(b2 + 2);
      env.state.wait_cycles(2);
      env.axil.read_check(REG_IRQ_STATUS, value);
      env.state.check(value[IRQ_EST_ERROR], $sformatf(
                      "IRQ_STATUS 0x%03h in cycle %0d after a clear in b + 2 of boundary 13 in cycle %0d, EST_ERROR expected",
                      value[IRQ_W-1:0], env.axil.last_read_cycle, b2));
      env.axil.read_check(REG_CTR_BASE + 12'(4 * CTR_GRAN_MISSING), value);
      env.state.check(value == 5, $sformatf(
                      "counter 9 reads %0d in cycle %0d after boundary 13 in cycle %0d, expected 5",
                      value, env.axil.last_read_cycle, b2));
      $display("[%0d] boundary of slot 13: EST_ERROR set after its clear in cycle %0d, counter 9 = 5",
               env.state.cycle(), b2 + 2);
    end
    env.strobe.stop();
    env.state.check(env.sb.previous().slot_num == 12 && env.sb.previous().boundary == b1 &&
                    env.sb.current().slot_num == 13 && env.sb.current().boundary == b2, $sformatf(
                    "boundaries of slots %0d and %0d in cycles %0d and %0d, expected 12 and 13 in %0d and %0d",
                    env.sb.previous().slot_num, env.sb.current().slot_num,
                    env.sb.previous().boundary, env.sb.current().boundary, b1, b2));
    check_expired(0, "slots 10 and 11 closed before a computed granule");

    // Send slot 11's granules and REs, which no longer have a context
    send_all(list11, (mode == "idle") ? 0 : 1);
    env.smp.send(stim.make_symbol(cfg, list11, 11, 0, env.epoch));
    env.drain();
    env.expect_counter(CTR_GRAN_OLD, 3, "the three granules of slot 11 after its close");
    env.expect_counter(CTR_GRAN_ACCEPTED, 1, "granule 0 of slot 10");
    env.expect_counter(CTR_RE_UNKNOWN, 8 * SC_PER_PRB, "the symbol of slot 11");

    // Run slots 12 and 13 normally
    equalized = env.sb.ctr[CTR_RE_EQUALIZED];
    run_clean_slot(12);
    run_clean_slot(13);
    env.state.check(env.sb.ctr[CTR_RE_EQUALIZED] - equalized == longint'(12 * SC_PER_PRB), $sformatf(
                    "%0d REs of slots 12 and 13 equalized, expected %0d",
                    env.sb.ctr[CTR_RE_EQUALIZED] - equalized, 12 * SC_PER_PRB));
    env.expect_counter(CTR_GRAN_ACCEPTED, 7,
                       "granule 0 of slot 10 and the three each of slots 12 and 13");
    env.expect_counter(CTR_GRAN_OLD, 3, "the three granules of slot 11");
    env.expect_counter(CTR_GRAN_MISSING, 5, "two granules of slot 10 and three of slot 11");
    env.expect_counter(CTR_GRAN_ORDER, 0, "no granule out of order");
    env.expect_counter(CTR_GRAN_EPOCH, 0, "no granule of another epoch");
    check_expired(0, "no later boundary");
    env.check_counters();
    report();
  endtask
endclass
