// Interference-rejection combining at the ports

class tb_test_irc extends tb_test_abort;
  string irc_case;
  int group_prbs;
  int last_flagged;

  function new(tb_env env, string name);
    super.new(env, name);
    if (!$value$plusargs("irc=%s", irc_case)) irc_case = "order";
    group_prbs = (irc_group > 0) ? irc_group : 8;
    if (!$value$plusargs("inr=%f", stim.inr_db)) stim.inr_db = 20.0;
    if (!$value$plusargs("gain_error=%f", stim.gain_error)) stim.gain_error = 0.0;
  endfunction

  // IRC on the lower half of the carrier and MMSE with another layer count on the upper half
  function tb_slot_cfg irc_cfg(int noise_scale_db = 0);
    tb_slot_cfg cfg = base_cfg();
    int half = env.nrb_max / 2;
    int other = (layers == 1) ? 2 : 1;
    cfg.set_alloc(0, layers, 2, 0, half, stim.noise_for(snr_db + noise_scale_db), all_antennas());
    cfg.set_irc(0, group_prbs);
    cfg.set_alloc(1, other, 1, half, env.nrb_max - half, stim.noise_for(snr_db), all_antennas());
    return cfg;
  endfunction

  // MMSE, IRC and MMSE allocations back to back, each with its own layer count
  function tb_slot_cfg mixed_cfg();
    tb_slot_cfg cfg = base_cfg();
    int third = env.nrb_max / 3;
    int top = (env.nlayer < 4) ? env.nlayer : 4;
    cfg.set_alloc(0, 1, 2, 0, third, stim.noise_for(snr_db), all_antennas());
    cfg.set_alloc(1, top, 1, third, third, stim.noise_for(snr_db), all_antennas());
    cfg.set_irc(1, 4);
    cfg.set_alloc(2, 2, 4, 2 * third, env.nrb_max - 2 * third, stim.noise_for(snr_db),
                  all_antennas());
    return cfg;
  endfunction

  // Sixteen IRC allocations of 4-PRB groups that give the largest group count of the build
  function tb_slot_cfg full_store_cfg();
    tb_slot_cfg cfg = base_cfg();
    int wide = env.nrb_max - (NALLOC - 1);
    for (int a = 0; a < NALLOC - 1; a++) begin
      cfg.set_alloc(a, 1, 1, a, 1, stim.noise_for(snr_db), all_antennas());
      cfg.set_irc(a, 4);
    end
    cfg.set_alloc(NALLOC - 1, 1, 4, NALLOC - 1, wide, stim.noise_for(snr_db), all_antennas());
    cfg.set_irc(NALLOC - 1, 4);
    return cfg;
  endfunction

  // List index of the first granule of a covariance group
  function int first_of_group(tb_slot_cfg cfg, int a, int group);
    for (int g = 0; g < cfg.gran_count(a); g++) begin
      if (cfg.cov_of_gran(a, g) == group) return cfg.list_base(a) + g;
    end
    return -1;
  endfunction

  function int last_of_group(tb_slot_cfg cfg, int a, int group);
    int last = -1;
    for (int g = 0; g < cfg.gran_count(a); g++) begin
      if (cfg.cov_of_gran(a, g) == group) last = cfg.list_base(a) + g;
    end
    return last;
  endfunction

  // Order in which the entries of a list are sent for a case
  function void plan(tb_slot_cfg cfg, tb_granule list[$], string what, ref tb_granule sent[$]);
    int cov1 = cfg.cov_base(0) + 1;
    tb_granule entry;
    sent = list;
    case (what)
      "skip": begin
        sent.delete(cov1);
      end
      "repeat": begin
        sent.insert(1, list[0].copy());
      end
      "reorder": begin
        sent[0] = list[cov1];
        sent[cov1] = list[0];
      end
      "late": begin
        entry = list[cov1];
        sent.delete(cov1);
        sent.insert(last_of_group(cfg, 0, 1), entry);
      end
      "gran_first": begin
        entry = list[first_of_group(cfg, 0, 1)];
        sent.delete(first_of_group(cfg, 0, 1));
        sent.insert(cov1, entry);
      end
      "drop_last": begin
        sent.delete(last_of_group(cfg, 0, 0));
      end
      "frame": begin
        entry = list[0].copy();
        entry.beats = cov_beats(env.nant) - 1;
        sent.insert(0, entry);
      end
      "close_mid": begin
        int keep = (first_of_group(cfg, 0, 0) + last_of_group(cfg, 0, 0) + 1) / 2;
        while (sent.size() > keep) void'(sent.pop_back());
      end
      default: ;
    endcase
  endfunction

  // Count the groups of a list whose inverse is flagged near-singular
  function int flagged_groups(tb_slot_cfg cfg, tb_granule list[$]);
    int flagged = 0;
    for (int i = 0; i < cfg.cov_total(); i++) begin
      int csh, qexp, singular;
      int q[2048];
      int a = list[i].alloc;
      dn_c_cov_invert(env.nant, cfg.ant_mask[a], cfg.noise_var[a], cfg.det_floor, list[i].raw, csh,
                      q, qexp, singular);
      flagged += singular;
    end
    return flagged;
  endfunction

  // Send one slot's entries in the order of a case, then its data symbols
  task irc_slot(tb_slot_cfg cfg, string what, int nsyms);
    tb_granule list[$];
    tb_granule sent[$];
    int tag = env.sb.current().slot_num;
    int epoch = env.epoch;
    stim.make_granules(cfg, tag, epoch, list);
    last_flagged = flagged_groups(cfg, list);
    plan(cfg, list, what, sent);
    foreach (sent[i]) env.est.send(sent[i]);
    $display(
        "[%0d] slot %0d (%s): %0d covariance entries, %0d near-singular, and %0d granules listed, %0d entries queued",
        env.state.cycle(), tag, what, cfg.cov_total(), last_flagged, list.size() - cfg.cov_total(),
        sent.size());
    for (int s = 0; s < nsyms; s++) begin
      tb_symbol symbol = stim.make_symbol(cfg, list, tag, s, epoch);
      if (s > 0) wait_symbol(s);
      env.smp.send(symbol);
    end
  endtask

  // Check the tallies of covariance entries and groups against a case
  function void expect_tally(string what, longint accepted, longint dropped, longint missing);
    env.state.check(
        env.sb.ctr[TB_CTR_COV_ACCEPTED] == accepted &&
                    env.sb.ctr[TB_CTR_COV_DROPPED] == dropped &&
                    env.sb.ctr[TB_CTR_COV_MISSING] == missing,
        $sformatf(
        "%s: %0d covariance entries accepted, %0d dropped, %0d groups missing, expected %0d, %0d and %0d",
        what,
        env.sb.ctr[TB_CTR_COV_ACCEPTED],
        env.sb.ctr[TB_CTR_COV_DROPPED],
        env.sb.ctr[TB_CTR_COV_MISSING],
        accepted,
        dropped,
        missing
        ));
    $display(
        "[%0d] %s: %0d entries accepted, %0d dropped, %0d groups missing, %0d REs with COV_MISSING",
        env.state.cycle(), what, accepted, dropped, missing, env.sb.cov_missing_out);
  endfunction

  // REs of a covariance group of allocation 0 over the data symbols sent
  function longint group_res(tb_slot_cfg cfg, int group, int nsyms);
    int prbs = cfg.prb_count[0] - group * cfg.cov_prbs[0];
    if (prbs > cfg.cov_prbs[0]) prbs = cfg.cov_prbs[0];
    return longint'(prbs) * SC_PER_PRB * nsyms;
  endfunction

  // One disturbed slot, then a slot in list order whose REs must all be equalized
  task run_order_case();
    tb_slot_cfg cfg = irc_cfg();
    tb_slot_rec clean;
    int groups = cfg.cov_total();
    longint accepted;
    longint dropped;
    longint missing;
    longint zeroed;

    setup();
    env.configure(cfg);
    env.strobe.start(first_slot, 20);
    env.wait_boundary();
    irc_slot(cfg, irc_case, data_syms);
    env.drain();

    // Work out the tallies of the disturbed slot by the interface rules
    accepted = groups;
    dropped  = 0;
    missing  = 0;
    zeroed   = 0;
    case (irc_case)
      "skip", "late": begin
        accepted = groups - 1;
        dropped  = (irc_case == "skip") ? 0 : 1;
        missing  = 1;
        zeroed   = group_res(cfg, 1, data_syms);
      end
      // The early granule skips every covariance entry from group 1 on, because all of
      // them come before it in the list
      "gran_first": begin
        accepted = 1;
        dropped  = groups - 1;
        missing  = groups - 1;
        zeroed   = 0;
        for (int g = 1; g < groups; g++) zeroed += group_res(cfg, g, data_syms);
      end
      "repeat": dropped = 1;
      "reorder": begin
        accepted = groups - 1;
        dropped  = 1;
        missing  = 1;
        zeroed   = group_res(cfg, 0, data_syms);
      end
      "frame":  dropped = 1;
      "close_mid": begin
        accepted = groups;
      end
      default:  ;
    endcase
    expect_tally(irc_case, accepted, dropped, missing);
    if (irc_case != "close_mid") begin
      env.state.check(env.sb.cov_missing_out == zeroed, $sformatf(
                      "%0d REs left with COV_MISSING, expected %0d", env.sb.cov_missing_out, zeroed
                      ));
    end

    // Send the next slot in list order, which equalizes every RE
    env.wait_boundary();
    clean = env.sb.current();
    irc_slot(cfg, "order", data_syms);
    env.drain();
    check_clean(clean);
    env.check_counters();
    report();
  endtask

  // A table with tuser[31:25] set on every granule gives the outputs of the same table with them
  // clear: both slots get the same estimates and samples
  task run_mmse_bits();
    tb_slot_cfg cfg = base_cfg();
    tb_granule list[$];
    tb_symbol symbols[$];
    int half = env.nrb_max / 2;
    cfg.set_alloc(0, layers, 2, 0, half, stim.noise_for(snr_db), all_antennas());
    cfg.set_alloc(1, (layers == 1) ? 2 : 1, 1, half, env.nrb_max - half, stim.noise_for(snr_db),
                  all_antennas());
    setup();
    env.configure(cfg);
    env.strobe.start(first_slot, 20);
    for (int round = 0; round < 2; round++) begin
      int tag;
      env.wait_boundary();
      tag = env.sb.current().slot_num;
      if (round == 0) begin
        stim.make_granules(cfg, tag, env.epoch, list);
        for (int s = 0; s < data_syms; s++) begin
          symbols.push_back(stim.make_symbol(cfg, list, tag, s, env.epoch));
        end
      end
      foreach (list[i]) begin
        tb_granule g = list[i].copy();
        g.slot_tag  = tag;
        g.user_high = (round == 0) ? 0 : 7'h7F;
        env.est.send(g);
      end
      env.sb.capture = (round == 0) ? 1 : 2;
      foreach (symbols[s]) begin
        tb_symbol symbol = new(tag, symbols[s].sym, env.epoch);
        symbol.re = symbols[s].re;
        if (s > 0) wait_symbol(s);
        env.smp.send(symbol);
      end
      env.drain();
      $display("[%0d] slot %0d: granules sent with tuser[31:25] = 0x%02h", env.state.cycle(), tag,
               (round == 0) ? 0 : 7'h7F);
    end
    env.sb.capture = 0;
    env.state.check(
        env.sb.captured[1].size() > 0 && env.sb.captured[1].size() == env.sb.captured[2].size(),
        $sformatf("%0d and %0d REs captured", env.sb.captured[1].size(), env.sb.captured[2].size()
        ));
    foreach (env.sb.captured[1][i]) begin
      if (i >= env.sb.captured[2].size()) break;
      env.state.check(env.sb.captured[1][i] == env.sb.captured[2][i], $sformatf(
                      "RE %0d differs with tuser[31:25] set", i));
    end
    $display("[%0d] %0d REs equal with tuser[31:25] clear and set", env.state.cycle(),
             env.sb.captured[1].size());
    env.check_counters();
    expect_tally("MMSE with tuser[31:25]", 0, 0, 0);
    report();
  endtask

  // Slots of an MMSE and IRC table with different layer counts back to back
  task run_mixed();
    tb_slot_cfg cfg = mixed_cfg();
    setup();
    env.configure(cfg);
    env.strobe.start(first_slot, 20);
    for (int n = 0; n < slots; n++) begin
      tb_slot_rec rec;
      env.wait_boundary();
      rec = env.sb.current();
      irc_slot(cfg, "order", data_syms);
      env.drain();
      check_clean(rec);
    end
    env.check_counters();
    expect_tally("mixed", longint'(slots) * cfg.cov_total(), 0, 0);
    report();
  endtask

  // Write a table and place its commit write in a given cycle
  task commit_at(tb_slot_cfg cfg, longint target);
    longint start;
    longint latency;
    env.write_cfg(cfg);
    start = env.state.cycle();
    env.axil.write_check(REG_SH_OUT_SHIFT, cfg.out_shift, AXI_OKAY, 0);
    latency = env.axil.last_write_cycle - start;
    env.state.check(env.state.cycle() < target - latency, "no time left to place the commit");
    env.state.wait_until(target - latency);
    env.commit(cfg, 0);
    env.state.check(env.axil.last_write_cycle == target, $sformatf(
                    "commit landed in cycle %0d, not %0d", env.axil.last_write_cycle, target));
  endtask

  // A commit whose validation ends in a boundary cycle swaps IRC between the two allocations
  task run_switch();
    tb_slot_cfg first = irc_cfg();
    tb_slot_cfg second = irc_cfg();
    longint target;
    second.irc[0] = 1'b0;
    second.set_irc(1, 4);
    setup();
    env.configure(first);
    env.strobe.start(first_slot, 20);
    env.wait_boundary();
    irc_slot(first, "order", data_syms);
    target = env.strobe.next_boundary() - VAL_CYCLES;
    commit_at(second, target);
    $display("[%0d] commit placed in cycle %0d, validation ends at the boundary of cycle %0d",
             env.state.cycle(), target, target + VAL_CYCLES);
    env.wait_boundary();
    env.state.check(env.active_cfg.irc[1] && !env.active_cfg.irc[0],
                    "the commit did not apply at the boundary its validation ended in");
    irc_slot(env.active_cfg, "order", data_syms);
    env.drain();
    check_clean(env.sb.current());
    env.check_counters();
    report();
  endtask

  // NOISE_VAR = 0 with a covariance of the interferer alone, which has rank one
  task run_noiseless();
    tb_slot_cfg cfg = irc_cfg();
    cfg.noise_var[0] = 0;
    setup();
    env.configure(cfg);
    env.strobe.start(first_slot, 20);
    env.wait_boundary();
    irc_slot(cfg, "order", data_syms);
    env.state.check(
        last_flagged == cfg.cov_total(), $sformatf(
        "%0d of %0d rank-one groups flagged near-singular", last_flagged, cfg.cov_total()));
    env.drain();
    env.check_counters();
    expect_tally("noiseless", cfg.cov_total(), 0, 0);
    report();
  endtask

  // An abort or a reset between the granules of a group, then a slot in list order
  task run_break(bit by_reset);
    tb_slot_cfg cfg = irc_cfg();
    tb_granule list[$];
    tb_slot_rec clean;
    int tag;
    int stop;
    setup();
    env.configure(cfg);
    env.strobe.start(first_slot, 20);
    fork
      watch_est();
    join_none
    env.wait_boundary();
    tag = env.sb.current().slot_num;
    stim.make_granules(cfg, tag, env.epoch, list);
    stop = (first_of_group(cfg, 0, 0) + last_of_group(cfg, 0, 0) + 1) / 2;
    for (int i = 0; i < stop; i++) env.est.send(list[i]);
    while (env.est.busy > 1) @(posedge env.ctl.clk);
    if (by_reset) begin
      $display("[%0d] reset in the middle of covariance group 0", env.state.cycle());
      env.reset(5);
      setup();
      env.configure(cfg);
      env.strobe.start(first_slot, 20);
    end else begin
      $display("[%0d] abort in the middle of covariance group 0", env.state.cycle());
      abort_and_wait(1'b1);
      env.est.flush();
    end
    env.wait_boundary();
    clean = env.sb.current();
    irc_slot(cfg, "order", data_syms);
    env.drain();
    check_clean(clean);
    env.check_counters();
    report();
  endtask

  // Two slots with the largest group count, so that the second waits for store room
  task run_full_store();
    tb_slot_cfg cfg = full_store_cfg();
    int expected = (env.nrb_max + 3 * NALLOC) / 4;
    setup();
    env.state.check(cfg.cov_total() == expected, $sformatf(
                    "table holds %0d covariance groups, the store %0d", cfg.cov_total(), expected));
    env.configure(cfg);
    env.strobe.start(first_slot, 20);
    for (int n = 0; n < 2; n++) begin
      tb_slot_rec rec;
      env.wait_boundary();
      rec = env.sb.current();
      irc_slot(cfg, "order", data_syms);
      if (n == 1) begin
        env.drain();
        check_clean(rec);
      end
    end
    env.check_counters();
    expect_tally("full store", 2 * longint'(expected), 0, 0);
    report();
  endtask

  virtual task run();
    $display("IRC case %s, %0d-PRB groups, INR %0.1f dB", irc_case, group_prbs, stim.inr_db);
    case (irc_case)
      "mmse_bits": run_mmse_bits();
      "mixed": run_mixed();
      "switch": run_switch();
      "noiseless": run_noiseless();
      "abort": run_break(1'b0);
      "reset": run_break(1'b1);
      "full_store": run_full_store();
      default: run_order_case();
    endcase
  endtask
endclass
