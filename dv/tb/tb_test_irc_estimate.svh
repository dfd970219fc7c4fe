// Cycle estimate of IRC tables

class tb_test_irc_estimate extends tb_test_estimate;
  int bubble_bound;
  longint bubble[$];
  string bubble_names[$];

  function new(tb_env env, string name);
    super.new(env, name);
  endfunction

  // One IRC allocation over the whole carrier
  function tb_slot_cfg whole_irc(int layer_count, int gran_prbs, int group_prbs);
    tb_slot_cfg cfg = whole(layer_count, gran_prbs);
    cfg.set_irc(0, group_prbs);
    return cfg;
  endfunction

  // Sixteen allocations, every one IRC or every odd one IRC
  function tb_slot_cfg sixteen_irc(int pattern[$], int gran_prbs, int group_prbs, bit alternate);
    tb_slot_cfg cfg = sixteen(pattern, gran_prbs);
    for (int a = 0; a < NALLOC; a++) begin
      if (!alternate || a % 2 == 1) cfg.set_irc(a, group_prbs);
    end
    return cfg;
  endfunction

  // An MMSE allocation over most of the carrier ahead of an IRC one
  function tb_slot_cfg mmse_then_irc(int group_prbs);
    tb_slot_cfg cfg = base_cfg();
    int head = (env.nrb_max * 3) / 4;
    cfg.set_alloc(0, env.nlayer, 1, 0, head, stim.noise_for(snr_db), all_antennas());
    cfg.set_alloc(1, env.nlayer, 2, head, env.nrb_max - head, stim.noise_for(snr_db),
                  all_antennas());
    cfg.set_irc(1, group_prbs);
    return cfg;
  endfunction

  // Measure a table of an MMSE allocation 0 and an IRC allocation 1, and the longest run of
  // cycles in which the input holds a beat of an MMSE granule, and of the first IRC granule
  task measure_stall(string what, tb_slot_cfg cfg);
    longint run = 0;
    longint mmse_longest = 0;
    longint switch_longest = 0;
    bit done = 1'b0;
    fork
      begin
        while (!done && !(env.est_vif.tvalid && env.est_vif.tready)) @(posedge env.ctl.clk);
        while (!done) begin
          @(posedge env.ctl.clk);
          if (env.est_vif.tvalid && !env.est_vif.tready) begin
            logic [159:0] user = env.est_vif.tuser;
            run++;
            if (user[15:12] == 4'd0 && run > mmse_longest) mmse_longest = run;
            if (user[15:12] == 4'd1 && !user[25] && user[24:16] == 9'd0 && run > switch_longest)
              switch_longest = run;
          end else begin
            run = 0;
          end
        end
      end
      begin
        measure(what, cfg);
        done = 1'b1;
      end
    join
    $display(
        "[%0d] %s: input held at most %0d cycles on an MMSE granule and %0d on the first IRC granule, bubble %0d, whitening latency %0d",
        env.state.cycle(), what, mmse_longest, switch_longest, switch_longest - mmse_longest,
        bubble_bound);
    bubble_names.push_back(what);
    bubble.push_back(switch_longest - mmse_longest);
  endtask

  // An IRC table over a budget that its MMSE copy meets is rejected with code 5
  task check_budget();
    tb_slot_cfg irc = whole_irc(env.nlayer, 2, 8);
    logic [31:0] value;
    longint mmse_estimate = dn_m_estimate_whole(env.nlayer, 1, env.nrb_max);
    longint irc_estimate;

    $display("[%0d] MMSE copy of the table: estimate %0d", env.state.cycle(), mmse_estimate);

    irc.budget = 16'(mmse_estimate);
    env.write_cfg(irc);
    env.commit(irc);
    env.check_commit_status();
    irc_estimate = dn_m_estimate();
    $display("[%0d] IRC table with BUDGET %0d: estimate %0d, code %0d", env.state.cycle(),
             irc.budget, irc_estimate, env.commit_code);
    env.state.check(irc_estimate > mmse_estimate, $sformatf(
                    "IRC estimate %0d not above the MMSE estimate %0d of the same table",
                    irc_estimate,
                    mmse_estimate
                    ));
    env.state.check(
        env.commit_code == VAL_OVER_BUDGET, $sformatf(
        "IRC table over budget decided code %0d, expected %0d", env.commit_code, VAL_OVER_BUDGET));
    env.state.wait_cycles(20);
    env.axil.read_check(REG_ESTIMATE, value);
    env.state.check(longint'(value[19:0]) == irc_estimate, $sformatf(
                    "ESTIMATE %0d after the rejection, specification %0d", value[19:0], irc_estimate
                    ));
    env.check_counters();
  endtask

  virtual task run();
    int two[$] = '{2};
    int low[$] = '{1, 2};
    int top[$] = '{8};
    int alternate[$] = '{1, 8};

    top[0] = env.nlayer;
    alternate[1] = env.nlayer;
    if (mode == "budget") begin
      check_budget();
      report();
      return;
    end
    setup();
    env.strobe.start(first_slot, 20);
    env.wait_boundary();

    // Groups of 8 granules and more
    if (mode == "long") begin
      measure("1 IRC allocation, top layers, 2-PRB, COV16", whole_irc(env.nlayer, 2, 16));
      measure("1 IRC allocation, top layers, 4-PRB, COV32", whole_irc(env.nlayer, 4, 32));
      measure("16 IRC allocations, 1 and 2 layers, 1-PRB, COV16", sixteen_irc(low, 1, 16, 1'b0));
      measure("16 IRC allocations, top layers, 4-PRB, COV32", sixteen_irc(top, 4, 32, 1'b0));
      check_bounds();
      report();
      return;
    end

    // Groups of up to 4 granules, many groups and mixed tables
    measure("1 MMSE allocation, top layers, 2-PRB", whole(env.nlayer, 2));
    measure("1 IRC allocation, top layers, 2-PRB, COV4", whole_irc(env.nlayer, 2, 4));
    measure("1 IRC allocation, top layers, 2-PRB, COV8", whole_irc(env.nlayer, 2, 8));
    measure("1 IRC allocation, 1 layer, 1-PRB, COV4", whole_irc(1, 1, 4));
    measure("16 IRC allocations, 2 layers, 2-PRB, COV8", sixteen_irc(two, 2, 8, 1'b0));
    measure("16 IRC allocations, 1 and top layers, 2-PRB, COV8", sixteen_irc(alternate, 2, 8, 1'b0
            ));
    measure("MMSE and IRC alternating, 2 layers, 2-PRB, COV8", sixteen_irc(two, 2, 8, 1'b1));
    measure("MMSE and IRC alternating, top layers, 1-PRB, COV4", sixteen_irc(top, 1, 4, 1'b1));
    measure_stall("MMSE then IRC, top layers, COV8", mmse_then_irc(8));

    check_bounds();
    report();
  endtask

  // Every estimate is an upper bound within 5%, and the switch from MMSE to IRC holds the input
  // no longer than the whitening pipeline
  function void check_bounds();
    $display("estimate table: configuration, measured cycles, estimate, ratio");
    foreach (names[i]) begin
      $display("  %s | %0d | %0d | %0.3f", names[i], measured[i], estimate[i], $itor(estimate[i])
               / $itor(measured[i]));
    end
    show_spread();
    foreach (names[i]) begin
      env.state.check(estimate[i] >= measured[i] && 100 * estimate[i] <= 105 * measured[i],
                      $sformatf(
                      "%s: estimate %0d outside %0d to 1.05 x %0d",
                      names[i],
                      estimate[i],
                      measured[i],
                      measured[i]
                      ));
    end

    foreach (bubble_names[i]) begin
      env.state.check(bubble[i] <= bubble_bound, $sformatf(
                      "%s: bubble of %0d cycles at the first IRC granule, whitening latency %0d",
                      bubble_names[i],
                      bubble[i],
                      bubble_bound
                      ));
    end
  endfunction
endclass
