// Sample tlast in the middle of an RE

class tb_test_truncate extends tb_test;
  int nrb_short;

  function new(tb_env env, string name);
    super.new(env, name);
    if (!$value$plusargs("nrb=%d", nrb_short)) nrb_short = 24;
  endfunction

  // Two allocations with two uncovered PRBs between them
  function tb_slot_cfg split_cfg();
    tb_slot_cfg cfg = base_cfg();
    int first = (nrb_short - 2) / 2;
    cfg.nrb = nrb_short;
    cfg.set_alloc(0, layers, 2, 0, first, stim.noise_for(snr_db), all_antennas());
    cfg.set_alloc(1, (layers == 1) ? 2 : 1, 1, first + 2, nrb_short - first - 2,
                  stim.noise_for(snr_db), all_antennas());
    return cfg;
  endfunction

  // Send one symbol of a slot at its strobe, ended by a truncated RE unless cut is negative
  task send_cut(tb_slot_cfg cfg, tb_granule list[$], int tag, int sym, int epoch, int cut);
    tb_symbol symbol = stim.make_symbol(cfg, list, tag, sym, epoch);
    symbol.truncate_at = cut;
    wait_symbol(sym);
    env.smp.send(symbol);
    $display("[%0d] slot %0d symbol %0d, epoch %0d, %0s", env.state.cycle(), tag, sym, epoch,
             cut < 0 ? "whole" : $sformatf("truncated at RE %0d", cut));
  endtask

  virtual task run();
    tb_slot_cfg cfg = split_cfg();
    tb_granule list[$];
    int beats = smp_beats(env.nant);
    int first = (nrb_short - 2) / 2;
    int second = (first + 2) * SC_PER_PRB;
    int tag;
    int epoch;
    int expected;

    env.state.check(beats > 1, $sformatf("an RE takes %0d beat at this size, the test needs 2", beats));
    env.state.check(syms_per_slot >= 9, "the test needs 9 symbols per slot");
    setup();
    env.configure(cfg);
    env.strobe.start(first_slot, 20);
    env.wait_boundary();
    tag = env.sb.current().slot_num;
    epoch = env.epoch;
    stim.make_granules(cfg, tag, epoch, list);
    foreach (list[i]) env.est.send(list[i]);

    // Whole, then truncated inside allocation 0, in the uncovered PRBs, at RE 0, inside
    // allocation 1 and on the carrier's last RE
    env.smp.send(stim.make_symbol(cfg, list, tag, 0, epoch));
    send_cut(cfg, list, tag, 1, epoch, first * SC_PER_PRB / 2 + 3);
    send_cut(cfg, list, tag, 2, epoch, first * SC_PER_PRB + 4);
    send_cut(cfg, list, tag, 3, epoch, 0);
    send_cut(cfg, list, tag, 4, epoch, second + 30);
    send_cut(cfg, list, tag, 5, epoch, nrb_short * SC_PER_PRB - 1);

    // Another source epoch, an unknown slot tag, then a whole symbol again
    send_cut(cfg, list, tag, 6, (epoch + 3) % 16, 40);
    send_cut(cfg, list, (tag + 100) % 256, 7, epoch, 7);
    send_cut(cfg, list, tag, 8, epoch, -1);
    env.drain();
    env.check_counters();

    // Check that every truncated RE outside the uncovered PRBs left as one output beat
    expected = 6;
    env.state.check(env.sb.truncated_out == expected, $sformatf(
                    "%0d truncated REs output, expected %0d", env.sb.truncated_out, expected));
    env.state.check(env.sb.ctr[TB_CTR_RE_TRUNCATED] == expected, $sformatf(
                    "counter 20 expects %0d, %0d truncated REs were output",
                    env.sb.ctr[TB_CTR_RE_TRUNCATED], expected));
    env.expect_counter(CTR_RE_MISSING, env.sb.ctr[CTR_RE_MISSING], "the scoreboard");
    env.expect_counter(TB_CTR_RE_TRUNCATED, env.sb.ctr[TB_CTR_RE_TRUNCATED], "the scoreboard");
    $display("[%0d] %0d truncated REs output, counter 5 expects %0d, counter 20 expects %0d",
             env.state.cycle(), env.sb.truncated_out, env.sb.ctr[CTR_RE_MISSING],
             env.sb.ctr[TB_CTR_RE_TRUNCATED]);
    report();
  endtask
endclass
