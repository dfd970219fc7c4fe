// Unconsumed weight bank and a slot-number wrap

class tb_test_expiry extends tb_test;
  int idle_cycles;

  function new(tb_env env, string name);
    super.new(env, name);
    if (!$value$plusargs("idle_cycles=%d", idle_cycles)) idle_cycles = 200;
  endfunction

  virtual task run();
    tb_slot_cfg cfg = base_cfg();
    tb_granule list[$];
    logic [31:0] expired;
    longint release_cycle;
    int tag;
    int first_epoch;
    int est_beats_total;

    cfg.set_alloc(0, layers, 2, 0, env.nrb_max, stim.noise_for(snr_db), all_antennas());
    est_beats_total = cfg.list_total() * est_beats(env.nant, env.nlayer);

    // Close the intake at the late release, so estimates just before it fill a bank too late
    intake_lead = 0;
    env.sb.intake_lead = 0;
    env.axil.write_check(REG_INTAKE_LEAD, 32'd0);
    env.configure(cfg);
    env.sb.plan_late[0][0] = 1'b1;
    env.strobe.start(first_slot, 20);

    // Slot 0: every RE times out, then its estimates arrive just before the release
    env.wait_boundary();
    tag = env.sb.current().slot_num;
    first_epoch = env.epoch;
    stim.make_granules(cfg, tag, env.epoch, list);
    env.smp.send(stim.make_symbol(cfg, list, tag, 0, env.epoch));
    while (env.smp_mon.beats == 0) @(posedge env.ctl.clk);
    release_cycle = env.smp_mon.sym_start + cfg.budget;
    env.state.wait_until(release_cycle - est_beats_total - 8);
    foreach (list[i]) env.est.send(list[i]);
    $display("[%0d] slot %0d estimates sent, REs are released at %0d", env.state.cycle(), tag,
             release_cycle);
    env.drain();

    // Let the slot number wrap with no traffic
    $display("[%0d] waiting for slot %0d to come round again", env.state.cycle(), tag);
    env.strobe.sym_cycles = idle_cycles;
    for (int n = 0; n < 255; n++) begin
      if (n == 253) env.strobe.sym_cycles = sym_cycles;
      env.wait_boundary();
    end
    env.wait_boundary();
    env.state.check(env.sb.current().slot_num == tag && env.epoch == first_epoch,
                    "slot number did not come round with the same epoch");
    $display("[%0d] slot %0d again, epoch %0d", env.state.cycle(), tag, env.epoch);

    // The new slot must use only its own weights
    stim.make_granules(cfg, tag, env.epoch, list);
    foreach (list[i]) env.est.send(list[i]);
    env.smp.send(stim.make_symbol(cfg, list, tag, 0, env.epoch));
    env.drain();
    env.check_counters(1'b0);
    env.axil.read_check(REG_CTR_BASE + 12'(4 * CTR_BANK_EXPIRED), expired);
    $display("%0d weight banks expired", expired);
    env.state.check(expired >= 1, "the unconsumed bank was not expired");

    // Counter 15 has no scoreboard tally. Where the model leaves it open, the late REs of the first
    // slot may have taken its bank, so only the lower bound above holds.
    if (env.model.check_counter(CTR_BANK_EXPIRED, expired)) begin
      $display("counter 15 matches the model");
    end else begin
      $display("counter 15 left open by the model, checked only to be at least 1");
    end
    report();
  endtask
endclass
