// Half the antennas masked and unmasked by commits under traffic

class tb_test_mask extends tb_test_traffic;
  function new(tb_env env, string name);
    super.new(env, name);
  endfunction

  function tb_slot_cfg mask_cfg(bit half);
    tb_slot_cfg cfg = base_cfg();
    int unsigned low_half = (env.nant >= 32) ? 32'h0000_FFFF : (32'd1 << (env.nant / 2)) - 1;
    int unsigned alternate = 32'h5555_5555 & all_antennas();
    int split = env.nrb_max / 2;
    int other = (layers == 1) ? 2 : 1;

    // Keep the last symbol of a slot waiting into the next slot
    cfg.budget = 2 * sym_cycles;
    cfg.set_alloc(0, layers, 2, 0, split, stim.noise_for(snr_db), half ? low_half : all_antennas());
    cfg.set_alloc(1, other, 1, split, env.nrb_max - split, stim.noise_for(snr_db),
                  half ? alternate : all_antennas());
    if (irc_group > 0) begin
      cfg.set_irc(0, irc_group);
      cfg.set_irc(1, irc_group);
    end
    return cfg;
  endfunction

  // Commit in the middle of the current slot
  task commit_mid_slot(tb_slot_cfg cfg);
    wait_symbol(1);
    env.write_cfg(cfg);
    env.commit(cfg);
    env.check_commit_status();
    env.state.check(env.commit_pending, "mask commit was not accepted");
  endtask

  virtual task run();
    tb_slot_cfg full = mask_cfg(1'b0);
    tb_slot_cfg half = mask_cfg(1'b1);
    tb_granule list[$];
    int tag;
    int last_sym = syms_per_slot - 1;

    show_cfg(full);
    show_cfg(half);
    setup();
    env.configure(full);
    env.strobe.start(first_slot, 20);

    // Slot 0 under every antenna, with its estimates held past the next boundary
    env.wait_boundary();
    tag = env.sb.current().slot_num;
    stim.make_granules(full, tag, env.epoch, list);
    commit_mid_slot(half);
    wait_symbol(last_sym);
    env.smp.send(stim.make_symbol(full, list, tag, last_sym, env.epoch));
    res_sent += full.nrb * SC_PER_PRB;
    $display("[%0d] slot %0d: last symbol sent, estimates held", env.state.cycle(), tag);

    // The mask applies here, while slot 0 still computes under the old one
    env.wait_boundary();
    env.state.check(env.active_cfg.ant_mask[0] != all_antennas(), "half mask did not apply");
    env.state.wait_cycles(2);
    foreach (list[i]) env.est.send(list[i]);
    $display("[%0d] slot %0d estimates sent after the mask applied", env.state.cycle(), tag);
    run_slot(env.active_cfg, 0, data_syms);
    res_sent += longint'(data_syms) * half.nrb * SC_PER_PRB;

    // Unmask from the slot after next
    env.wait_boundary();
    run_slot(env.active_cfg, 0, data_syms);
    res_sent += longint'(data_syms) * half.nrb * SC_PER_PRB;
    commit_mid_slot(full);
    env.wait_boundary();
    env.state.check(env.active_cfg.ant_mask[0] == all_antennas(), "full mask did not apply");
    run_slot(env.active_cfg, 0, data_syms);
    res_sent += longint'(data_syms) * full.nrb * SC_PER_PRB;

    env.drain();
    env.check_counters();
    check_accounting();
    env.state.check(
        env.sb.ctr[CTR_RE_LATE] == 0 && env.sb.ctr[CTR_RE_MISSING] == 0 &&
                    env.sb.ctr[CTR_RE_EPOCH] == 0 && env.sb.ctr[CTR_RE_UNKNOWN] == 0,
        $sformatf(
        "%0d REs out, %0d late, %0d missing, expected every one equalized",
        env.sb.outputs,
        env.sb.ctr[CTR_RE_LATE],
        env.sb.ctr[CTR_RE_MISSING]
        ));
    report();
  endtask
endclass
