// Sustained sample rate over continuous slots

class tb_test_rate extends tb_test;
  function new(tb_env env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    tb_slot_cfg cfg = base_cfg();
    int beats = smp_beats(env.nant);
    cfg.set_alloc(0, layers, 2, 0, env.nrb_max, stim.noise_for(snr_db), all_antennas());
    setup();
    tb_bank_log::clear();
    env.configure(cfg);
    env.strobe.start(first_slot, 20);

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

    $display("peak occupancy %0d REs (%0d sample beats) of %0d REs", env.sb.peak_occupancy,
             env.sb.peak_occupancy * beats, env.nrb_max * SC_PER_PRB);
    $display("s_axis_smp_tready low in %0d cycles while traffic ran", env.smp_ready_low_cycles);

    // Under output backpressure the buffer may fill, so the scoreboard judges each stall cycle
    // against the REs in the block instead
    if (env.out_mon.ready_pct < 100) begin
      $display("output ready %0d percent of cycles, %0d stall cycles judged against a full buffer",
               env.out_mon.ready_pct, env.sb.stalls_judged);
    end else begin
      env.state.check(!env.smp_ready_dropped, $sformatf(
                      "s_axis_smp_tready dropped in %0d cycles", env.smp_ready_low_cycles));
    end
    check_deadline();
    report();
  endtask

  // Weights of every slot must be READY within one symbol of its last estimate beat
  function void check_deadline();
    longint limit = (sym_cycles < int'(BUDGET_RESET)) ? sym_cycles : int'(BUDGET_RESET);
    longint worst = -1;
    int timed = 0;
    foreach (env.sb.recs[i]) begin
      tb_slot_rec rec = env.sb.recs[i];
      longint ready;
      if (rec.last_beat < 0) continue;
      timed++;
      ready = tb_bank_log::ready_cycle(rec.slot_num, rec.last_beat);
      env.state.check(ready >= 0, $sformatf(
                      "slot %0d: no weight bank READY after the last estimate beat", rec.slot_num));
      $display("slot %0d: last estimate beat at %0d, bank READY at %0d, %0d cycles of %0d",
               rec.slot_num, rec.last_beat, ready, ready - rec.last_beat, limit);
      env.state.check(ready - rec.last_beat <= limit, $sformatf(
                      "slot %0d: weights READY %0d cycles after the last estimate beat, limit %0d",
                      rec.slot_num,
                      ready - rec.last_beat,
                      limit
                      ));
      if (ready - rec.last_beat > worst) worst = ready - rec.last_beat;
    end
    env.state.check(timed == slots, $sformatf(
                    "%0d slots received estimates, %0d were sent them", timed, slots));
    $display("weight deadline: at most %0d cycles after the last estimate beat, limit %0d, symbols of %0d cycles",
             worst, limit, sym_cycles);
  endfunction
endclass
