// Commits placed at the boundary and just before or after it

class tb_test_commit extends tb_test;
  bit after_boundary;

  function new(tb_env env, string name);
    super.new(env, name);
    after_boundary = $test$plusargs("commit_after_boundary");
  endfunction

  function tb_slot_cfg cfg_a();
    tb_slot_cfg cfg = base_cfg();
    cfg.set_alloc(0, 1, 2, 0, env.nrb_max / 2, stim.noise_for(snr_db), all_antennas());
    cfg.set_alloc(1, 2, 2, env.nrb_max / 2, env.nrb_max - env.nrb_max / 2, stim.noise_for(snr_db),
                  all_antennas());
    return cfg;
  endfunction

  function tb_slot_cfg cfg_b();
    tb_slot_cfg cfg = base_cfg();
    cfg.out_shift = 11;
    cfg.set_alloc(0, 2, 4, 2, env.nrb_max - 5, stim.noise_for(snr_db - 3.0), all_antennas());
    return cfg;
  endfunction

  // Write a new shadow copy and commit it so that its write lands at a set cycle
  task commit_at(tb_slot_cfg cfg, longint target);
    longint start;
    longint latency;
    env.write_cfg(cfg);

    // Measure how many cycles the slave takes to accept a write issued now
    start = env.state.cycle();
    env.axil.write_check(REG_SH_OUT_SHIFT, cfg.out_shift, AXI_OKAY, 0);
    latency = env.axil.last_write_cycle - start;
    env.state.check(env.state.cycle() < target - latency, "no time left to place the commit");
    env.state.wait_until(target - latency);
    env.commit(cfg, 0);
    env.state.check(env.axil.last_write_cycle == target, $sformatf(
                    "commit landed in cycle %0d, not %0d", env.axil.last_write_cycle, target));
  endtask

  virtual task run();
    tb_slot_cfg a = cfg_a();
    tb_slot_cfg b = cfg_b();
    int offsets[4] = '{0, 1, VAL_CYCLES, VAL_CYCLES - 1};
    tb_slot_cfg next;
    int expected_epoch;

    // An offset of -1 lands the commit in the cycle after the boundary
    if (after_boundary) offsets = '{-1, 0, -1, 1};
    setup();
    env.configure(a);
    env.strobe.start(first_slot, 20);
    env.wait_boundary();

    // Isolate the slot senders, because wait fork in this process would also wait for the
    // drivers that the environment forked before the test began
    fork
      begin
        fork
          run_slot(env.active_cfg, 0, 1);
        join_none

        // Each commit aims at the next boundary minus an offset
        foreach (offsets[i]) begin
          longint boundary = env.strobe.next_boundary();
          next = (i % 2 == 0) ? b : a;
          expected_epoch = (offsets[i] >= VAL_CYCLES) ? (env.epoch + 1) % 16 : env.epoch;
          $display("[%0d] commit %0d cycles %0s the boundary at %0d", env.state.cycle(),
                   offsets[i] < 0 ? -offsets[i] : offsets[i], offsets[i] < 0 ? "after" : "before",
                   boundary);
          commit_at(next, boundary - offsets[i]);

          // Check the epoch of the targeted boundary, which a commit written in its own cycle has
          // already passed when commit_at returns
          env.state.wait_until(boundary + 2);
          env.state.check(env.epoch == expected_epoch, $sformatf(
                          "model epoch %0d, expected %0d", env.epoch, expected_epoch));
          fork
            run_slot(env.active_cfg, 0, 1);
          join_none
          if (env.commit_pending) begin
            env.wait_boundary();
            env.state.check(!env.commit_pending && env.epoch == (expected_epoch + 1) % 16,
                            $sformatf(
                            "commit of cycle %0d not applied at the boundary after %0d, epoch %0d",
                            boundary - offsets[i],
                            boundary,
                            env.epoch
                            ));
            fork
              run_slot(env.active_cfg, 0, 1);
            join_none
          end
        end
        wait fork;
      end
    join
    env.drain();
    env.check_counters();
    env.state.check(env.commits_applied == 5, $sformatf(
                    "%0d commits applied, expected 5", env.commits_applied));
    report();
  endtask
endclass
