// Whole-carrier and granularity traffic

class tb_test_carrier extends tb_test;
  string mode;

  function new(tb_env env, string name);
    super.new(env, name);
    if (!$value$plusargs("mode=%s", mode)) mode = "carrier";
  endfunction

  // Allocations that leave a partial last granule at every granularity
  function tb_slot_cfg gran_cfg();
    tb_slot_cfg cfg = base_cfg();
    int unsigned noise = stim.noise_for(snr_db);
    int n = env.nrb_max;

    // Mix in a second layer count at 4 PRBs only for the P = 2 tests
    int layers_4prb = (layers > 2) ? layers : (layers == 1) ? 2 : 1;

    cfg.set_alloc(0, layers, 1, 0, n / 5, noise, all_antennas());
    cfg.set_alloc(2, layers, 2, n / 5 + 1, n / 4 | 1, noise, all_antennas());
    cfg.set_alloc(5, layers_4prb, 4, n / 5 + 1 + (n / 4 | 1), n - (n / 5 + 1 + (n / 4 | 1)) - 2,
                  noise, all_antennas());
    return cfg;
  endfunction

  // The widest allocation of the build beside a 1-layer one
  function tb_slot_cfg mix_cfg();
    tb_slot_cfg cfg = base_cfg();
    int unsigned noise = stim.noise_for(snr_db);
    int n = env.nrb_max;
    cfg.set_alloc(0, env.nlayer, 2, 0, n / 2, noise, all_antennas());
    cfg.set_alloc(1, 1, 1, n / 2, n - n / 2, noise, all_antennas());
    return cfg;
  endfunction

  virtual task run();
    tb_slot_cfg cfg;
    if (mode == "gran") begin
      cfg = gran_cfg();
    end else if (mode == "mix") begin
      cfg = mix_cfg();
    end else begin
      cfg = base_cfg();
      cfg.set_alloc(0, layers, 2, 0, env.nrb_max, stim.noise_for(snr_db), all_antennas());
    end
    for (int a = 0; a < NALLOC; a++) begin
      if (cfg.enable[a]) begin
        $display("allocation %0d: %0d layers, PRB %0d + %0d, granularity %0d, %0d granules", a,
                 cfg.layers[a], cfg.prb_start[a], cfg.prb_count[a], cfg.gran[a], cfg.gran_count(a));
      end
    end
    setup();
    env.configure(cfg);
    run_slots(cfg, slots, data_syms);
    env.drain();
    env.check_counters();
    check_totals(cfg);
    report();
  endtask

  // Every covered RE sent leaves equalized and every granule sent is accepted
  function void check_totals(tb_slot_cfg cfg);
    longint covered = 0;
    longint res;
    longint granules = longint'(slots) * cfg.list_total();
    for (int a = 0; a < NALLOC; a++) if (cfg.enable[a]) covered += cfg.prb_count[a] * SC_PER_PRB;
    res = longint'(slots) * data_syms * covered;
    env.state.check(res > 0 && env.sb.outputs == res && env.sb.ctr[CTR_RE_EQUALIZED] == res,
                    $sformatf("%0d REs out, %0d equalized, expected %0d", env.sb.outputs,
                              env.sb.ctr[CTR_RE_EQUALIZED], res));
    env.state.check(env.sb.ctr[CTR_GRAN_ACCEPTED] == granules, $sformatf(
                    "%0d granules accepted, expected %0d", env.sb.ctr[CTR_GRAN_ACCEPTED], granules));
    $display("[%0d] %0d REs equalized and %0d granules accepted, as sent", env.state.cycle(), res,
             granules);
  endfunction
endclass
