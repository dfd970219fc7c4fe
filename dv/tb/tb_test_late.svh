// Late estimates and estimates held for a later slot

class tb_test_late extends tb_test;
  function new(tb_env env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    tb_slot_cfg cfg = base_cfg();
    tb_granule list[$];
    tb_symbol symbol;
    logic [31:0] value;
    int tag;
    int covered;

    cfg.set_alloc(0, layers, 2, 1, env.nrb_max - 3, stim.noise_for(snr_db), all_antennas());
    covered = cfg.prb_count[0] * SC_PER_PRB;

    // Close the intake at the late release itself, so the weights cannot be ready in time
    intake_lead = 0;
    env.sb.intake_lead = 0;
    env.axil.write_check(REG_INTAKE_LEAD, 32'd0);
    env.axil.write_check(REG_IRQ_ENABLE, 32'hFF);
    env.configure(cfg);
    for (int p = 0; p < cfg.list_total(); p++) env.sb.plan_skip[0][p] = 1'b1;
    env.sb.plan_late[0][0] = 1'b1;
    env.strobe.start(first_slot, 20);

    // Slot 0 gets samples and no estimates
    env.wait_boundary();
    tag = env.sb.current().slot_num;
    $display("[%0d] slot %0d: symbol 0 sent without estimates", env.state.cycle(), tag);
    stim.make_granules(cfg, tag, env.epoch, list);
    env.smp.send(stim.make_symbol(cfg, list, tag, 0, env.epoch));

    // Symbol 2 comes after the release, when the intake has closed
    wait_symbol(2);
    env.smp.send(stim.make_symbol(cfg, list, tag, 2, env.epoch));
    $display("[%0d] slot %0d: symbol 2 sent after the intake closed", env.state.cycle(), tag);

    // Queue the next slot's estimates early, so they must wait for its boundary
    wait_symbol(3);
    stim.make_granules(cfg, (tag + 1) % 256, env.epoch, list);
    foreach (list[i]) env.est.send(list[i]);
    $display("[%0d] slot %0d estimates queued before their boundary", env.state.cycle(),
             (tag + 1) % 256);
    env.wait_boundary();
    symbol = stim.make_symbol(cfg, list, (tag + 1) % 256, 0, env.epoch);
    env.smp.send(symbol);
    env.drain();

    // Late REs are counted and raise their interrupt
    env.check_counters();
    env.state.check(env.sb.ctr[CTR_RE_LATE] == covered, $sformatf(
                    "%0d late REs, expected %0d", env.sb.ctr[CTR_RE_LATE], covered));
    // Allow 64 cycles of pipeline and backpressure between the release and the first beat
    env.state.check(env.sb.late_delay_min <= cfg.budget + 64, $sformatf(
                    "first late RE left %0d cycles after its symbol began, budget %0d",
                    env.sb.late_delay_min,
                    cfg.budget
                    ));
    $display("late REs left %0d to %0d cycles after their symbol began, budget %0d",
             env.sb.late_delay_min, env.sb.late_delay_max, cfg.budget);
    env.axil.read_check(REG_IRQ_STATUS, value);
    env.state.check(value[IRQ_LATE] && value[IRQ_EST_ERROR], $sformatf(
                    "interrupt status 0x%02h lacks the late and estimate bits", value));
    env.state.check(env.ctl.irq, "irq low with its status bits enabled");
    report();
  endtask
endclass
