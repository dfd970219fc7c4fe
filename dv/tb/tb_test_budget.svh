// Over-budget rejections while the old table keeps running

class tb_test_budget extends tb_test_traffic;
  int rejects;

  function new(tb_env env, string name);
    super.new(env, name);
  endfunction

  // Two allocations, the second of more layers, with the granule list crossing them
  function tb_slot_cfg running_cfg();
    tb_slot_cfg cfg = base_cfg();
    int half = env.nrb_max / 2;
    cfg.set_alloc(2, 1, 2, 0, half, stim.noise_for(snr_db), all_antennas());
    cfg.set_alloc(7, 2, 2, half, env.nrb_max - half, stim.noise_for(snr_db), all_antennas());
    return cfg;
  endfunction

  // Every granule at the largest layer count and 1-PRB granularity
  function tb_slot_cfg heavy_cfg();
    tb_slot_cfg cfg = base_cfg();
    cfg.set_alloc(0, env.nlayer, 1, 0, env.nrb_max, stim.noise_for(snr_db), all_antennas());
    return cfg;
  endfunction

  task commit_budget(tb_slot_cfg cfg, int budget, int code, int alloc, string what);
    tb_slot_cfg next = cfg.copy();
    int epoch = env.epoch;
    next.budget = budget;
    $display("[%0d] %s: BUDGET %0d, expected code %0d at allocation %0d", env.state.cycle(), what,
             budget, code, alloc);
    env.write_cfg(next);
    env.commit(next);
    env.state.check(env.commit_code == code && env.commit_alloc == alloc, $sformatf(
                    "%s: model decides code %0d at allocation %0d, estimate %0d",
                    what,
                    env.commit_code,
                    env.commit_alloc,
                    dn_m_estimate()
                    ));
    env.check_commit_status();
    if (code != VAL_OK) begin
      env.check_registers();
      env.state.check(env.epoch == epoch, $sformatf("%s: epoch moved to %0d", what, env.epoch));
      rejects++;
    end
  endtask

  virtual task run();
    tb_slot_cfg running = running_cfg();
    tb_slot_cfg heavy = heavy_cfg();
    longint estimate;
    int heavy_budget = sym_cycles;

    // Halve the heavy table's budget where the build computes it within one symbol
    if (dn_m_estimate_whole(env.nlayer, 0, env.nrb_max) <= heavy_budget) begin
      heavy_budget = int'(dn_m_estimate_whole(env.nlayer, 0, env.nrb_max) / 2);
    end

    show_cfg(running);
    show_cfg(heavy);
    setup();
    env.configure(running);
    estimate = dn_m_estimate();
    $display("[%0d] running table estimate %0d, budget %0d", env.state.cycle(), estimate,
             running.budget);

    // Keep the intake lead below the smallest budget applied here, because a lead at or above the
    // budget closes the intake at the first waiting RE, which other tests cover
    if (intake_lead >= int'(estimate)) begin
      intake_lead = int'(estimate) / 2;
      setup();
    end
    env.strobe.start(first_slot, 20);
    traffic_on = 1'b1;
    fork
      traffic(slots, data_syms);
      begin
        env.wait_boundary();

        // A table over its budget, then the running table under budgets cut below it
        commit_budget(heavy, heavy_budget, VAL_OVER_BUDGET, 0, "largest layer count at 1-PRB");
        commit_budget(running, int'(estimate) - 1, VAL_OVER_BUDGET, 7, "budget one below");
        commit_budget(running, 1, VAL_OVER_BUDGET, first_block_alloc(running), "budget 1");

        // A budget equal to the estimate passes
        commit_budget(running, int'(estimate), VAL_OK, 0, "budget equal to the estimate");
        while (env.commit_pending) @(posedge env.ctl.clk);
      end
    join
    env.drain();
    env.check_counters();
    check_accounting();
    env.state.check(
        env.commits_rejected == rejects && env.commits_applied == 2 && rejects == 3, $sformatf(
        "%0d rejected and %0d applied, expected 3 and 2", env.commits_rejected, env.commits_applied
        ));
    report();
  endtask
endclass
