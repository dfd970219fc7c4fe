// Accuracy against the double-precision path

class tb_test_accuracy extends tb_test;
  string case_dir;
  string group;
  string names[$];
  tb_channel_set sets[$];
  int cond_steps[4] = '{0, 10, 20, 30};
  real err_db[$];
  real sinr_err_db[$];
  int sinr_count[$];
  int re_count[$];
  int sinr_expected[$];

  function new(tb_env env, string name);
    super.new(env, name);
    if (!$value$plusargs("cases=%s", case_dir)) case_dir = "dv/tests/cases";
    if (!$value$plusargs("group=%s", group)) group = "p2";
  endfunction

  function void pick_sets();
    string a = $sformatf("a%0d", env.nant);
    if (group == "p48") begin
      pick_wide_sets();
      return;
    end
    names = '{
        {"rayleigh_", a, "_l1_s30"},
        {"rayleigh_", a, "_l2_s30"},
        {"rayleigh_", a, "_l2_s30_masked"},
        {"correlated_", a, "_l2_c0_s30"},
        {"correlated_", a, "_l2_c10_s30"},
        {"correlated_", a, "_l2_c20_s30"},
        {"correlated_", a, "_l2_c30_s30"}
    };
    if (env.nant == 32) begin
      names.push_back({"rayleigh_", a, "_l2_s10"});
      names.push_back({"rayleigh_", a, "_l2_s20"});
    end
  endfunction

  // The 4- and 8-layer sets that the build can carry
  function void pick_wide_sets();
    string a = $sformatf("a%0d", env.nant);
    int counts[$] = '{4, 8};
    foreach (counts[i]) begin
      string l = $sformatf("_l%0d", counts[i]);
      if (counts[i] > env.nlayer) continue;
      names.push_back({"rayleigh_", a, l, "_s30"});
      foreach (cond_steps[c]) begin
        names.push_back({"correlated_", a, l, $sformatf("_c%0d_s30", cond_steps[c])});
      end
    end
    names.push_back({"rayleigh_", a, "_l4_s30_masked"});
  endfunction

  // Run the sets from first up to the carrier size in one slot, and return the next one
  task run_group(int first, output int next);
    tb_slot_cfg cfg = base_cfg();
    tb_granule list[$];
    tb_symbol symbol;
    int prb = 0;
    int tag;
    int a = 0;

    next = first;
    while (next < sets.size() && a < NALLOC && prb + sets[next].granules <= env.nrb_max) begin
      cfg.set_alloc(a, sets[next].layers, 1, prb, sets[next].granules, sets[next].noise_var,
                    sets[next].ant_mask);
      prb += sets[next].granules + 1;
      next++;
      a++;
    end
    env.state.check(next > first, "a channel set does not fit the carrier");
    foreach (env.sb.err_power[i]) begin
      env.sb.err_power[i] = 0.0;
      env.sb.ref_power[i] = 0.0;
      env.sb.sinr_err_max_db[i] = 0.0;
      env.sb.sinr_compared[i] = 0;
      env.sb.res_compared[i] = 0;
    end

    env.configure(cfg);
    if (!env.strobe.running) env.strobe.start(first_slot, 20);
    env.wait_boundary();
    tag = env.sb.current().slot_num;
    $display("[%0d] slot %0d: sets %0d to %0d", env.state.cycle(), tag, first, next - 1);

    // Send the estimates of the sets
    for (int s = first; s < next; s++) begin
      for (int g = 0; g < sets[s].granules; g++) begin
        tb_granule granule = new(tag, env.epoch, s - first, g);
        foreach (sets[s].h[g][e]) granule.h[e] = sets[s].h[g][e];
        list.push_back(granule);
        env.est.send(granule);
      end
    end

    // Use the stored REs first in every PRB and generated ones after them
    symbol = stim.make_symbol(cfg, list, tag, 0, env.epoch);
    for (int s = first; s < next; s++) begin
      int per = sets[s].res_per_granule;
      for (int g = 0; g < sets[s].granules; g++) begin
        for (int r = 0; r < per && r < SC_PER_PRB; r++) begin
          int sc = (cfg.prb_start[s-first] + g) * SC_PER_PRB + r;
          foreach (sets[s].y[g*per+r][k]) symbol.re[sc].y[k] = sets[s].y[g*per+r][k];
        end
      end
    end
    env.smp.send(symbol);
    env.drain();

    // Keep the figures of each set
    for (int s = first; s < next; s++) begin
      int i = s - first;
      err_db.push_back(10.0 * $log10(env.sb.err_power[i] / env.sb.ref_power[i]));
      sinr_err_db.push_back(env.sb.sinr_err_max_db[i]);
      sinr_count.push_back(env.sb.sinr_compared[i]);
      re_count.push_back(env.sb.res_compared[i]);
    end
  endtask

  // Count the layer SINR values of a set that the double-precision detector puts at or below
  // 30 dB, the range of the SINR target, over every granule
  function int sinr_in_target(tb_channel_set set);
    int count = 0;
    foreach (set.h[g]) begin
      int h[512];
      real w[512];
      real beta[8];
      real sinr[8];
      foreach (h[e]) h[e] = set.h[g][e];
      void'(dn_d_granule(env.nant, env.nlayer, set.layers, set.ant_mask, set.noise_var, h, w, beta,
                         sinr));
      for (int l = 0; l < set.layers; l++) if (tb_scoreboard::sinr_has_target(sinr[l])) count++;
    end
    return count;
  endfunction

  virtual task run();
    int next = 0;

    // Load every set
    pick_sets();
    foreach (names[i]) begin
      tb_channel_set set = new({case_dir, "/", names[i], ".txt"});
      env.state.check(set.load(env.nlayer), {"cannot read channel set ", set.path});
      env.state.check(set.nant == env.nant, {"channel set for another antenna count: ", names[i]});
      sets.push_back(set);
      sinr_expected.push_back(SC_PER_PRB * sinr_in_target(set));
    end

    // Check the SINR decoder on known codes
    env.state.check(tb_scoreboard::sinr_value(16'ha0e1) == 2273.0 / 128.0,
                    "SINR code a0e1 decoded wrong");
    env.state.check(tb_scoreboard::sinr_value(16'h0800) == 2048.0 / 67108864.0,
                    "SINR code 0800 decoded wrong");
    env.sb.accuracy_on = 1'b1;
    setup();
    while (next < sets.size()) run_group(next, next);
    env.check_counters();

    // Report and judge the figures
    $display("%-28s %6s %8s %7s %9s %14s %5s  %s", "set", "layers", "cond dB", "SNR dB",
             "error dB", "SINR error dB", "REs", "SINR values");
    foreach (names[i]) begin
      $display("%-28s %6d %8d %7d %9.1f %14.3f %5d  %0d of %0d", names[i], sets[i].layers,
               sets[i].cond_db, sets[i].snr_db, err_db[i], sinr_err_db[i], re_count[i],
               sinr_count[i], sinr_expected[i]);
    end

    // Every RE of a set is equalized and compared. The SINR target holds only up to 30 dB, so a
    // set compares exactly the layer SINR values that the double-precision detector puts there,
    // none when all of them lie above it.
    foreach (names[i]) begin
      env.state.check(re_count[i] == SC_PER_PRB * sets[i].granules, $sformatf(
                      "%s: %0d REs compared, expected %0d", names[i], re_count[i],
                      SC_PER_PRB * sets[i].granules));
      env.state.check(sinr_count[i] == sinr_expected[i], $sformatf(
                      "%s: %0d SINR values compared, expected %0d", names[i], sinr_count[i],
                      sinr_expected[i]));
      if (sinr_expected[i] == 0) begin
        $display("%s: every layer SINR above 30 dB, no SINR target against double precision",
                 names[i]);
      end
    end
    env.state.check(sinr_count.sum() > 0, "no SINR at or below 30 dB compared in any set");
    foreach (names[i]) begin
      if (sets[i].snr_db == 30) begin
        env.state.check(err_db[i] <= -40.0, $sformatf(
                        "%s: equalized error %.1f dB, target -40 dB", names[i], err_db[i]));
      end
      env.state.check(sinr_err_db[i] <= 0.3, $sformatf(
                      "%s: SINR error %.3f dB, target 0.3 dB", names[i], sinr_err_db[i]));
    end
    report();
  endtask
endclass
