// Cycle estimate against the measured weight path

class tb_test_estimate extends tb_test_traffic;
  string names[$];
  longint measured[$];
  longint estimate[$];
  longint first_beat[$];
  string mode;
  int tables;

  function new(tb_env env, string name);
    super.new(env, name);
    if (!$value$plusargs("mode=%s", mode)) mode = "fixed";
    if (!$value$plusargs("tables=%d", tables)) tables = 10;
  endfunction

  // One allocation over the whole carrier
  function tb_slot_cfg whole(int layer_count, int gran_prbs);
    tb_slot_cfg cfg = base_cfg();
    cfg.set_alloc(0, layer_count, gran_prbs, 0, env.nrb_max, stim.noise_for(snr_db),
                  all_antennas());
    return cfg;
  endfunction

  // Sixteen allocations with the given layer counts, repeated in turn
  function tb_slot_cfg sixteen(int pattern[$], int gran_prbs);
    tb_slot_cfg cfg = base_cfg();
    int width = env.nrb_max / NALLOC;
    for (int a = 0; a < NALLOC; a++) begin
      int count = (a == NALLOC - 1) ? env.nrb_max - a * width : width;
      cfg.set_alloc(a, pattern[a%pattern.size()], gran_prbs, a * width, count, stim.noise_for(snr_db
                    ), all_antennas());
    end
    return cfg;
  endfunction

  // One layer beside the largest layer count
  function tb_slot_cfg pair();
    tb_slot_cfg cfg = base_cfg();
    int half = env.nrb_max / 2;
    cfg.set_alloc(0, 1, 2, 0, half, stim.noise_for(snr_db), all_antennas());
    cfg.set_alloc(1, env.nlayer, 2, half, env.nrb_max - half, stim.noise_for(snr_db),
                  all_antennas());
    return cfg;
  endfunction

  // One to three granules in one or more allocations at random places
  function tb_slot_cfg few(int granules);
    tb_slot_cfg cfg = base_cfg();
    int slots[$];
    int start = $urandom_range(env.nrb_max / 2);
    int used = 0;
    for (int i = 0; i < NALLOC; i++) slots.push_back(i);
    slots.shuffle();
    slots = slots[0:granules-1];
    slots.sort();
    while (granules > 0) begin
      int count = 1 + $urandom_range(granules - 1);
      int gran_prbs = 1 << $urandom_range(2);
      int layer_count = 1 + $urandom_range(env.nlayer - 1);
      int prbs = (count - 1) * gran_prbs + 1 + $urandom_range(gran_prbs - 1);
      if (start + prbs > env.nrb_max) begin
        gran_prbs = 1;
        prbs = count;
      end
      cfg.set_alloc(slots[used], layer_count, gran_prbs, start, prbs,
                    stim.noise_for(10.0 + $urandom_range(20)), random_mask(layer_count));
      start += prbs;
      used++;
      granules -= count;
    end
    return cfg;
  endfunction

  // Commit a table, stream its estimates from the next boundary and time its bank
  task measure(string what, tb_slot_cfg cfg);
    tb_granule list[$];
    logic [31:0] value;
    longint model_estimate;
    longint first;
    longint last;
    longint ready;
    longint limit;
    real ratio;
    int tag;
    int epoch;

    cfg.budget = 65535;
    $display("[%0d] configuration %s", env.state.cycle(), what);
    show_cfg(cfg);
    env.write_cfg(cfg);
    env.commit(cfg);
    env.check_commit_status();
    env.state.check(env.commit_pending, $sformatf("%s was not accepted", what));
    model_estimate = dn_m_estimate();
    env.state.check(model_estimate > 0, $sformatf("model has no estimate for %s", what));

    // Queue the estimates so that they wait for their slot and then stream at full rate
    tag = (env.sb.current().slot_num + 1) % 256;
    epoch = (env.epoch + 1) % 16;
    stim.make_granules(cfg, tag, epoch, list);
    foreach (list[i]) env.est.send(list[i]);
    env.wait_boundary();
    env.state.check(env.sb.current().slot_num == tag && env.epoch == epoch, $sformatf(
                    "%s did not apply at the boundary of slot %0d", what, tag));
    at_boundary(cfg, list, tag, epoch);

    // Time from the first accepted beat to the first cycle the bank reads ready
    while (!(env.est_vif.tvalid && env.est_vif.tready)) @(posedge env.ctl.clk);
    first = env.state.cycle();
    last  = first;
    limit = first + 4 * model_estimate + 20000;
    do begin
      @(posedge env.ctl.clk);
      if (env.est_vif.tvalid && env.est_vif.tready) last = env.state.cycle();
      ready = tb_bank_log::ready_cycle(tag, first);
    end while (ready < 0 && env.state.cycle() < limit);
    env.state.check(ready >= 0, $sformatf("%s: no bank of slot %0d became ready", what, tag));
    env.state.check(env.est.busy == 0, $sformatf(
                    "%s: bank ready before every estimate was sent", what));

    ratio = $itor(model_estimate) / $itor(ready - first);
    $display(
        "[%0d] %s: %0d granules, first beat %0d, bank ready %0d, measured %0d cycles, estimate %0d (%0.3f), ready %0d after the last beat",
        env.state.cycle(), what, list.size(), first, ready, ready - first, model_estimate, ratio,
        ready - last);

    // Read the register after the measurement, so that a wrong value still leaves this table's
    // figures in the log
    env.axil.read_check(REG_ESTIMATE, value);
    env.state.check(longint'(value[19:0]) == model_estimate, $sformatf(
                    "%s: ESTIMATE %0d, specification %0d", what, value[19:0], model_estimate));
    names.push_back(what);
    measured.push_back(ready - first);
    estimate.push_back(model_estimate);
    first_beat.push_back(first);
  endtask

  // Send samples of the measured slot, none by default
  virtual task at_boundary(tb_slot_cfg cfg, tb_granule list[$], int tag, int epoch);
  endtask

  // Read ESTIMATE so that the read is accepted in a given cycle
  task read_estimate_at(longint target, output logic [31:0] value);
    longint start;
    int latency;
    env.state.wait_cycles(4);
    start = env.state.cycle();
    env.axil.read_check(REG_ID, value);
    latency = int'(env.axil.last_read_cycle - start);
    env.state.check(env.state.cycle() + 4 < target - latency, "no time left to place the read");
    env.state.wait_until(target - latency);
    env.axil.read_check(REG_ESTIMATE, value);
    env.state.check(env.axil.last_read_cycle == target, $sformatf(
                    "ESTIMATE read landed in cycle %0d, not %0d", env.axil.last_read_cycle, target));
  endtask

  // Commit a table and read ESTIMATE in cycle t + V - 1 or t + V, and after the validation
  task register_case(string what, tb_slot_cfg cfg, int code, int offset, longint previous,
                     longint updated);
    logic [31:0] value;
    longint t;
    longint want = (offset < 0) ? previous : updated;
    $display("[%0d] ESTIMATE case: %s, code %0d, read in t + V %0s, %0d before and %0d after",
             env.state.cycle(), what, code, (offset < 0) ? "- 1" : "", previous, updated);
    env.write_cfg(cfg);
    env.commit(cfg);
    t = env.axil.last_write_cycle;
    env.state.check(env.commit_code == code, $sformatf(
                    "%s: model decides code %0d, expected %0d", what, env.commit_code, code));
    read_estimate_at(t + VAL_CYCLES + offset, value);
    env.state.check(value[19:0] == 20'(want), $sformatf(
                    "%s: ESTIMATE %0d in cycle t + V %0s, expected %0d",
                    what,
                    value[19:0],
                    (offset < 0) ? "- 1" : "",
                    want
                    ));
    env.state.wait_cycles(20);
    env.axil.read_check(REG_ESTIMATE, value);
    env.state.check(value[19:0] == 20'(updated), $sformatf(
                    "%s: ESTIMATE %0d after the validation, expected %0d", what, value[19:0], updated));
  endtask

  // Rejections at the budget check and ahead of it, then a clean commit
  task check_register();
    tb_slot_cfg heavy = whole(env.nlayer, 2);
    tb_slot_cfg light = whole(1, 2);
    tb_slot_cfg range = whole(1, 2);
    tb_slot_cfg clean = whole(1, 2);
    longint heavy_estimate = dn_m_estimate_whole(env.nlayer, 1, env.nrb_max);
    longint light_estimate = dn_m_estimate_whole(1, 1, env.nrb_max);
    longint clean_estimate;
    int width = env.nrb_max / 2;

    heavy.budget = 1;
    light.budget = 1;
    range.set_alloc(1, 1, 1, env.nrb_max - 1, 2, stim.noise_for(snr_db), all_antennas());
    range.prb_count[0] = env.nrb_max - 1;
    clean.budget = 65535;
    clean.set_alloc(0, 1, 2, 0, width, stim.noise_for(snr_db), all_antennas());
    clean_estimate = dn_m_estimate_whole(1, 1, width);
    env.state.check(heavy_estimate != light_estimate && clean_estimate != heavy_estimate,
                    "the tables do not differ in their estimates");
    register_case("over budget", heavy, VAL_OVER_BUDGET, -1, 0, heavy_estimate);
    register_case("smaller over budget", light, VAL_OVER_BUDGET, 0, heavy_estimate,
                  light_estimate);
    register_case("larger over budget", heavy, VAL_OVER_BUDGET, -1, light_estimate,
                  heavy_estimate);
    register_case("PRB range", range, VAL_PRB_RANGE, -1, heavy_estimate, heavy_estimate);
    register_case("PRB range again", range, VAL_PRB_RANGE, 0, heavy_estimate, heavy_estimate);
    register_case("clean", clean, VAL_OK, 0, heavy_estimate, clean_estimate);
    env.check_counters();
  endtask

  // Lowest and highest ratio, and how many tables are within the bound
  function void show_spread();
    real low = 1.0e9;
    real high = 0.0;
    int passing = 0;
    foreach (names[i]) begin
      real ratio = $itor(estimate[i]) / $itor(measured[i]);
      if (ratio < low) low = ratio;
      if (ratio > high) high = ratio;
      if (estimate[i] >= measured[i] && 100 * estimate[i] <= 105 * measured[i]) passing++;
    end
    $display("estimate ratio %0.3f to %0.3f, %0d of %0d tables within measured to 1.05 x measured",
             low, high, passing, names.size());
  endfunction

  virtual task run();
    int mixed[$] = '{1, 2, 3, 4, 5, 6, 7, 8};
    int alternate[$] = '{8, 1};
    int two[$] = '{2};
    int low[$] = '{1, 2};

    for (int i = 0; i < mixed.size(); i++) if (mixed[i] > env.nlayer) mixed[i] = env.nlayer;
    for (int i = 0; i < alternate.size(); i++) begin
      if (alternate[i] > env.nlayer) alternate[i] = env.nlayer;
    end
    if (mode == "register") begin
      check_register();
      report();
      return;
    end
    setup();
    env.strobe.start(first_slot, 20);
    env.wait_boundary();

    // Random tables, every third one of one to three granules
    if (mode == "sweep") begin
      for (int i = 0; i < tables; i++) begin
        tb_slot_cfg cfg = (i % 3 == 0) ? few(1 + (i / 3) % 3) : random_cfg(env.nrb_max);
        measure($sformatf("random table %0d (%0d granules)", i, cfg.list_total()), cfg);
      end
    end else if (full_size) begin
      // One and two layers first, because they also run where more layers do not
      measure("1 allocation, 1 layer, 2-PRB", whole(1, 2));
      measure("1 allocation, 2 layers, 1-PRB", whole(2, 1));
      measure("16 allocations, 2 layers, 2-PRB", sixteen(two, 2));
      measure("16 allocations, 1 and 2 layers, 4-PRB", sixteen(low, 4));
      measure("1 allocation, 8 layers, 1-PRB", whole(8, 1));
      measure("1 allocation, 8 layers, 2-PRB", whole(8, 2));
      measure("1 allocation, 8 layers, 4-PRB", whole(8, 4));
      measure("16 allocations, 1 to 8 layers, 2-PRB", sixteen(mixed, 2));
      measure("16 allocations, 8 and 1 layers, 1-PRB", sixteen(alternate, 1));
      measure("1 and 8 layers, 2-PRB", pair());
    end else begin
      measure("1 allocation, 2 layers, 2-PRB", whole(2, 2));
      measure("16 allocations, 1 and 2 layers, 1-PRB", sixteen(low, 1));
      measure("1 allocation, 4 layers, 1-PRB", whole(env.nlayer, 1));
      measure("16 allocations, 1 to 4 layers, 1-PRB", sixteen(mixed, 1));
    end

    // Every estimate is an upper bound within 5%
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
    report();
  endtask
endclass
