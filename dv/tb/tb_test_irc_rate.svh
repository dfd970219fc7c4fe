// IRC rate and weight deadline over continuous slots

class tb_test_irc_rate extends tb_test_rate;
  longint first_beat[int];
  longint beats[int];

  function new(tb_env env, string name);
    super.new(env, name);
  endfunction

  // Log the first accepted estimate beat and the beat count of every slot tag
  task watch_estimates();
    forever begin
      @(posedge env.ctl.clk);
      if (env.est_vif.tvalid && env.est_vif.tready) begin
        int tag = int'(env.est_vif.tuser[7:0]);
        if (!first_beat.exists(tag)) begin
          first_beat[tag] = env.state.cycle();
          beats[tag] = 0;
        end
        beats[tag]++;
      end
    end
  endtask

  virtual task run();
    tb_slot_cfg cfg = base_cfg();
    int group = (irc_group > 0) ? irc_group : 8;
    longint symbol = int'(BUDGET_RESET);
    logic [31:0] value;
    cfg.set_alloc(0, layers, 2, 0, env.nrb_max, stim.noise_for(snr_db), all_antennas());
    cfg.set_irc(0, group);

    // Take BUDGET to its largest value so that the table is measured even where its cycle
    // estimate is above one symbol, which the test reports
    cfg.budget = 65535;
    $display("IRC rate: %0d PRBs, %0d layers, 2-PRB granules, COV%0d, %0d covariance groups",
             env.nrb_max, layers, group, cfg.cov_total());
    setup();
    tb_bank_log::clear();
    env.configure(cfg);
    $display("cycle estimate %0d against one symbol of %0d cycles", dn_m_estimate(), symbol);
    env.strobe.start(first_slot, 20);
    fork
      watch_estimates();
    join_none

    // Send every symbol of every slot at full rate
    for (int n = 0; n < slots; n++) begin
      env.wait_boundary();
      $display("[%0d] slot %0d begins", env.state.cycle(), env.sb.current().slot_num);
      if (n == 0) begin
        fork
          begin
            while (env.smp_mon.beats == 0) @(posedge env.ctl.clk);
            env.watch_smp_ready = 1'b1;
            $display("[%0d] watching s_axis_smp_tready", env.state.cycle());
          end
        join_none
      end
      run_slot(cfg, 0, syms_per_slot);
    end
    while (env.smp.busy > 0) @(posedge env.ctl.clk);
    env.watch_smp_ready = 1'b0;
    env.drain();
    env.check_counters();

    // Read the late RE counter and the sample input stalls
    env.axil.read_check(REG_CTR_BASE + 12'(4 * CTR_RE_LATE), value);
    $display("s_axis_smp_tready low in %0d cycles while traffic ran", env.smp_ready_low_cycles);
    $display("late REs (counter 2): %0d", value);
    env.state.check(!env.smp_ready_dropped, $sformatf(
                    "s_axis_smp_tready dropped in %0d cycles", env.smp_ready_low_cycles));
    env.state.check(value == 0, $sformatf("%0d REs left late", value));
    check_deadline();

    // Weights are READY within the beat count plus one symbol of the first estimate beat
    foreach (env.sb.recs[i]) begin
      tb_slot_rec rec = env.sb.recs[i];
      longint ready;
      if (rec.last_beat < 0 || !first_beat.exists(rec.slot_num)) continue;
      ready = tb_bank_log::ready_cycle(rec.slot_num, rec.last_beat);
      $display(
          "slot %0d: first estimate beat at %0d, %0d beats, bank READY %0d cycles after it, limit %0d",
          rec.slot_num, first_beat[rec.slot_num], beats[rec.slot_num],
          ready - first_beat[rec.slot_num], beats[rec.slot_num] + symbol);
      env.state.check(
          ready >= 0 && ready - first_beat[rec.slot_num] <= beats[rec.slot_num] + symbol, $sformatf(
          "slot %0d: weights READY %0d cycles after the first estimate beat, limit %0d",
          rec.slot_num,
          ready - first_beat[rec.slot_num],
          beats[rec.slot_num] + symbol
          ));
    end
    report();
  endtask
endclass
