// Test base with background traffic and placed commits

class tb_test_traffic extends tb_test;
  int max_layers;
  longint res_sent;
  bit traffic_on;
  int senders;
  int symbol_delay;
  int irc_pct;

  function new(tb_env env, string name);
    super.new(env, name);
    if (!$value$plusargs("max_layers=%d", max_layers)) max_layers = env.nlayer;
    if (max_layers > env.nlayer) max_layers = env.nlayer;
    if (layers > env.nlayer) layers = env.nlayer;
    if (!$value$plusargs("symbol_delay=%d", symbol_delay)) symbol_delay = 24;
    if (!$value$plusargs("irc_pct=%d", irc_pct)) irc_pct = 0;
  endfunction

  // Send one slot its estimates, then its data symbols from a few cycles after the boundary
  task send_slot(tb_slot_cfg cfg, int nsyms, int delay);
    tb_granule list[$];
    int tag = env.sb.current().slot_num;
    int epoch = env.epoch;
    stim.make_granules(cfg, tag, epoch, list);
    foreach (list[i]) env.est.send(list[i]);
    for (int sym = 0; sym < nsyms; sym++) begin
      tb_symbol symbol = stim.make_symbol(cfg, list, tag, sym, epoch);
      if (sym > 0) wait_symbol(sym);
      else env.state.wait_cycles(delay);
      env.smp.send(symbol);
      res_sent += symbol.re.size();
      $display("[%0d] slot %0d symbol %0d: %0d REs queued", env.state.cycle(), tag, sym,
               symbol.re.size());
    end
  endtask

  // Send every slot its traffic under the table in force
  task traffic(int nslots, int nsyms);
    traffic_on = 1'b1;
    for (int n = 0; n < nslots; n++) begin
      tb_slot_cfg cfg;
      env.wait_boundary();
      cfg = env.active_cfg;
      $display("[%0d] slot %0d begins (index %0d, epoch %0d, %0d granules)", env.state.cycle(),
               env.sb.current().slot_num, env.slot_index, env.epoch, env.sb.current().nlist);
      senders++;
      fork
        begin
          send_slot(cfg, nsyms, symbol_delay);
          senders--;
        end
      join_none
    end
    traffic_on = 1'b0;
    while (senders > 0) @(posedge env.ctl.clk);
  endtask

  // Write a table and place its commit write in a given cycle
  task commit_in_cycle(tb_slot_cfg cfg, longint target);
    longint start;
    longint latency;
    env.write_cfg(cfg);

    // Measure how many cycles the slave takes to accept a write issued now
    start = env.state.cycle();
    env.axil.write_check(REG_SH_OUT_SHIFT, cfg.out_shift, AXI_OKAY, 0);
    latency = env.axil.last_write_cycle - start;
    env.state.check(env.state.cycle() < target - latency, $sformatf(
                    "no time left to place the commit in cycle %0d", target));
    env.state.wait_until(target - latency);
    env.commit(cfg, 0);
    env.state.check(env.axil.last_write_cycle == target, $sformatf(
                    "commit landed in cycle %0d, not %0d", env.axil.last_write_cycle, target));
  endtask

  // Random antenna mask with at least the given number of antennas
  function int unsigned random_mask(int layers);
    int unsigned mask;
    do begin
      mask = $urandom() & all_antennas();
      if ($urandom_range(3) == 0) mask = all_antennas();
    end while ($countones(
        mask
    ) < layers);
    return mask;
  endfunction

  // Random legal table of 1 to 16 allocations in disjoint PRB ranges
  function tb_slot_cfg random_cfg(int nrb);
    tb_slot_cfg cfg = base_cfg();
    int count = 1 + $urandom_range((nrb < NALLOC ? nrb : NALLOC) - 1);
    int slots[$];
    int cut[$];
    int start;

    cfg.nrb = nrb;
    cfg.det_floor = 1 + $urandom_range(63);
    cfg.out_shift = 10 + $urandom_range(4);

    // Cut the carrier into count ranges, then leave a random part of each uncovered
    cut.push_back(0);
    while (cut.size() < count) begin
      int c = 1 + $urandom_range(nrb - 2);
      bit seen = 1'b0;
      foreach (cut[i]) if (cut[i] == c) seen = 1'b1;
      if (!seen) cut.push_back(c);
    end
    cut.sort();
    cut.push_back(nrb);

    // Spread the ranges over random descriptor indices
    for (int i = 0; i < NALLOC; i++) slots.push_back(i);
    slots.shuffle();
    for (int r = 0; r < count; r++) begin
      int a = slots[r];
      int width = cut[r+1] - cut[r];
      int skip = (width > 1 && $urandom_range(3) == 0) ? $urandom_range(width - 1) : 0;
      int layers = 1 + $urandom_range(max_layers - 1);
      int gran_prbs = 1 << $urandom_range(2);
      start = cut[r] + skip;
      cfg.set_alloc(a, layers, gran_prbs, start,
                    width - skip - ((width - skip > 1) ? $urandom_range(1) : 0), stim.noise_for(
                    10.0 + $urandom_range(20)), random_mask(layers));
      if (irc_pct > 0 && $urandom_range(99) < irc_pct) cfg.set_irc(a, 4 << $urandom_range(3));
    end

    // A disabled descriptor may hold anything
    if (count < NALLOC && $urandom_range(1) == 0) begin
      int a = slots[count];
      cfg.layers[a] = 15;
      cfg.gran[a] = 4;
      cfg.prb_start[a] = 0;
      cfg.prb_count[a] = 511;
    end
    return cfg;
  endfunction

  // Allocation of the last granule of the first block, where a budget of 1 is exceeded
  function int first_block_alloc(tb_slot_cfg cfg);
    int p = 0;
    int n = 0;
    int last = 0;
    for (int a = 0; a < NALLOC; a++) begin
      int next_p = (cfg.layers[a] <= 2) ? 2 : (cfg.layers[a] <= 4) ? 4 : 8;
      for (int g = 0; g < cfg.gran_count(a); g++) begin
        if (n > 0 && (next_p != p || n == GRAN_BLOCK)) return last;
        p = next_p;
        n++;
        last = a;
      end
    end
    return last;
  endfunction

  function void show_cfg(tb_slot_cfg cfg);
    $display("table: %0d PRBs, budget %0d", cfg.nrb, cfg.budget);
    for (int a = 0; a < NALLOC; a++) begin
      if (cfg.enable[a]) begin
        $display("  allocation %0d: %0d layers, PRB %0d + %0d, granularity %0d, mask 0x%08h%s", a,
                 cfg.layers[a], cfg.prb_start[a], cfg.prb_count[a], cfg.gran[a], cfg.ant_mask[a],
                 cfg.irc[a] ? $sformatf(", IRC with %0d-PRB groups", cfg.cov_prbs[a]) : "");
      end
    end
  endfunction

  // Check that every RE sent left the block or was counted as uncovered
  function void check_accounting();
    env.state.check(res_sent > 0 && env.sb.res_accepted == res_sent, $sformatf(
                    "%0d REs accepted, %0d sent", env.sb.res_accepted, res_sent));
    env.state.check(env.sb.outputs + env.sb.ctr[CTR_RE_UNCOVERED] == env.sb.res_accepted, $sformatf(
                    "%0d REs out and %0d uncovered, %0d accepted",
                    env.sb.outputs,
                    env.sb.ctr[CTR_RE_UNCOVERED],
                    env.sb.res_accepted
                    ));
    $display("[%0d] %0d REs sent, %0d out, %0d uncovered", env.state.cycle(), res_sent,
             env.sb.outputs, env.sb.ctr[CTR_RE_UNCOVERED]);
  endfunction
endclass
