// Estimate beat held for a later slot

class tb_test_est_held extends tb_test;
  localparam int HELD_LEAD = 400;
  localparam int TAKE_LIMIT = 32;
  tb_slot_cfg cfg;
  string mode;
  int read_latency;

  function new(tb_env env, string name);
    super.new(env, name);
    if (!$value$plusargs("mode=%s", mode)) mode = "held";
  endfunction

  // Measure how many cycles the slave takes to accept a read issued from an idle port
  task measure_read();
    logic [31:0] value;
    longint start;
    env.state.wait_cycles(4);
    start = env.state.cycle();
    env.axil.read_check(REG_IRQ_ENABLE, value);
    read_latency = int'(env.axil.last_read_cycle - start);
    env.state.wait_cycles(4);
  endtask

  // Hold the first beat of the next slot from cycle c + 1 and check that tready stays low up to
  // and including its boundary b, then that the beat is taken soon after b
  task hold_until_boundary(tb_granule granule, longint c, longint b, output longint taken);
    offer(granule, 0);
    taken = -1;
    while (taken < 0) begin
      @(posedge env.ctl.clk);
      if (env.est_vif.tready) begin
        taken = env.state.cycle();
      end
      env.state.check(taken < 0 || taken > b, $sformatf(
                      "first beat of slot %0d offered from cycle %0d taken in cycle %0d, before its slot began after boundary %0d",
                      granule.slot_tag, c + 1, taken, b));
      env.state.check(taken >= 0 || env.state.cycle() < b + TAKE_LIMIT, $sformatf(
                      "first beat of slot %0d offered from cycle %0d not taken by cycle %0d, boundary in %0d",
                      granule.slot_tag, c + 1, b + TAKE_LIMIT, b));
    end
    $display("[%0d] first beat of slot %0d held from cycle %0d and taken in %0d, boundary in %0d",
             env.state.cycle(), granule.slot_tag, c + 1, taken, b);
  endtask

  // Read the estimate counters and the error interrupt once the intake has settled
  task check_intake(int accepted, string what);
    logic [31:0] status;
    env.expect_counter(CTR_GRAN_ACCEPTED, accepted, what);
    env.expect_counter(CTR_GRAN_OLD, 0, what);
    env.expect_counter(CTR_GRAN_ORDER, 0, what);
    env.expect_counter(CTR_GRAN_MISSING, 0, what);
    env.expect_counter(CTR_GRAN_EPOCH, 0, what);
    env.axil.read_check(REG_IRQ_STATUS, status);
    env.state.check(!status[IRQ_EST_ERROR], $sformatf(
                    "%s: IRQ_STATUS 0x%03h has EST_ERROR set", what, status[IRQ_W-1:0]));
  endtask

  virtual task run();
    tb_granule list10[$];
    tb_granule list11[$];
    longint b11;
    longint c;
    longint taken;
    longint last;
    longint covered;
    int beats = est_beats(env.nant, env.nlayer);

    // One allocation from slot 10
    cfg = base_cfg();
    cfg.nrb = 8;
    cfg.set_alloc(0, 2, 2, 0, 2, stim.noise_for(snr_db), all_antennas());
    covered = longint'(2 * SC_PER_PRB);
    setup();
    env.configure(cfg);
    measure_read();
    env.strobe.start(10, 20);
    env.wait_boundary();
    env.state.check(env.sb.current().slot_num == 10, "first boundary is not slot 10");
    stim.make_granules(cfg, 10, env.epoch, list10);
    stim.make_granules(cfg, 11, env.epoch, list11);
    b11 = env.strobe.next_boundary();
    $display("[%0d] mode %s, %0d beats a granule, boundary of slot 11 due in cycle %0d",
             env.state.cycle(), mode, beats, b11);

    // Send slot 10's granule and symbol so that its tlast lands about 400 cycles before b11
    env.state.wait_until(b11 - HELD_LEAD - beats);
    env.smp.send(stim.make_symbol(cfg, list10, 10, 0, env.epoch));
    drive(list10[0], 0, b11, c);
    $display("[%0d] slot 10 granule ends in cycle %0d", env.state.cycle(), c);

    // Offer slot 11's first beat in c + 1, or leave the bus idle there with its tuser
    if (mode == "held") begin
      hold_until_boundary(list11[0], c, b11, taken);
      if (beats > 1) drive(list11[0], 1, taken + beats + TAKE_LIMIT, last);
      else last = taken;
    end else begin
      env.est_vif.tvalid <= 1'b0;
      env.est_vif.tlast  <= 1'b0;
      env.est_vif.tdata  <= env.est.beat_data(list11[0], 0);
      env.est_vif.tuser  <= 160'(list11[0].user());
      @(posedge env.ctl.clk);
      env.est.idle();
      $display("[%0d] idle cycle %0d carried the tuser of slot 11", env.state.cycle(), c + 1);
      env.wait_boundary();
      env.state.check(env.sb.current().boundary == b11, $sformatf(
                      "boundary of slot 11 in cycle %0d, expected %0d",
                      env.sb.current().boundary, b11));
      drive(list11[0], 0, b11 + beats + TAKE_LIMIT, last);
    end
    env.est.idle();
    $display("[%0d] slot 11 granule ends in cycle %0d", env.state.cycle(), last);

    // Stop the strobe, so that no later boundary closes or expires anything, and send slot 11's symbol
    env.strobe.stop();
    env.state.check(env.sb.current().slot_num == 11, "slot 11 did not follow slot 10");
    env.smp.send(stim.make_symbol(cfg, list11, 11, 0, env.epoch));
    env.drain();
    check_intake(2, "both granules taken once");
    env.state.check(env.sb.ctr[CTR_RE_EQUALIZED] == 2 * covered && env.sb.ctr[CTR_RE_MISSING] == 0 &&
                    env.sb.ctr[CTR_RE_LATE] == 0, $sformatf(
                    "%0d REs equalized, %0d EST_MISSING, %0d LATE, expected %0d, 0 and 0",
                    env.sb.ctr[CTR_RE_EQUALIZED], env.sb.ctr[CTR_RE_MISSING],
                    env.sb.ctr[CTR_RE_LATE], 2 * covered));
    env.check_counters();
    report();
  endtask
endclass
