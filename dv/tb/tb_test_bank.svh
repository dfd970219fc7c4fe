// Weight bank expiry and counter 15

class tb_test_bank extends tb_test_abort;
  longint write_cycles;
  longint read_cycles;

  function new(tb_env env, string name);
    super.new(env, name);
  endfunction

  // One allocation of two granules on a short carrier, so that a symbol is short at every size
  function tb_slot_cfg bank_cfg();
    tb_slot_cfg cfg = base_cfg();
    cfg.nrb = 8;
    cfg.set_alloc(0, layers, 2, 0, 4, stim.noise_for(snr_db), all_antennas());
    return cfg;
  endfunction

  // Measure how many cycles the slave takes to accept a write and a read from an idle port
  task measure_latency();
    logic [31:0] value;
    longint start;
    write_latency(write_cycles);
    start = env.state.cycle();
    env.axil.read_check(REG_IRQ_ENABLE, value);
    read_cycles = env.axil.last_read_cycle - start;
    env.state.wait_cycles(4);
    $display("[%0d] register port accepts a write after %0d cycles and a read after %0d",
             env.state.cycle(), write_cycles, read_cycles);
  endtask

  // Write ABORT so that it is accepted in a given cycle
  task abort_at(longint target, output longint t);
    env.state.check(env.state.cycle() <= target - write_cycles, $sformatf(
                    "no time left to place the abort in cycle %0d", target));
    env.state.wait_until(target - write_cycles);
    request_abort(t);
    env.state.check(t == target, $sformatf("abort landed in cycle %0d, not %0d", t, target));
  endtask

  // Read counter 15 in a given cycle and compare it with the interface and the model
  task read_expired_at(longint target, longint expected, string what);
    logic [31:0] value;
    int addr = int'(REG_CTR_BASE) + 4 * CTR_BANK_EXPIRED;
    env.state.check(env.state.cycle() <= target - read_cycles, $sformatf(
                    "no time left to read counter 15 in cycle %0d", target));
    env.state.wait_until(target - read_cycles);
    env.axil.read_check(REG_CTR_BASE + 12'(4 * CTR_BANK_EXPIRED), value);
    env.state.check(env.axil.last_read_cycle == target, $sformatf(
                    "read of counter 15 landed in cycle %0d, not %0d", env.axil.last_read_cycle,
                    target));
    env.state.check(value == 32'(expected), $sformatf(
                    "counter 15 reads %0d in cycle %0d (%s), expected %0d", value, target, what,
                    expected));
    env.state.check(env.model.read_known[addr] == -1, $sformatf(
                    "model leaves counter 15 open in cycle %0d (%s)", target, what));
    $display("[%0d] counter 15 reads %0d in cycle %0d, %s", env.state.cycle(), value, target, what);
  endtask

  // Wait for the bank of a slot to become ready after a given cycle
  task wait_ready(int tag, longint after, output longint ready);
    do begin
      @(posedge env.ctl.clk);
      ready = tb_bank_log::ready_cycle(tag, after);
    end while (ready < 0 && env.state.cycle() < after + 2 * sym_cycles);
    env.state.check(ready >= 0, $sformatf("bank of slot %0d not ready by cycle %0d", tag,
                                          env.state.cycle()));
  endtask

  // Send every granule of the slot that has just begun and wait for its bank to be ready
  task fill_bank(tb_slot_cfg cfg, output int tag, output longint ready);
    tb_granule list[$];
    longint begun = env.state.cycle();
    tag = env.sb.current().slot_num;
    stim.make_granules(cfg, tag, env.epoch, list);
    foreach (list[i]) env.est.send(list[i]);
    wait_ready(tag, begun, ready);
    $display("[%0d] slot %0d: %0d granules sent, bank ready in cycle %0d", env.state.cycle(), tag,
             list.size(), ready);
  endtask

  // Run a slot whose REs are all equalized, so that its bank is taken
  task taken_slot(tb_slot_cfg cfg);
    tb_slot_rec rec;
    longint expected = cfg.prb_count[0] * SC_PER_PRB * data_syms;
    env.wait_boundary();
    rec = env.sb.current();
    run_slot(cfg, 0, data_syms);
    env.drain();
    env.state.check(rec.equalized == expected, $sformatf(
                    "slot %0d: %0d of %0d REs equalized", rec.slot_num, rec.equalized, expected));
    $display("[%0d] slot %0d: %0d REs equalized", env.state.cycle(), rec.slot_num, rec.equalized);
  endtask

  // Wait until shortly before the boundary that expires the bank of a slot, check that the bank
  // is still ready, and read counter 15 there
  task expiry_boundary(int tag, longint ready, output longint b, output logic [31:0] prior);
    env.wait_boundary();
    b = env.strobe.next_boundary();
    env.state.wait_until(b - 100);
    env.state.check(ready >= 0 && tb_bank_log::left_cycle_of(tag, ready) < 0, $sformatf(
                    "bank of slot %0d is not ready ahead of the boundary in cycle %0d", tag, b));
    env.model.settle(env.state.cycle());
    env.axil.read_check(REG_CTR_BASE + 12'(4 * CTR_BANK_EXPIRED), prior);
  endtask

  // Check the cycle in which the bank left the ready state
  function void check_freed(int tag, longint ready, longint first, longint last);
    longint left = tb_bank_log::left_cycle_of(tag, ready);
    env.state.check(left >= first && left <= last, $sformatf(
                    "bank of slot %0d left ready in cycle %0d, expected %0d to %0d", tag, left,
                    first, last));
    $display("[%0d] bank of slot %0d freed in cycle %0d", env.state.cycle(), tag, left);
  endfunction

  // Fill the bank of slot s, then abort in cycle b + offset of the boundary b of slot s + 2.
  // read_offsets are the cycles after b in which counter 15 is read.
  task abort_case(tb_slot_cfg cfg, int offset, int read_offsets[$]);
    logic [31:0] prior;
    longint ready, b, t, done;
    int tag;
    bit counted = offset >= 0;

    env.wait_boundary();
    fill_bank(cfg, tag, ready);
    expiry_boundary(tag, ready, b, prior);

    // An abort before the boundary frees the bank uncounted, one in it or after it does not
    // stop the expiry from counting it
    fork
      abort_at(b + offset, t);
      foreach (read_offsets[i]) begin
        read_expired_at(b + read_offsets[i], prior + (counted && read_offsets[i] >= 3),
                        $sformatf("abort in b %s %0d, slot %0d", offset < 0 ? "-" : "+",
                                  offset < 0 ? -offset : offset, tag));
      end
    join
    wait_done(t, 1'b0, 1'b1, done);
    check_freed(tag, ready, (t < b ? t : b) + 1, (t < b ? t : b) + 4);
    read_expired_at(env.state.cycle() + 10, prior + counted,
                    $sformatf("after the abort of cycle %0d", t));
  endtask

  // Abort in the boundary cycle that expires a ready bank, and a cycle before and after it
  task run_abort();
    tb_slot_cfg cfg = bank_cfg();
    int reads[$];
    setup();
    env.configure(cfg);
    measure_latency();
    env.strobe.start(first_slot, 20);
    reads = '{1, 3};
    abort_case(cfg, 0, reads);
    reads = '{2};
    abort_case(cfg, 0, reads);
    reads = '{1, 3};
    abort_case(cfg, -1, reads);
    abort_case(cfg, 1, reads);
    clean_slot(cfg);
  endtask

  // A ready bank that no RE takes, because every RE of its slot has another source epoch or
  // leaves late
  task run_unused(bit late);
    tb_slot_cfg cfg = bank_cfg();
    tb_granule list[$];
    logic [31:0] prior;
    longint ready, b, sent;
    int tag;
    int epoch;
    int wrong_epoch;
    string how;
    int covered = cfg.prb_count[0] * SC_PER_PRB * (late ? 1 : data_syms);

    // Close the intake at the late release, so that the weights cannot be ready in time
    if (late) begin
      intake_lead = 0;
      env.sb.intake_lead = 0;
      env.axil.write_check(REG_INTAKE_LEAD, 32'd0);
    end else begin
      setup();
    end
    env.configure(cfg);
    measure_latency();
    env.strobe.start(first_slot, 20);

    // A slot whose bank is taken, which its expiry does not count
    taken_slot(cfg);

    if (late) begin
      // One symbol first, then the first granule only, so that the lead close at the release
      // closes the intake with the bank being written
      longint begun;
      env.sb.plan_late[env.slot_index + 1][0] = 1'b1;
      env.wait_boundary();
      begun = env.state.cycle();
      tag = env.sb.current().slot_num;
      epoch = env.epoch;
      stim.make_granules(cfg, tag, epoch, list);
      sent = env.smp_mon.beats;
      env.smp.send(stim.make_symbol(cfg, list, tag, 0, epoch));
      while (env.smp_mon.beats == sent) @(posedge env.ctl.clk);
      env.state.wait_cycles(8);
      env.est.send(list[0]);
      env.drain();
      wait_ready(tag, begun, ready);
      env.state.check(env.sb.ctr[CTR_RE_LATE] == covered, $sformatf(
                      "%0d REs left late, expected %0d", env.sb.ctr[CTR_RE_LATE], covered));
    end else begin
      // The bank is ready before the REs of another source epoch arrive
      env.wait_boundary();
      fill_bank(cfg, tag, ready);
      epoch = env.epoch;
      wrong_epoch = (epoch + 5) % 16;
      stim.make_granules(cfg, tag, epoch, list);
      for (int s = 0; s < data_syms; s++) begin
        if (s > 0) wait_symbol(s);
        env.smp.send(stim.make_symbol(cfg, list, tag, s, wrong_epoch));
      end
      env.drain();
      env.state.check(env.sb.ctr[CTR_RE_EPOCH] == covered, $sformatf(
                      "%0d REs left with EPOCH_MISMATCH, expected %0d", env.sb.ctr[CTR_RE_EPOCH],
                      covered));
    end
    how = late ? "LATE" : "with EPOCH_MISMATCH";
    $display("[%0d] slot %0d: %0d REs left %s, bank ready in cycle %0d", env.state.cycle(), tag,
             covered, how, ready);

    // The expiry counts the bank that no RE took
    expiry_boundary(tag, ready, b, prior);
    read_expired_at(b + 1, prior, $sformatf("e of the expiry of slot %0d", tag));
    read_expired_at(b + 3, prior + 1, $sformatf("e + 2 of the expiry of slot %0d", tag));
    env.state.wait_cycles(20);
    check_freed(tag, ready, b + 1, b + 4);
  endtask

  virtual task run();
    fork
      watch_est();
    join_none
    env.axil.write_check(REG_IRQ_ENABLE, 32'(1 << IRQ_ABORT_DONE));
    case (mode)
      "abort": run_abort();
      "epoch": run_unused(1'b0);
      "late": run_unused(1'b1);
      default: env.state.check(0, $sformatf("unknown bank mode %s", mode));
    endcase
    env.drain();
    env.check_counters();
    report();
  endtask
endclass
