// Last estimate just ahead of the first deadline, under output backpressure

class tb_test_late_est extends tb_test_traffic;
  function new(tb_env env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    tb_slot_cfg cfg = base_cfg();
    tb_granule list[$];
    tb_granule held;
    longint deadline;
    int tag;
    int covered;
    logic [31:0] value;

    cfg.set_alloc(0, layers, 2, 0, env.nrb_max, stim.noise_for(snr_db), all_antennas());
    covered = cfg.nrb * SC_PER_PRB;
    show_cfg(cfg);

    // Close the intake only at the late release, so the last granule still counts
    intake_lead = 0;
    setup();
    env.axil.write_check(REG_IRQ_ENABLE, 32'h1FF);
    env.configure(cfg);
    env.sb.plan_late[0][0] = 1'b1;
    env.strobe.start(first_slot, 20);

    // Every granule but the last at the boundary, with every symbol of the slot
    env.wait_boundary();
    tag = env.sb.current().slot_num;
    stim.make_granules(cfg, tag, env.epoch, list);
    held = list.pop_back();
    foreach (list[i]) env.est.send(list[i]);
    senders++;
    fork
      begin
        tb_granule channel[$] = list;
        channel.push_back(held);
        for (int sym = 0; sym < syms_per_slot; sym++) begin
          if (sym > 0) wait_symbol(sym);
          env.smp.send(stim.make_symbol(cfg, channel, tag, sym, env.epoch));
          res_sent += covered;
        end
        senders--;
      end
    join_none

    // Send the last granule 60 cycles before the first symbol's deadline, well clear of the
    // close, so the intake closes on it while the weights cannot be ready in time
    while (env.smp_mon.sym_start < 0 || env.smp_mon.slot_tag != tag) @(posedge env.ctl.clk);
    deadline = env.smp_mon.sym_start + cfg.budget;
    $display("[%0d] slot %0d symbol 0 began in cycle %0d, deadline %0d", env.state.cycle(), tag,
             env.smp_mon.sym_start, deadline);
    env.state.check(env.state.cycle() < deadline - 60, "first deadline already too close");
    env.state.wait_until(deadline - 60);
    env.state.check(env.est.busy == 0, "earlier granules still queued at the last one's turn");
    env.est.send(held);
    $display("[%0d] last granule of slot %0d sent", env.state.cycle(), tag);
    while (senders > 0) @(posedge env.ctl.clk);

    env.drain();
    env.check_counters();
    check_accounting();
    env.state.check(
        env.sb.ctr[CTR_RE_LATE] == covered && env.sb.ctr[CTR_RE_MISSING] == 0 &&
                    env.sb.outputs == longint'(syms_per_slot) * covered,
        $sformatf(
        "%0d late and %0d missing of %0d REs, expected symbol 0 late and no missing",
        env.sb.ctr[CTR_RE_LATE],
        env.sb.ctr[CTR_RE_MISSING],
        env.sb.outputs
        ));
    env.axil.read_check(REG_IRQ_STATUS, value);
    env.state.check(value[IRQ_LATE] && env.ctl.irq, $sformatf(
                    "interrupt status 0x%03h lacks the late bit or irq is low", value));
    $display("late REs left %0d to %0d cycles after their symbol began, budget %0d",
             env.sb.late_delay_min, env.sb.late_delay_max, cfg.budget);
    report();
  endtask
endclass
