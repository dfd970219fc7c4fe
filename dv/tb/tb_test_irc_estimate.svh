// Cycle estimate of IRC tables

class tb_test_irc_estimate extends tb_test_estimate;
  int bubble_bound;
  longint bubble[$];
  string bubble_names[$];
  bit waiting_re;
  longint re_out;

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

  // Add an allocation of a small table, IRC when group_prbs is above 0. Layer counts above the
  // build's are cut to it, and a mask with too few antennas of the build is widened to every one.
  function void add_small(tb_slot_cfg cfg, int a, int layer_count, int gran_prbs, int group_prbs,
                          int start, int count, int unsigned mask);
    int layers = (layer_count > env.nlayer) ? env.nlayer : layer_count;
    int unsigned used = mask & all_antennas();
    if ($countones(used) < layers) used = all_antennas();
    cfg.set_alloc(a, layers, gran_prbs, start, count, stim.noise_for(snr_db), used);
    if (group_prbs > 0) cfg.set_irc(a, group_prbs);
  endfunction

  // Two IRC allocations over 9 of 14 PRBs, the second one masked
  function tb_slot_cfg two_small_irc();
    tb_slot_cfg cfg = base_cfg();
    cfg.nrb = 14;
    add_small(cfg, 0, 2, 1, 4, 0, 5, all_antennas());
    add_small(cfg, 1, 3, 4, 8, 5, 4, 32'h51E5_69A3);
    cfg.noise_var[0] = 3975;
    cfg.noise_var[1] = 2163;
    return cfg;
  endfunction

  // Random table of 1 to 4 allocations within 25 PRBs, most of them IRC
  function tb_slot_cfg small_random();
    tb_slot_cfg cfg = base_cfg();
    int count = 1 + $urandom_range(3);
    int start = $urandom_range(2);
    int slots[$];
    bit any_irc = 1'b0;

    cfg.nrb = 8 + $urandom_range(17);
    for (int i = 0; i < NALLOC; i++) slots.push_back(i);
    slots.shuffle();
    for (int i = 0; i < count; i++) begin
      int room = cfg.nrb - start - (count - 1 - i);
      int width;
      int layers;
      if (room < 1) break;
      width  = 1 + $urandom_range((room > 12 ? 12 : room) - 1);
      layers = 1 + $urandom_range(env.nlayer - 1);
      cfg.set_alloc(slots[i], layers, 1 << $urandom_range(2), start, width,
                    stim.noise_for(10.0 + $urandom_range(20)), random_mask(layers));
      if ($urandom_range(3) != 0) begin
        cfg.set_irc(slots[i], 4 << $urandom_range(3));
        any_irc = 1'b1;
      end
      start += width;
    end

    // Keep at least one IRC allocation
    if (!any_irc) cfg.set_irc(slots[0], 4 << $urandom_range(3));
    return cfg;
  endfunction

  // Queue one RE of PRB 0 at the boundary, so that it waits in the buffer for the bank
  virtual task at_boundary(tb_slot_cfg cfg, tb_granule list[$], int tag, int epoch);
    tb_symbol symbol;
    longint beats = env.out_mon.beats;
    if (!waiting_re) return;
    symbol = stim.make_symbol(cfg, list, tag, 0, epoch);
    symbol.re = symbol.re[0:0];
    env.smp.send(symbol);
    re_out = -1;
    fork
      begin
        while (env.out_mon.beats == beats) @(posedge env.ctl.clk);
        re_out = env.out_mon.last_cycle;
      end
    join_none
  endtask

  // Name a table by its allocations as built
  function string describe(tb_slot_cfg cfg);
    string text = $sformatf("NRB %0d", cfg.nrb);
    for (int a = 0; a < NALLOC; a++) begin
      if (!cfg.enable[a]) continue;
      text = {text, $sformatf("; %0dL %0d-PRB %0s PRB %0d+%0d", cfg.layers[a], cfg.gran[a],
                              cfg.irc[a] ? $sformatf("COV%0d", cfg.cov_prbs[a]) : "MMSE",
                              cfg.prb_start[a], cfg.prb_count[a])};
      if (cfg.ant_mask[a] != all_antennas()) text = {text, $sformatf(" mask %0h", cfg.ant_mask[a])};
    end
    return text;
  endfunction

  // Measure a table and say at once how its estimate stands against the target
  task measure_small(string label, tb_slot_cfg cfg, bit with_re = 1'b0);
    string what = {label, ", ", describe(cfg)};
    longint ready;
    longint limit;
    real ratio;
    waiting_re = with_re;
    measure(what, cfg);
    waiting_re = 1'b0;
    ready = first_beat[$] + measured[$];
    ratio = $itor(estimate[$]) / $itor(measured[$]);
    $display("[%0d] %s: ratio %0.3f, %0s", env.state.cycle(), what, ratio,
             (estimate[$] < measured[$]) ? "estimate BELOW the measured cycles" :
             (100 * estimate[$] <= 105 * measured[$]) ? "within 5%" : "more than 5% above");
    if (!with_re) return;

    // Wait for the RE and place it after the bank
    limit = env.state.cycle() + 20000;
    while (re_out < 0 && env.state.cycle() < limit) @(posedge env.ctl.clk);
    env.state.check(re_out >= 0, $sformatf("%s: the waiting RE did not leave", what));
    $display("[%0d] %s: waiting RE out %0d cycles after the first estimate beat, bank after %0d",
             env.state.cycle(), what, re_out - first_beat[$], measured[$]);
    env.state.check(re_out > ready, $sformatf("%s: waiting RE out in cycle %0d, bank ready in %0d",
                                              what, re_out, ready));
  endtask

  // Small tables at one to four allocations, every granularity and group size
  task run_small();
    tb_slot_cfg cfg;

    measure_small("small table 1, one RE waiting", two_small_irc(), 1'b1);

    // One IRC allocation
    cfg = base_cfg();
    add_small(cfg, 0, 1, 1, 4, 0, 1, all_antennas());
    measure_small("small table 2", cfg);
    cfg = base_cfg();
    add_small(cfg, 0, 8, 1, 4, 3, 4, all_antennas());
    measure_small("small table 3", cfg);
    cfg = base_cfg();
    add_small(cfg, 0, 2, 2, 8, 0, 16, 32'h0F0F_00F3);
    measure_small("small table 4", cfg);
    cfg = base_cfg();
    add_small(cfg, 0, 5, 4, 16, 1, 24, all_antennas());
    measure_small("small table 5", cfg);
    cfg = base_cfg();
    add_small(cfg, 0, 3, 4, 32, 0, 25, 32'hA5A5_A5A5);
    measure_small("small table 6", cfg);
    cfg = base_cfg();
    cfg.nrb = 6;
    add_small(cfg, 0, 6, 2, 4, 0, 6, all_antennas());
    measure_small("small table 7", cfg);

    // MMSE and IRC together
    cfg = base_cfg();
    add_small(cfg, 0, 4, 2, 0, 0, 10, all_antennas());
    add_small(cfg, 1, 1, 1, 4, 10, 8, all_antennas());
    measure_small("small table 8", cfg);
    cfg = base_cfg();
    add_small(cfg, 0, 6, 2, 8, 0, 8, 32'hFFFF_0F0F);
    add_small(cfg, 1, 8, 1, 0, 8, 8, all_antennas());
    measure_small("small table 9", cfg);
    cfg = base_cfg();
    add_small(cfg, 0, 5, 1, 16, 0, 16, 32'h7777_7777);
    add_small(cfg, 1, 1, 4, 0, 16, 4, all_antennas());
    add_small(cfg, 2, 7, 2, 4, 20, 5, all_antennas());
    measure_small("small table 10", cfg);

    // Four allocations, every group size
    cfg = base_cfg();
    add_small(cfg, 0, 1, 1, 4, 0, 4, all_antennas());
    add_small(cfg, 1, 2, 2, 8, 4, 8, all_antennas());
    add_small(cfg, 2, 4, 4, 16, 12, 8, 32'h00FF_FF00);
    add_small(cfg, 3, 8, 1, 32, 20, 5, all_antennas());
    measure_small("small table 11", cfg);
    cfg = base_cfg();
    add_small(cfg, 0, 8, 4, 0, 0, 4, all_antennas());
    add_small(cfg, 1, 3, 2, 8, 4, 6, 32'h1111_1111);
    add_small(cfg, 2, 2, 1, 0, 10, 3, all_antennas());
    add_small(cfg, 3, 7, 1, 4, 13, 2, all_antennas());
    measure_small("small table 12", cfg);

    // Random small tables
    for (int i = 0; i < tables; i++) begin
      cfg = small_random();
      measure_small($sformatf("small random table %0d, %0d list entries", i, cfg.list_total()),
                    cfg);
    end
  endtask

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

    if (mode == "small") begin
      run_small();
      check_bounds();
      report();
      return;
    end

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

  // Tables whose bank came later than their estimate
  function void show_below();
    int below = 0;
    foreach (names[i]) begin
      if (estimate[i] < measured[i]) begin
        below++;
        $display("  below: %s, estimate %0d, measured %0d", names[i], estimate[i], measured[i]);
      end
    end
    $display("%0d of %0d tables measured above their estimate", below, names.size());
  endfunction

  // Every estimate is an upper bound within 5%, and the switch from MMSE to IRC holds the input
  // no longer than the whitening pipeline
  function void check_bounds();
    $display("estimate table: configuration, measured cycles, estimate, ratio");
    foreach (names[i]) begin
      $display("  %s | %0d | %0d | %0.3f", names[i], measured[i], estimate[i], $itor(estimate[i])
               / $itor(measured[i]));
    end
    show_spread();
    show_below();
    foreach (names[i]) begin
      env.state.check(estimate[i] >= measured[i], $sformatf(
                      "%s: estimate %0d below the measured %0d cycles", names[i], estimate[i],
                      measured[i]));
    end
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
