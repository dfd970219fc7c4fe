// Intake closes at boundaries that skip slot numbers

class tb_test_est_skip extends tb_test;
  tb_slot_cfg cfg;
  string mode;
  int read_latency;

  function new(tb_env env, string name);
    super.new(env, name);
    if (!$value$plusargs("mode=%s", mode)) mode = "close";
  endfunction

  // Measure how many cycles the slave takes to accept a read issued from an idle port
  task measure_read();
    logic [31:0] value;
    longint start;
    env.state.wait_cycles(4);
    start = env.state.cycle();
    env.axil.read_check(REG_IRQ_ENABLE, value);
    read_latency = int'(env.axil.last_read_cycle - start);
    env.state.wait_cycles(4);
  endtask

  // Read a register in a given cycle. The model decides estimate counters only once traffic has
  // settled, so the cycle of the read is judged against the interface figures here.
  task read_at(logic [11:0] addr, longint target, output logic [31:0] value);
    env.state.check(env.state.cycle() <= target - read_latency, $sformatf(
                    "no time left to read 0x%03h in cycle %0d", addr, target));
    env.state.wait_until(target - read_latency);
    env.axil.read_check(addr, value);
    env.state.check(env.axil.last_read_cycle == target, $sformatf(
                    "read of 0x%03h landed in cycle %0d, not %0d", addr,
                    env.axil.last_read_cycle, target));
  endtask

  // Counter 9 reads its new value from b + 4 after a close in b + 1, and EST_ERROR from b + 3
  task check_boundary_close(longint b, longint missing, bit error_before, string what);
    logic [31:0] value;
    read_at(REG_CTR_BASE + 12'(4 * CTR_GRAN_MISSING), b + 4, value);
    env.state.check(longint'(value) == missing, $sformatf(
                    "%s: counter 9 reads %0d in b + 4 of the boundary in cycle %0d, expected %0d",
                    what, value, b, missing));
    read_at(REG_IRQ_STATUS, env.state.cycle() + read_latency + 1, value);
    env.state.check(value[IRQ_EST_ERROR] == (missing > 0 || error_before), $sformatf(
                    "%s: IRQ_STATUS 0x%03h after the boundary in cycle %0d, EST_ERROR expected %0d",
                    what, value[IRQ_W-1:0], b, missing > 0 || error_before));
    $display("[%0d] %s: counter 9 = %0d in cycle %0d, IRQ_STATUS 0x%03h", env.state.cycle(), what,
             missing, b + 4, value[IRQ_W-1:0]);
  endtask

  task expect_no_error(string what);
    logic [31:0] value;
    env.axil.read_check(REG_IRQ_STATUS, value);
    env.state.check(!value[IRQ_EST_ERROR], $sformatf(
                    "%s: IRQ_STATUS 0x%03h has EST_ERROR set", what, value[IRQ_W-1:0]));
  endtask

  // Send list positions from..to and wait until the last beat is taken
  task send_all(tb_granule list[$], int from = 0, int to = -1);
    if (to < 0) to = list.size() - 1;
    for (int p = from; p <= to; p++) env.est.send(list[p]);
    while (env.est.busy > 0) @(posedge env.ctl.clk);
  endtask

  // Send a granule whose last beat is taken in cycle b - 4, so that the intake takes it before the
  // close in b + 1 and the weight path has not started its bank by b
  task send_ahead(tb_granule granule, longint b);
    longint last = -1;
    env.state.check(env.state.cycle() < b - 200, $sformatf(
                    "no time left to end a granule in cycle %0d", b - 4));
    env.state.wait_until(b - 200);
    env.est.last_at = b - 4;
    env.est.send(granule);
    while (env.est.busy > 0) begin
      @(posedge env.ctl.clk);
      if (env.est_vif.tvalid && env.est_vif.tready && env.est_vif.tlast) last = env.state.cycle();
    end
    env.state.check(last == b - 4, $sformatf(
                    "granule %0d of slot %0d ended in cycle %0d, aimed at %0d", granule.gidx,
                    granule.slot_tag, last, b - 4));
  endtask

  task wait_slot(int slot_num, output longint b);
    env.wait_boundary();
    b = env.sb.current().boundary;
    env.state.check(env.sb.current().slot_num == slot_num, $sformatf(
                    "boundary of slot %0d in cycle %0d, expected slot %0d",
                    env.sb.current().slot_num, b, slot_num));
    $display("[%0d] slot %0d begins in cycle %0d", env.state.cycle(), slot_num, b);
  endtask

  // Equalize one symbol of a slot with all its estimates
  task run_clean_slot(int slot_num);
    tb_granule list[$];
    stim.make_granules(cfg, slot_num, env.epoch, list);
    send_all(list);
    env.smp.send(stim.make_symbol(cfg, list, slot_num, 0, env.epoch));
    env.drain();
  endtask

  // Slot 10 takes granule 0 and the next boundary names slot 12, which closes slot 10's intake.
  // Where computed is set, granule 0 comes half a budget ahead of that boundary, long enough for
  // it to be computed if its block were closed. The three granules of slot 10 form one inverter
  // block, which waits for granule 2 or the close, so no granule is computed and no bank is taken
  // before the boundary. Slot 10 then holds no bank, and counter 15 stays 0 in both modes.
  task run_close(bit computed);
    tb_granule list[$];
    longint b;
    longint equalized;

    env.strobe.planned = '{10, 12};
    env.strobe.start(10, 20);
    wait_slot(10, b);
    stim.make_granules(cfg, 10, env.epoch, list);

    // Send granule 0 within BUDGET of the next boundary, so that no timer closes slot 10 first
    if (computed) begin
      env.state.wait_until(env.strobe.next_boundary() - cfg.budget / 2);
      send_all(list, 0, 0);
    end else begin
      send_ahead(list[0], env.strobe.next_boundary());
    end
    expect_no_error("slot 10 after granule 0");

    wait_slot(12, b);
    env.strobe.stop();
    check_boundary_close(b, 2, 1'b0, "boundary of slot 12");
    env.expect_counter(CTR_BANK_EXPIRED, 0, "slot 10 with its block still open");

    // Send granules 1 and 2 after the close
    send_all(list, 1);
    env.state.wait_cycles(20);
    env.expect_counter(CTR_GRAN_OLD, 2, "granules 1 and 2 of slot 10 after its close");
    env.expect_counter(CTR_GRAN_ACCEPTED, 1, "granule 0 of slot 10");

    // Run slot 12 normally
    equalized = env.sb.ctr[CTR_RE_EQUALIZED];
    run_clean_slot(12);
    env.state.check(env.sb.ctr[CTR_RE_EQUALIZED] - equalized == longint'(6 * SC_PER_PRB), $sformatf(
                    "%0d REs of slot 12 equalized, expected %0d",
                    env.sb.ctr[CTR_RE_EQUALIZED] - equalized, 6 * SC_PER_PRB));
    env.expect_counter(CTR_GRAN_ACCEPTED, 4, "granule 0 of slot 10 and the three of slot 12");
    env.expect_counter(CTR_GRAN_OLD, 2, "granules 1 and 2 of slot 10");
    env.expect_counter(CTR_GRAN_MISSING, 2, "granules 1 and 2 of slot 10");
  endtask

  // Slot 10 takes all three granules half a budget ahead of boundary 12. Their block is closed by
  // granule 2 and written well before the boundary, so the bank is ready when it expires there and
  // counter 15 counts it.
  task run_complete();
    tb_granule list[$];
    longint b;
    longint equalized;

    env.strobe.planned = '{10, 12};
    env.strobe.start(10, 20);
    wait_slot(10, b);
    stim.make_granules(cfg, 10, env.epoch, list);
    env.state.wait_until(env.strobe.next_boundary() - cfg.budget / 2);
    send_all(list);
    env.state.wait_cycles(20);
    env.expect_counter(CTR_GRAN_ACCEPTED, 3, "the three granules of slot 10");
    expect_no_error("slot 10 after its granules");

    wait_slot(12, b);
    env.strobe.stop();
    check_boundary_close(b, 0, 1'b0, "boundary of slot 12");
    env.expect_counter(CTR_BANK_EXPIRED, 1, "the ready bank of slot 10");

    equalized = env.sb.ctr[CTR_RE_EQUALIZED];
    run_clean_slot(12);
    env.state.check(env.sb.ctr[CTR_RE_EQUALIZED] - equalized == longint'(6 * SC_PER_PRB), $sformatf(
                    "%0d REs of slot 12 equalized, expected %0d",
                    env.sb.ctr[CTR_RE_EQUALIZED] - equalized, 6 * SC_PER_PRB));
    env.expect_counter(CTR_GRAN_ACCEPTED, 6, "the three granules each of slots 10 and 12");
    env.expect_counter(CTR_GRAN_MISSING, 0, "no granule missing");
    env.expect_counter(CTR_BANK_EXPIRED, 1, "the ready bank of slot 10");
  endtask

  // Slot 10 takes one granule, so slot 11 waits. Boundary 13 closes both intakes at once.
  task run_waiting();
    tb_granule list10[$];
    tb_granule list11[$];
    longint b;
    longint equalized;

    env.strobe.planned = '{10, 11, 13};
    env.strobe.start(10, 20);
    wait_slot(10, b);
    stim.make_granules(cfg, 10, env.epoch, list10);
    wait_slot(11, b);
    stim.make_granules(cfg, 11, env.epoch, list11);

    // End granule 0 of slot 10 just ahead of boundary 13
    send_ahead(list10[0], env.strobe.next_boundary());
    expect_no_error("slot 10 after granule 0");

    wait_slot(13, b);
    env.strobe.stop();
    check_boundary_close(b, 5, 1'b0, "boundary of slot 13");

    // Send slot 11's granules after its close
    send_all(list11);
    env.state.wait_cycles(20);
    env.expect_counter(CTR_GRAN_OLD, 3, "the three granules of slot 11 after its close");
    env.expect_counter(CTR_GRAN_ACCEPTED, 1, "granule 0 of slot 10");

    equalized = env.sb.ctr[CTR_RE_EQUALIZED];
    run_clean_slot(13);
    env.state.check(env.sb.ctr[CTR_RE_EQUALIZED] - equalized == longint'(6 * SC_PER_PRB), $sformatf(
                    "%0d REs of slot 13 equalized, expected %0d",
                    env.sb.ctr[CTR_RE_EQUALIZED] - equalized, 6 * SC_PER_PRB));
    env.expect_counter(CTR_GRAN_ACCEPTED, 4, "granule 0 of slot 10 and the three of slot 13");
    env.expect_counter(CTR_GRAN_OLD, 3, "the three granules of slot 11");
    env.expect_counter(CTR_GRAN_MISSING, 5, "two granules of slot 10 and three of slot 11");
  endtask

  // Slot numbers 4, 131, 2 and 5 wrap around modulo 256. Slot 5 gets no estimates, so its intake
  // must open at its boundary and close at its lead close, well before the deadline.
  task run_wrap();
    tb_granule list[$];
    tb_symbol symbol;
    longint b;
    longint first_beat;
    longint deadline;
    longint first_out = -1;
    longint last_out = -1;
    int outputs = 0;
    int covered = 6 * SC_PER_PRB;

    env.strobe.planned = '{4, 131, 2, 5};
    env.strobe.start(4, 20);
    wait_slot(4, b);
    stim.make_granules(cfg, 4, env.epoch, list);
    send_all(list);
    env.state.wait_cycles(20);
    env.expect_counter(CTR_GRAN_ACCEPTED, 3, "the three granules of slot 4");
    expect_no_error("slot 4");

    // Slot 131 opens after slot 4 closed, and boundary 2 closes it
    wait_slot(131, b);
    wait_slot(2, b);
    check_boundary_close(b, 3, 1'b0, "boundary of slot 2");

    // Boundary 5 closes slot 2, and no later boundary comes
    wait_slot(5, b);
    env.strobe.stop();
    check_boundary_close(b, 6, 1'b1, "boundary of slot 5");

    // Send one symbol of slot 5 and watch its REs leave
    stim.make_granules(cfg, 5, env.epoch, list);
    symbol = stim.make_symbol(cfg, list, 5, 0, env.epoch);
    env.smp.send(symbol);
    while (!(env.smp_vif.tvalid && env.smp_vif.tready)) @(posedge env.ctl.clk);
    first_beat = env.state.cycle();
    deadline = first_beat + cfg.budget;
    $display("[%0d] slot 5 symbol from cycle %0d, deadline %0d, lead close near %0d",
             env.state.cycle(), first_beat, deadline, deadline - intake_lead + 1);
    while (outputs < covered && env.state.cycle() < deadline + 2000) begin
      dn_out_user_t user;
      @(posedge env.ctl.clk);
      user = dn_out_user_t'(env.out_vif.tuser);
      if (env.out_vif.tvalid && env.out_vif.tready && int'(user.slot) == 5) begin
        env.state.check(user.flags[FLAG_EST_MISSING] && !user.flags[FLAG_LATE], $sformatf(
                        "RE %0d of slot 5 left in cycle %0d with flags 0x%02h, expected EST_MISSING alone",
                        outputs, env.state.cycle(), user.flags));
        if (first_out < 0) first_out = env.state.cycle();
        last_out = env.state.cycle();
        outputs++;
      end
    end
    env.state.check(outputs == covered, $sformatf(
                    "%0d of %0d REs of slot 5 left by cycle %0d", outputs, covered,
                    env.state.cycle()));
    env.state.check(first_out < deadline - 1000, $sformatf(
                    "first RE of slot 5 left in cycle %0d, only %0d cycles before its deadline %0d",
                    first_out, deadline - first_out, deadline));
    $display("[%0d] slot 5: %0d REs left EST_MISSING from cycle %0d to %0d, deadline %0d",
             env.state.cycle(), outputs, first_out, last_out, deadline);
    env.drain();
    env.expect_counter(CTR_GRAN_MISSING, 9, "three granules each of slots 131, 2 and 5");
    env.expect_counter(CTR_GRAN_OLD, 0, "no granule sent after a close");
    env.expect_counter(CTR_RE_MISSING, covered, "the covered REs of slot 5");
    env.expect_counter(CTR_RE_LATE, 0, "no late RE");
  endtask

  virtual task run();
    // Three granules in 8 PRBs
    cfg = base_cfg();
    cfg.nrb = 8;
    if (mode == "wrap") begin
      cfg.budget = 3000;
      intake_lead = 2048;
    end
    cfg.set_alloc(0, 2, 2, 0, 6, stim.noise_for(snr_db), all_antennas());
    setup();
    env.configure(cfg);
    measure_read();
    $display("[%0d] mode %s, budget %0d, lead %0d, slot of %0d cycles, estimate %0d",
             env.state.cycle(), mode, cfg.budget, intake_lead, sym_cycles * syms_per_slot,
             dn_m_estimate());
    case (mode)
      "close": run_close(1'b0);
      "computed": run_close(1'b1);
      "complete": run_complete();
      "waiting": run_waiting();
      "wrap": run_wrap();
      default: env.state.check(1'b0, $sformatf("unknown mode %s", mode));
    endcase
    env.check_counters();
    report();
  endtask
endclass
