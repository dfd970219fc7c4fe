// Source epochs that disagree and estimates just after the next boundary

class tb_test_epoch extends tb_test;
  function new(tb_env env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    tb_slot_cfg cfg = base_cfg();
    tb_granule list[$];
    int tag;
    int bad_pos;
    int last_sym = syms_per_slot - 1;

    cfg.set_alloc(0, layers, 2, 0, env.nrb_max / 2, stim.noise_for(snr_db), all_antennas());
    cfg.set_alloc(1, (layers == 1) ? 2 : 1, 1, env.nrb_max / 2 + 1,
                  env.nrb_max - env.nrb_max / 2 - 1, stim.noise_for(snr_db), all_antennas());
    cfg.budget = 3 * sym_cycles;
    bad_pos = cfg.list_total() / 3;
    setup();
    env.configure(cfg);
    env.strobe.start(first_slot, 20);

    // Slot 0: one granule and one symbol carry a wrong source epoch
    env.wait_boundary();
    tag = env.sb.current().slot_num;
    stim.make_granules(cfg, tag, env.epoch, list);
    list[bad_pos].epoch = (env.epoch + 1) % 16;
    foreach (list[i]) env.est.send(list[i]);
    env.smp.send(stim.make_symbol(cfg, list, tag, 0, env.epoch));
    env.smp.send(stim.make_symbol(cfg, list, tag, 1, (env.epoch + 5) % 16));
    $display("[%0d] slot %0d: granule %0d and symbol 1 tagged with a wrong epoch",
             env.state.cycle(), tag, bad_pos);

    // Slot 1: samples in the last symbol, estimates only after the next boundary
    env.wait_boundary();
    tag = env.sb.current().slot_num;
    stim.make_granules(cfg, tag, env.epoch, list);
    wait_symbol(last_sym);
    env.smp.send(stim.make_symbol(cfg, list, tag, last_sym, env.epoch));
    env.wait_boundary();
    env.state.wait_cycles(2);
    foreach (list[i]) env.est.send(list[i]);
    $display("[%0d] slot %0d estimates sent after the boundary of slot %0d", env.state.cycle(),
             tag, env.sb.current().slot_num);
    env.drain();
    env.check_counters();
    env.state.check(env.sb.ctr[CTR_RE_EPOCH] > 0 && env.sb.ctr[CTR_GRAN_EPOCH] == 1,
                    "epoch mismatch cases not exercised");
    report();
  endtask
endclass
