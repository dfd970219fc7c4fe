// Datapath abort

class tb_test_abort extends tb_test;
  string mode;
  int aborts;
  int window;
  longint stall_start[$];
  longint stall_length[$];
  longint est_stall_open;
  int nrb_short;
  longint aborted_before;

  function new(tb_env env, string name);
    super.new(env, name);
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    if (!$value$plusargs("aborts=%d", aborts)) aborts = full_size ? 2 : 4;
    if (!$value$plusargs("window=%d", window)) window = full_size ? 8000 : 700;
    if (!$value$plusargs("nrb=%d", nrb_short)) nrb_short = env.nrb_max / 3;
  endfunction

  // Two allocations, so that an abort can land inside either
  function tb_slot_cfg split_cfg();
    tb_slot_cfg cfg = base_cfg();
    int half = env.nrb_max / 2;
    cfg.set_alloc(0, layers, 2, 0, half, stim.noise_for(snr_db), all_antennas());
    cfg.set_alloc(1, (layers == 1) ? 2 : 1, 1, half, env.nrb_max - half, stim.noise_for(snr_db),
                  all_antennas());
    return cfg;
  endfunction

  // Two allocations over a short carrier, for slots that hold only a few REs
  function tb_slot_cfg short_cfg(int nrb);
    tb_slot_cfg cfg = base_cfg();
    cfg.nrb = nrb;
    cfg.set_alloc(0, layers, 2, 0, nrb / 2, stim.noise_for(snr_db), all_antennas());
    cfg.set_alloc(1, (layers == 1) ? 2 : 1, 1, nrb / 2, nrb - nrb / 2, stim.noise_for(snr_db),
                  all_antennas());
    return cfg;
  endfunction

  function tb_slot_cfg other_cfg();
    tb_slot_cfg cfg = base_cfg();
    cfg.out_shift = 11;
    cfg.set_alloc(0, 2, 4, 1, env.nrb_max - 3, stim.noise_for(snr_db - 3.0), all_antennas());
    return cfg;
  endfunction

  function longint covered_res(tb_slot_cfg cfg);
    longint total = 0;
    for (int a = 0; a < NALLOC; a++) if (cfg.enable[a]) total += cfg.prb_count[a] * SC_PER_PRB;
    return total;
  endfunction

  // Record each run of cycles in which an estimate beat waits with tready low
  task watch_est();
    longint start = -1;
    forever begin
      @(posedge env.ctl.clk);
      if (env.ctl.rst_n && env.est_vif.tvalid && !env.est_vif.tready) begin
        if (start < 0) start = env.state.cycle();
        est_stall_open = env.state.cycle() - start + 1;
      end else if (start >= 0) begin
        stall_start.push_back(start);
        stall_length.push_back(env.state.cycle() - start);
        start = -1;
        est_stall_open = 0;
      end
    end
  endtask

  function longint longest_stall(longint first, longint last);
    longint longest = est_stall_open;
    foreach (stall_start[i]) begin
      if (stall_start[i] + stall_length[i] > first && stall_start[i] <= last &&
          stall_length[i] > longest)
        longest = stall_length[i];
    end
    return longest;
  endfunction

  // An abort with no RE in the block completes in cycle t + 4
  function longint drain_bound(bit idle);
    if (idle) return 4;
    return longint'(env.nant / env.eq_ant_per_cycle + 1) * env.nrb_max * SC_PER_PRB + 512;
  endfunction

  // Write ABORT so that it is accepted now and return its cycle
  task request_abort(output longint t, input logic [1:0] expect_resp = AXI_OKAY);
    env.axil.write_check(REG_ABORT, 32'd1, expect_resp, 0);
    t = env.axil.last_write_cycle;
    $display("[%0d] abort written in cycle %0d, %0d REs in flight", env.state.cycle(), t,
             env.sb.expected.size());
  endtask

  // Poll ABORT until it reads 0, and check the drain bound when the output stayed ready
  task wait_done(longint t, bit ready_held, bit idle, output longint done);
    logic [31:0] value;
    longint bound = drain_bound(idle);
    longint stall;
    do begin
      env.axil.read_check(REG_ABORT, value);
      env.state.check(value[0] || env.axil.last_read_cycle >= t + 4, $sformatf(
                      "ABORT reads 0 in cycle %0d, before cycle t + 4 of the abort of cycle %0d",
                      env.axil.last_read_cycle, t));
      env.state.check(!(ready_held && value[0] && env.axil.last_read_cycle >= t + bound), $sformatf(
                      "ABORT still reads 1 in cycle %0d, %0d cycles after the abort, bound %0d",
                      env.axil.last_read_cycle,
                      env.axil.last_read_cycle - t,
                      bound
                      ));
      env.state.check(env.axil.last_read_cycle < t + 50 * bound, $sformatf(
                      "abort of cycle %0d has not completed by cycle %0d", t, env.state.cycle()));
    end while (value[0]);
    done = env.axil.last_read_cycle;
    env.sb.ctr[CTR_ABORT_DONE]++;

    // Check the interrupt and the estimate stall bound
    env.axil.read_check(REG_IRQ_STATUS, value);
    env.state.check(value[IRQ_ABORT_DONE], $sformatf(
                    "interrupt status 0x%03h lacks the abort bit after completion", value));
    env.axil.write_check(REG_IRQ_STATUS, 32'(1 << IRQ_ABORT_DONE));
    stall = longest_stall(t, done);
    env.state.check(stall <= 64, $sformatf(
                    "estimate input held for %0d cycles during the abort of cycle %0d", stall, t));
    $display("[%0d] abort of cycle %0d read complete in cycle %0d, %0d cycles (%0s), longest estimate stall %0d",
             env.state.cycle(), t, done, done - t,
             ready_held ? $sformatf("bound %0d", bound) : "output stalling", stall);
  endtask

  task abort_and_wait(bit ready_held, bit idle = 1'b0);
    longint t, done;
    int saved = env.out_mon.ready_pct;
    if (ready_held) env.out_mon.ready_pct = 100;
    request_abort(t);
    wait_done(t, ready_held, idle, done);
    env.out_mon.ready_pct = saved;
  endtask

  // Require every RE of a slot that ran after an abort to be equalized and matched exactly
  function void check_clean(tb_slot_rec rec);
    longint expected = covered_res(rec.cfg) * data_syms;
    int open = env.model.ambiguous_by_slot.exists(rec.slot_num) ?
        env.model.ambiguous_by_slot[rec.slot_num] : 0;
    env.state.check(rec.equalized == expected && open == 0 && !rec.aborted, $sformatf(
                    "slot %0d after the abort: %0d of %0d REs equalized, %0d left open by the model",
                    rec.slot_num,
                    rec.equalized,
                    expected,
                    open
                    ));
    $display("[%0d] slot %0d after the abort: %0d REs equalized and matched exactly",
             env.state.cycle(), rec.slot_num, expected);
  endfunction

  task clean_slot(tb_slot_cfg cfg);
    tb_slot_rec rec;
    env.wait_boundary();
    rec = env.sb.current();
    run_slot(cfg, 0, data_syms);
    env.drain();
    check_clean(rec);
  endtask

  // Aborts at random cycles of slots under traffic, every other one while granules arrive
  task run_random();
    tb_slot_cfg cfg = split_cfg();
    int est_cycles = cfg.list_total() * est_beats(env.nant, env.nlayer) * 100 / (100 - env.est.gap_pct);
    setup();
    env.configure(cfg);
    env.strobe.start(first_slot, 20);
    for (int n = 0; n < aborts; n++) begin
      int delay = (n % 2 == 0) ? $urandom_range(est_cycles / 2) : $urandom_range(window);
      env.wait_boundary();
      fork
        run_slot(cfg, 0, data_syms);
      join_none
      env.state.wait_cycles(delay);
      abort_and_wait(n % 2 == 0);
    end
    env.state.check(env.sb.ctr[CTR_GRAN_ABORTED] > 0, "no granule of an aborted slot arrived after an abort");
    env.state.check(env.sb.ctr[CTR_RE_ABORTED] > 0, "no RE left with ABORTED");
    clean_slot(cfg);
  endtask

  // Measure how many cycles the slave takes to accept a write issued from an idle port
  task write_latency(output longint latency);
    longint start;
    env.state.wait_cycles(4);
    start = env.state.cycle();
    env.axil.write_check(REG_IRQ_ENABLE, 32'(1 << IRQ_ABORT_DONE), AXI_OKAY, 0);
    latency = env.axil.last_write_cycle - start;
    env.state.wait_cycles(4);
  endtask

  // Abort in cycle t with one beat of RE index accepted in cycle t + offset. Holding beat 0 puts
  // beat 1 in the cycle after it.
  task mid_re_case(tb_slot_cfg cfg, int index, int beat, int offset);
    tb_granule list[$];
    tb_slot_rec rec;
    longint latency, target, t, done, first, last;
    int tag;

    // Equalize one symbol of a new slot, so that its weights are in use
    env.wait_boundary();
    rec = env.sb.current();
    tag = rec.slot_num;
    stim.make_granules(cfg, tag, env.epoch, list);
    foreach (list[i]) env.est.send(list[i]);
    env.state.wait_cycles(sym_cycles / 4);
    env.smp.send(stim.make_symbol(cfg, list, tag, 0, env.epoch));
    while (env.smp.busy > 0 || env.sb.expected.size() > 0) @(posedge env.ctl.clk);
    env.state.check(rec.equalized > 0 && !rec.aborted, $sformatf(
                    "slot %0d equalized %0d REs before the abort", tag, rec.equalized));

    // Hold the next symbol before the chosen beat, then place the abort and the beat around it
    env.smp.hold(index, beat);
    env.smp_mon.watch(index);
    env.smp.send(stim.make_symbol(cfg, list, tag, 1, env.epoch));
    while (!env.smp.held) @(posedge env.ctl.clk);
    write_latency(latency);
    target = env.state.cycle() + latency + 16;
    env.smp.release_at = target + offset;
    first = (beat == 0) ? target + offset : -1;
    last = (beat == 0) ? target + offset + 1 : target + offset;
    env.state.wait_until(target - latency);
    request_abort(t);
    env.state.check(t == target, $sformatf("abort landed in cycle %0d, not %0d", t, target));
    env.state.wait_until(last + 2);
    env.state.check(
        env.smp_mon.watch_last == last && (first < 0 || env.smp_mon.watch_first == first),
        $sformatf(
        "RE %0d took beats in cycles %0d and %0d, aimed at %0d and %0d",
        index,
        env.smp_mon.watch_first,
        env.smp_mon.watch_last,
        first,
        last
        ));
    $display("[%0d] abort in cycle %0d, RE %0d of slot %0d symbol 1 took beats in cycles %0d and %0d",
             env.state.cycle(), t, index, tag, env.smp_mon.watch_first, env.smp_mon.watch_last);
    wait_done(t, 1'b0, 1'b0, done);
    env.drain();
  endtask

  // Aim aborts between, at and around the two beats of one RE
  task run_mid_re();
    tb_slot_cfg cfg = short_cfg(nrb_short);
    int beats = smp_beats(env.nant);
    int index = nrb_short * SC_PER_PRB / 2 + 3;
    aborted_before = env.sb.ctr[CTR_RE_ABORTED];
    env.state.check(beats == 2, $sformatf("an RE takes %0d beats at this size, the test needs 2", beats));
    setup();
    env.configure(cfg);
    env.strobe.start(first_slot, 20);

    // Beat 1 in the abort cycle just after beat 0, then after a long gap in the cycle after the
    // abort and in the abort cycle
    mid_re_case(cfg, index, 0, -1);
    mid_re_case(cfg, index, 1, 1);
    mid_re_case(cfg, index, 1, 0);

    // The whole RE after the abort and the whole RE just before it
    mid_re_case(cfg, index, 0, 0);
    mid_re_case(cfg, index, 0, -2);
    env.state.check(env.sb.ctr[CTR_RE_ABORTED] > aborted_before, "no RE left with ABORTED");
    clean_slot(cfg);
  endtask

  // REs with another source epoch in an aborted slot, in the block at the abort and after it
  task run_epoch();
    tb_slot_cfg cfg = short_cfg(nrb_short);
    tb_granule list[$];
    longint sent, t, done, covered, wrong;
    int tag, epoch;

    setup();
    env.configure(cfg);
    env.strobe.start(first_slot, 20);
    env.wait_boundary();
    tag = env.sb.current().slot_num;
    epoch = env.epoch;
    covered = covered_res(cfg);
    stim.make_granules(cfg, tag, epoch, list);
    foreach (list[i]) env.est.send(list[i]);

    // Stop the output so that a symbol of another epoch and one of the slot's own wait
    env.out_mon.ready_pct = 0;
    sent = env.sb.res_accepted;
    env.smp.send(stim.make_symbol(cfg, list, tag, 0, (epoch + 5) % 16));
    env.smp.send(stim.make_symbol(cfg, list, tag, 1, epoch));
    while (env.sb.res_accepted < sent + 2 * cfg.nrb * SC_PER_PRB) @(posedge env.ctl.clk);
    request_abort(t);
    env.out_mon.ready_pct = 100;
    wait_done(t, 1'b0, 1'b0, done);

    // Both again after the abort has completed, while the slot is still held
    env.state.check(env.sb.lookup(tag) != null && env.sb.lookup(tag).aborted, $sformatf(
                    "slot %0d is no longer held after the abort", tag));
    env.smp.send(stim.make_symbol(cfg, list, tag, 2, (epoch + 9) % 16));
    env.smp.send(stim.make_symbol(cfg, list, tag, 3, epoch));
    env.drain();

    // Every RE of another epoch but the two that may leave unchanged carries both flags
    wrong = env.sb.aborted_mismatch;
    env.state.check(wrong >= 2 * covered - 2 && wrong <= 2 * covered, $sformatf(
                    "%0d REs carried ABORTED and EPOCH_MISMATCH, expected %0d to %0d",
                    wrong,
                    2 * covered - 2,
                    2 * covered
                    ));
    $display("[%0d] %0d REs of another epoch left with ABORTED and EPOCH_MISMATCH", env.state.cycle(),
             wrong);
    clean_slot(cfg);
  endtask

  // Abort during commit validation and in a boundary cycle
  task run_commit();
    tb_slot_cfg first = split_cfg();
    tb_slot_cfg second = other_cfg();
    logic [31:0] status;
    longint commit_cycle;
    longint t;
    longint done;
    longint boundary;
    longint latency;
    int epoch;
    tb_slot_rec rec;
    tb_granule list[$];

    setup();
    env.configure(first);
    env.strobe.start(first_slot, 20);

    // Commit, then abort while it validates
    env.wait_boundary();
    fork
      run_slot(first, 0, data_syms);
    join_none
    env.state.wait_cycles($urandom_range(window / 2));
    env.write_cfg(second);
    env.commit(second, 0);
    commit_cycle = env.axil.last_write_cycle;
    epoch = env.epoch;
    request_abort(t);
    env.state.check(t > commit_cycle && t < commit_cycle + VAL_CYCLES, $sformatf(
                    "abort in cycle %0d is not inside the validation of the commit of cycle %0d",
                    t,
                    commit_cycle
                    ));
    env.state.wait_until(commit_cycle + VAL_CYCLES + 1);
    env.axil.read_check(REG_COMMIT_STATUS, status);
    env.state.check(status[1:0] == COMMIT_PENDING && status[7:4] == VAL_OK, $sformatf(
                    "commit status 0x%08h after an abort during validation", status));
    wait_done(t, 1'b0, 1'b0, done);
    env.wait_boundary();
    env.state.check(env.epoch == (epoch + 1) % 16, "commit not applied after the abort");

    // Abort in the cycle of the next boundary, which also applies a pending commit
    fork
      run_slot(second, 0, data_syms);
    join_none
    boundary = env.strobe.next_boundary();
    env.write_cfg(first);
    env.commit(first, 0);
    env.state.check(env.commit_ready <= boundary, "commit cannot be ready by the boundary");

    // Measure how many cycles the slave takes to accept a write issued from an idle port
    env.state.wait_cycles(4);
    latency = env.state.cycle();
    env.axil.write_check(REG_IRQ_ENABLE, 32'(1 << IRQ_ABORT_DONE), AXI_OKAY, 0);
    latency = env.axil.last_write_cycle - latency;
    env.state.wait_cycles(4);
    env.state.wait_until(boundary - latency);
    request_abort(t);
    env.state.check(t == boundary, $sformatf("abort landed in cycle %0d, not on the boundary %0d",
                                             t, boundary));

    // The slot that starts there runs normally, and late samples of the one before are aborted
    rec = env.sb.current();
    env.state.check(env.epoch == (epoch + 2) % 16, "commit not applied at the boundary of the abort");
    stim.make_granules(second, env.sb.previous().slot_num, env.sb.previous().epoch, list);
    env.smp.send(stim.make_symbol(second, list, env.sb.previous().slot_num, syms_per_slot - 1,
                                  env.sb.previous().epoch));
    run_slot(first, 0, data_syms);
    wait_done(t, 1'b0, 1'b0, done);
    env.drain();
    check_clean(rec);
  endtask

  // Abort with no slot begun, with the output stopped, and with nothing in flight
  task run_idle();
    tb_slot_cfg cfg = split_cfg();
    tb_granule list[$];
    logic [31:0] value;
    longint t, refused, done;
    int tag;

    abort_and_wait(1'b1, 1'b1);
    setup();
    env.configure(cfg);
    env.strobe.start(first_slot, 20);

    // Stop the output so that the REs must wait, then abort twice
    env.wait_boundary();
    tag = env.sb.current().slot_num;
    env.out_mon.ready_pct = 0;
    stim.make_granules(cfg, tag, env.epoch, list);
    env.smp.send(stim.make_symbol(cfg, list, tag, 0, env.epoch));
    while (env.sb.expected.size() < 200) @(posedge env.ctl.clk);
    request_abort(t);
    env.axil.read_check(REG_ABORT, value);
    env.state.check(value == 32'd1, $sformatf("ABORT reads 0x%08h during the abort", value));
    request_abort(refused, AXI_SLVERR);
    env.out_mon.ready_pct = 100;
    wait_done(t, 1'b0, 1'b0, done);
    env.drain();

    // A slot that has run to the end, then an abort with nothing in flight
    clean_slot(cfg);
    env.state.wait_cycles(100);
    abort_and_wait(1'b1, 1'b1);
    clean_slot(cfg);
  endtask

  // Reset during the drain, then an access in the first cycle after a completion
  task run_reset();
    tb_slot_cfg cfg = split_cfg();
    tb_granule list[$];
    logic [31:0] value;
    logic [1:0] resp;
    logic [1:0] write_resp;
    longint t, done, released, seen;
    int tag;

    setup();
    env.configure(cfg);
    env.strobe.start(first_slot, 20);
    env.wait_boundary();
    tag = env.sb.current().slot_num;
    env.out_mon.ready_pct = 0;
    stim.make_granules(cfg, tag, env.epoch, list);
    env.smp.send(stim.make_symbol(cfg, list, tag, 0, env.epoch));
    while (env.sb.expected.size() < 200) @(posedge env.ctl.clk);
    request_abort(t);
    env.axil.read_check(REG_ABORT, value);
    env.state.check(value == 32'd1, $sformatf("ABORT reads 0x%08h during the abort", value));

    // Reset ends the abort
    env.out_mon.ready_pct = 100;
    env.reset(5);
    released = env.state.cycle();
    fork
      env.axil.read(REG_ABORT, value, resp);
      env.axil.write_check(REG_IRQ_ENABLE, 32'(1 << IRQ_ABORT_DONE), AXI_OKAY, 0);
    join
    env.state.check(resp == AXI_OKAY && value == 32'd0 && env.axil.last_read_cycle == released,
                    $sformatf(
                    "ABORT read 0x%08h resp %0d in cycle %0d, first cycle after reset %0d",
                    value,
                    resp,
                    env.axil.last_read_cycle,
                    released
                    ));
    env.axil.read_check(REG_IRQ_STATUS, value);
    env.state.check(value == 32'd0, $sformatf("interrupt status 0x%03h after reset", value));
    env.axil.read_check(REG_CTR_BASE + 12'(4 * CTR_RE_ABORTED), value);
    env.state.check(value == 32'd0, $sformatf("counter 17 is %0d after reset", value));

    // Traffic again, an abort under it, and accesses as soon as irq shows the completion
    setup();
    env.configure(cfg);
    env.strobe.start(first_slot + 10, 20);
    env.wait_boundary();
    fork
      run_slot(cfg, 0, data_syms);
    join_none
    env.state.wait_cycles($urandom_range(window));
    request_abort(t);
    while (!env.ctl.irq) begin
      @(posedge env.ctl.clk);
      env.state.check(env.state.cycle() < t + 50 * drain_bound(1'b0), "no interrupt after the abort");
    end
    seen = env.state.cycle();
    dn_m_abort_done(seen);
    env.sb.ctr[CTR_ABORT_DONE]++;
    fork
      env.axil.read(REG_ABORT, value, resp);
      env.axil.write(REG_ABORT, 32'd1, write_resp, 0);
    join
    env.state.check(value == 32'd0 && env.axil.last_read_cycle == seen + 1, $sformatf(
                    "ABORT read 0x%08h in cycle %0d, irq rose in cycle %0d",
                    value,
                    env.axil.last_read_cycle,
                    seen
                    ));
    env.state.check(write_resp == AXI_OKAY && env.axil.last_write_cycle == seen + 1, $sformatf(
                    "abort written in cycle %0d after the completion got resp %0d",
                    env.axil.last_write_cycle,
                    write_resp
                    ));
    $display("[%0d] irq rose in cycle %0d, %0d cycles after the abort; next abort accepted",
             env.state.cycle(), seen, seen - t);
    wait_done(env.axil.last_write_cycle, 1'b0, 1'b0, done);
    clean_slot(cfg);
  endtask

  virtual task run();
    fork
      watch_est();
    join_none
    env.axil.write_check(REG_IRQ_ENABLE, 32'(1 << IRQ_ABORT_DONE));
    case (mode)
      "random": run_random();
      "commit": run_commit();
      "idle": run_idle();
      "reset": run_reset();
      "mid_re": run_mid_re();
      "epoch": run_epoch();
      default: env.state.check(0, $sformatf("unknown abort mode %s", mode));
    endcase
    env.drain();
    env.check_counters();
    $display("[%0d] %0d REs aborted, %0d equalized, %0d granules of aborted slots dropped, %0d aborts completed, %0d REs of either outcome",
             env.state.cycle(), env.sb.ctr[CTR_RE_ABORTED], env.sb.ctr[CTR_RE_EQUALIZED],
             env.sb.ctr[CTR_GRAN_ABORTED], env.sb.ctr[CTR_ABORT_DONE], env.model.either);
    report();
  endtask
endclass
