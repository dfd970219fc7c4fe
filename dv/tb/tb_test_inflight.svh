// REs in the block at the expiry of their bank

class tb_test_inflight extends tb_test;
  int release_delay;
  longint stall_first;
  longint stall_last;

  function new(tb_env env, string name);
    super.new(env, name);
    if (!$value$plusargs("release_delay=%d", release_delay)) release_delay = 200;
  endfunction

  // Note the cycles in which a sample beat waits with tready low
  task watch_stall();
    forever begin
      @(posedge env.ctl.clk);
      if (env.ctl.rst_n && env.smp_vif.tvalid && !env.smp_vif.tready) begin
        if (stall_first < 0) stall_first = env.state.cycle();
        stall_last = env.state.cycle();
      end
    end
  endtask

  // Send the estimates and one symbol of the current slot, and let every RE leave equalized
  task ready_slot(tb_slot_cfg cfg, ref tb_granule list[$], output int tag);
    longint limit = env.strobe.next_boundary();
    int res = env.nrb_max * SC_PER_PRB;
    tag = env.sb.current().slot_num;
    stim.make_granules(cfg, tag, env.epoch, list);
    foreach (list[i]) env.est.send(list[i]);
    env.smp.send(stim.make_symbol(cfg, list, tag, 0, env.epoch));
    while ((env.smp.busy > 0 || env.sb.expected.size() > 0) && env.state.cycle() < limit) begin
      @(posedge env.ctl.clk);
    end
    env.state.check(env.sb.current().equalized == res, $sformatf(
                    "%0d REs of slot %0d equalized before the next boundary, expected %0d",
                    env.sb.current().equalized, tag, res));
    $display("[%0d] slot %0d: bank ready, symbol 0 equalized", env.state.cycle(), tag);
  endtask

  // Hold the output from before the boundary that expires the slot until after it, and send two
  // symbols of the slot into the stall. The first fills the buffer, so its REs still wait there
  // after the expiry and must leave late. REs that may have started in the equalizer before the
  // expiry can keep their outcome.
  task hold_across(tb_slot_cfg cfg, tb_granule list[$], int tag, string what);
    longint boundary = env.strobe.next_boundary();
    longint fill = longint'(env.nrb_max * SC_PER_PRB) * smp_beats(env.nant) + 2000;
    longint late_before = env.sb.ctr[CTR_RE_LATE];
    longint kept_before = env.sb.expiry_normal;
    longint met_before = env.sb.expiry_late;
    longint late;
    int res = env.nrb_max * SC_PER_PRB;

    env.state.check(env.state.cycle() < boundary - fill, $sformatf(
                    "%s: cycle %0d leaves less than %0d cycles before the boundary in %0d", what,
                    env.state.cycle(), fill, boundary));
    env.state.wait_until(boundary - fill);
    stall_first = -1;
    stall_last = -1;
    env.out_mon.hold(env.out_mon.beats, boundary + release_delay);
    env.smp.send(stim.make_symbol(cfg, list, tag, 1, env.epoch));
    env.smp.send(stim.make_symbol(cfg, list, tag, 2, env.epoch));
    $display("[%0d] %s: output held until %0d, slot %0d symbols 1 and 2 sent", env.state.cycle(),
             what, boundary + release_delay, tag);

    // The sample input must stall before the boundary and stay stalled after it
    env.state.wait_until(boundary + release_delay);
    env.state.check(stall_first >= 0 && stall_first < boundary && stall_last > boundary + 1,
                    $sformatf(
                    "%s: sample input stalled from %0d to %0d, expected across the boundary in %0d",
                    what, stall_first, stall_last, boundary));
    $display("[%0d] %s: sample input stalled from %0d to %0d, boundary in %0d", env.state.cycle(),
             what, stall_first, stall_last, boundary);
    env.drain();

    late = env.sb.ctr[CTR_RE_LATE] - late_before;
    env.state.check(late >= res && late <= 2 * res, $sformatf(
                    "%s: %0d REs left late, expected at least the %0d REs in the buffer and at most the two symbols",
                    what, late, res));
    $display("[%0d] %s: %0d REs late, of which %0d met the expiry after leaving the buffer, %0d kept their outcome",
             env.state.cycle(), what, late, env.sb.expiry_late - met_before,
             env.sb.expiry_normal - kept_before);
  endtask

  virtual task run();
    tb_slot_cfg cfg = base_cfg();
    tb_granule list[$];
    int tag;

    cfg.set_alloc(0, layers, 2, 0, env.nrb_max, stim.noise_for(snr_db), all_antennas());
    setup();
    env.configure(cfg);
    fork
      watch_stall();
    join_none
    env.strobe.start(first_slot, 20);

    // Slot numbers in order: the boundary of slot s + 2 expires slot s while it has no context
    env.wait_boundary();
    ready_slot(cfg, list, tag);
    env.wait_boundary();
    hold_across(cfg, list, tag, $sformatf("slot %0d at the boundary of slot %0d", tag,
                                          (tag + 2) % 256));

    // A skipped slot number expires the current slot as it becomes previous
    env.wait_boundary();
    env.strobe.planned.push_back((env.sb.current().slot_num + 2) % 256);
    ready_slot(cfg, list, tag);
    hold_across(cfg, list, tag, $sformatf("slot %0d at the skip to slot %0d", tag, (tag + 2) % 256));

    env.check_counters();
    report();
  endtask
endclass
