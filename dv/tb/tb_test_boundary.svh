// Sample REs that end in a boundary cycle

class tb_test_boundary extends tb_test_skip;
  function new(tb_env env, string name);
    super.new(env, name);
  endfunction

  // Hold the last beat of one RE of a symbol until it is accepted in the boundary cycle
  task send_held(tb_symbol symbol, int index, longint boundary);
    env.smp.hold(index, smp_beats(env.nant) - 1);
    env.smp_mon.watch(index);
    env.smp.send(symbol);
    while (!env.smp.held) @(posedge env.ctl.clk);
    env.smp.release_at = boundary;
    env.state.wait_until(boundary + 1);
    env.state.check(env.smp_mon.watch_last == boundary, $sformatf(
                    "RE %0d of slot %0d ended in cycle %0d, aimed at the boundary in %0d", index,
                    symbol.slot_tag, env.smp_mon.watch_last, boundary));
    $display("[%0d] RE %0d of slot %0d symbol %0d ended in the boundary cycle %0d",
             env.state.cycle(), index, symbol.slot_tag, symbol.sym, boundary);
  endtask

  virtual task run();
    tb_slot_cfg cfg = edge_cfg();
    tb_slot_cfg swapped = edge_cfg();
    tb_granule list[$];
    tb_symbol symbol;
    longint boundary;
    longint unknown_before;
    int last = nrb_short * SC_PER_PRB - 1;
    int tag;

    // The table applied with the starting slot swaps the layer counts of the two allocations
    swapped.layers[0] = cfg.layers[1];
    swapped.layers[1] = cfg.layers[0];

    setup();
    env.configure(cfg);
    env.strobe.start(first_slot, 20);

    // A slot with its weights, whose symbol comes while it is the previous slot
    env.wait_boundary();
    tag = env.sb.current().slot_num;
    stim.make_granules(cfg, tag, env.epoch, list);
    foreach (list[i]) env.est.send(list[i]);
    send_symbol(cfg, list, tag, 0, $sformatf("slot %0d", tag));
    env.wait_boundary();

    // Its last RE ends in the next boundary, where the slot loses its context, so the RE has an
    // unknown slot tag. The REs before it are equalized before the boundary.
    unknown_before = env.sb.ctr[CTR_RE_UNKNOWN];
    symbol = stim.make_symbol(cfg, list, tag, 1, env.epoch);
    boundary = env.strobe.next_boundary();
    send_held(symbol, last, boundary);
    settle_slot($sformatf("slot %0d losing its context", tag));
    env.state.check(env.sb.ctr[CTR_RE_UNKNOWN] - unknown_before == 1, $sformatf(
                    "%0d unknown-slot REs from the boundary cycle, expected 1",
                    env.sb.ctr[CTR_RE_UNKNOWN] - unknown_before));

    // A commit applies at the following boundary, and the first RE of the slot that starts there
    // ends in the boundary cycle, with the new epoch and table
    env.write_cfg(swapped);
    env.commit(swapped);
    boundary = env.strobe.next_boundary();
    env.state.check(boundary >= env.commit_ready, $sformatf(
                    "commit ready in cycle %0d, after the boundary in %0d", env.commit_ready,
                    boundary));
    tag = (env.sb.current().slot_num + 1) % 256;
    stim.make_granules(swapped, tag, (env.epoch + 1) % 16, list);
    symbol = stim.make_symbol(swapped, list, tag, 0, (env.epoch + 1) % 16);
    env.state.wait_until(boundary - 8);
    send_held(symbol, 0, boundary);
    env.state.check(env.sb.current().slot_num == tag && env.epoch == symbol.epoch, $sformatf(
                    "slot %0d epoch %0d after the boundary, expected slot %0d epoch %0d",
                    env.sb.current().slot_num, env.epoch, tag, symbol.epoch));
    foreach (list[i]) env.est.send(list[i]);
    settle_slot($sformatf("slot %0d starting at the boundary", tag));
    env.state.check(env.sb.current().equalized == 2 * (nrb_short / 4) * SC_PER_PRB, $sformatf(
                    "%0d REs of slot %0d equalized, expected %0d", env.sb.current().equalized, tag,
                    2 * (nrb_short / 4) * SC_PER_PRB));
    env.drain();
    env.check_counters();
    report();
  endtask
endclass
