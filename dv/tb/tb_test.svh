// Test base with the common traffic sequence

class tb_test;
  localparam int SHORT_SYMBOL = 3000;

  tb_env env;
  tb_stimulus stim;
  string name;
  bit full_size;
  int seed;
  int sym_cycles;
  int syms_per_slot;
  int data_syms;
  int slots;
  int first_slot;
  int layers;
  real snr_db;
  int intake_lead;
  bit stretched;
  int irc_group;

  function new(tb_env env, string name);
    this.env = env;
    this.name = name;
    stim = new(env.nant, env.nlayer);
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    full_size = (env.nrb_max * SC_PER_PRB * smp_beats(env.nant) > 4000);

    // A full carrier needs the real symbol, a small one runs on short symbols while the build
    // keeps up with them. A lead given for short symbols is stretched with them.
    if (!$value$plusargs("sym_cycles=%d", sym_cycles)) begin
      sym_cycles = (full_size || symbol_need() > SHORT_SYMBOL) ? int'(BUDGET_RESET) : SHORT_SYMBOL;
      stretched = sym_cycles > SHORT_SYMBOL && !full_size;
      if (stretched) begin
        env.ctl.watchdog = env.ctl.watchdog / SHORT_SYMBOL * sym_cycles;
        $display("symbols of %0d cycles, because the build needs %0d cycles for a carrier, watchdog %0d",
                 sym_cycles, symbol_need(), env.ctl.watchdog);
      end
    end
    if (!$value$plusargs("syms=%d", syms_per_slot)) syms_per_slot = 4;
    if (!$value$plusargs("data_syms=%d", data_syms)) data_syms = full_size ? 1 : 2;
    if (!$value$plusargs("slots=%d", slots)) slots = full_size ? 1 : 3;
    if (!$value$plusargs("first_slot=%d", first_slot)) first_slot = 3;
    if (!$value$plusargs("layers=%d", layers)) layers = 1;
    if (!$value$plusargs("snr=%f", snr_db)) snr_db = 30.0;
    if (!$value$plusargs("irc_group=%d", irc_group)) irc_group = 0;
    if (!$value$plusargs("bp=%d", env.out_mon.ready_pct)) env.out_mon.ready_pct = 100;
    else env.out_mon.ready_pct = 100 - env.out_mon.ready_pct;
    if (!$value$plusargs("smp_gap=%d", env.smp.gap_pct)) env.smp.gap_pct = 0;
    if (!$value$plusargs("est_gap=%d", env.est.gap_pct)) env.est.gap_pct = 0;
    if (!$value$plusargs("lead=%d", intake_lead)) begin
      intake_lead = default_lead();
    end else if (stretched) begin
      intake_lead = int'(longint'(intake_lead) * sym_cycles / SHORT_SYMBOL);
    end
    void'($urandom(seed));
    env.strobe.sym_cycles = sym_cycles;
    env.strobe.syms_per_slot = syms_per_slot;
  endfunction

  virtual task run();
  endtask

  // Cycles from a boundary until the last RE of a whole-carrier symbol can leave: the weight path
  // of NLAYER layers at 2-PRB granularity, then every RE through the equalizer
  function longint weight_need();
    return dn_m_estimate_whole(env.nlayer, 1, env.nrb_max);
  endfunction

  function longint symbol_need();
    return weight_need() + longint'(env.nrb_max * SC_PER_PRB) * (env.nant / env.eq_ant_per_cycle);
  endfunction

  // Intake lead for the symbol. On stretched symbols it covers the weight path, because a slot
  // whose intake closes by the lead can have most of its weight path still ahead of it.
  function int default_lead();
    int lead = (sym_cycles >= 4 * int'(LEAD_RESET)) ? int'(LEAD_RESET) : sym_cycles / 4;
    if (stretched && weight_need() > lead) begin
      lead = (weight_need() < sym_cycles / 2) ? int'(weight_need()) : sym_cycles / 2;
    end
    return lead;
  endfunction

  function int unsigned all_antennas();
    return (env.nant >= 32) ? 32'hFFFF_FFFF : (32'd1 << env.nant) - 1;
  endfunction

  // Set the intake lead when short symbols need a shorter one
  task setup();
    env.sb.intake_lead = intake_lead;
    if (intake_lead != int'(LEAD_RESET)) begin
      env.axil.write_check(REG_INTAKE_LEAD, intake_lead);
      $display("[%0d] intake lead %0d cycles", env.state.cycle(), intake_lead);
    end
  endtask

  // A configuration with the budget of the test symbol
  function tb_slot_cfg base_cfg();
    tb_slot_cfg cfg = new(env.nrb_max);
    cfg.budget = sym_cycles;
    return cfg;
  endfunction

  task wait_symbol(int sym);
    while (!(env.ctl.sym_strobe && env.ctl.sym_index == 4'(sym))) @(posedge env.ctl.clk);
    @(posedge env.ctl.clk);
  endtask

  // Send one slot of estimates and data symbols, from the slot boundary on
  task run_slot(tb_slot_cfg cfg, int first_data_sym, int nsyms, bit skip_est = 1'b0);
    tb_granule list[$];
    int tag = env.sb.current().slot_num;
    int epoch = env.epoch;
    stim.make_granules(cfg, tag, epoch, list);
    if (!skip_est) foreach (list[i]) env.est.send(list[i]);
    for (int s = first_data_sym; s < first_data_sym + nsyms; s++) begin
      tb_symbol symbol = stim.make_symbol(cfg, list, tag, s, epoch);
      if (s > 0) wait_symbol(s);
      env.smp.send(symbol);
      $display("[%0d] slot %0d symbol %0d: %0d REs queued", env.state.cycle(), tag, s,
               symbol.re.size());
    end
  endtask

  // Start the strobe and run slots with the same configuration
  task run_slots(tb_slot_cfg cfg, int nslots, int nsyms);
    env.strobe.start(first_slot, 20);
    for (int n = 0; n < nslots; n++) begin
      env.wait_boundary();
      $display("[%0d] slot %0d begins (index %0d, epoch %0d, %0d granules)", env.state.cycle(),
               env.sb.current().slot_num, env.slot_index, env.epoch, env.sb.current().nlist);
      run_slot(cfg, 0, nsyms);
    end
  endtask

  // Put one beat of a granule on the bus for the next edge
  function void offer(tb_granule granule, int beat);
    env.est_vif.tvalid <= 1'b1;
    env.est_vif.tdata  <= env.est.beat_data(granule, beat);
    env.est_vif.tlast  <= (beat == est_beats(env.nant, env.nlayer) - 1);
    env.est_vif.tuser  <= 160'(granule.user());
  endfunction

  // Drive a granule from a given beat at one beat a cycle and return the cycle of its last beat
  task drive(tb_granule granule, int from, longint limit, output longint last);
    int beats = est_beats(env.nant, env.nlayer);
    for (int b = from; b < beats; b++) begin
      offer(granule, b);
      do begin
        @(posedge env.ctl.clk);
        env.state.check(env.state.cycle() <= limit, $sformatf(
                        "beat %0d of the slot %0d granule not taken by cycle %0d", b,
                        granule.slot_tag, limit));
      end while (!env.est_vif.tready);
    end
    last = env.state.cycle();
  endtask

  function void report();
    $display("[%0d] %s: %0d REs in, %0d REs out, %0d granules, %0d checks", env.state.cycle(),
             name, env.sb.res_accepted, env.sb.outputs, env.est_mon.granules, env.state.checks);
    $display("[%0d] model: %0d beats matched exactly, %0d decided only by identity",
             env.state.cycle(), env.model.exact, env.model.ambiguous);
  endfunction
endclass
