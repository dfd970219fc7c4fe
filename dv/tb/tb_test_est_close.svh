// Estimate granules that end next to a timed intake close

class tb_test_est_close extends tb_test;
  tb_slot_cfg cfg;
  string mode;
  int send_latency;
  longint beat_cycles[$];
  int failures;

  function new(tb_env env, string name);
    super.new(env, name);
    if (!$value$plusargs("mode=%s", mode)) mode = "timed";
  endfunction

  // Read a counter once nothing is in flight, with the model deciding it
  task read_counter(int index, output logic [31:0] value);
    int addr = int'(REG_CTR_BASE) + 4 * index;
    env.axil.read_check(REG_CTR_BASE + 12'(4 * index), value);
    env.state.check(env.model.read_known.exists(addr) && env.model.read_known[addr] == -1,
                    $sformatf("model leaves counter %0d open", index));
  endtask

  task read_counters(output logic [31:0] value[4]);
    int index[4] = '{CTR_GRAN_ACCEPTED, CTR_GRAN_OLD, CTR_GRAN_ORDER, CTR_GRAN_MISSING};
    env.model.settle(env.state.cycle());
    foreach (index[i]) read_counter(index[i], value[i]);
  endtask

  // Note the cycle of every estimate beat accepted up to a set cycle
  task record_beats(longint last);
    beat_cycles.delete();
    while (env.state.cycle() < last) begin
      @(posedge env.ctl.clk);
      if (env.est_vif.tvalid && env.est_vif.tready) beat_cycles.push_back(env.state.cycle());
    end
  endtask

  // Send one granule alone and take the delay from the send to its first beat
  task send_measured(tb_granule granule);
    longint start = env.state.cycle();
    env.est.send(granule);
    while (env.est.busy > 0) @(posedge env.ctl.clk);
    send_latency = int'(env.est_mon.granule.first_beat - start);
  endtask

  // Send a granule from a set first cycle. Where whole is set, check that its beats followed each
  // other, and otherwise only its first beat, because a judgment held off by the close holds the
  // next beat back.
  task send_at(tb_granule granule, longint first, bit whole);
    int beats = est_beats(env.nant, env.nlayer);
    env.state.check(env.state.cycle() <= first - send_latency, $sformatf(
                    "no time left to send a granule for cycle %0d", first));
    fork
      begin
        env.state.wait_until(first - send_latency);
        env.est.send(granule);
      end
      record_beats(first + beats + 8);
    join
    env.state.check(beat_cycles.size() == beats && beat_cycles[0] == first &&
                    (!whole || beat_cycles[beats-1] == first + beats - 1), $sformatf(
                    "%0d beats of granule %0d taken from cycle %0d to %0d, aimed at %0d to %0d",
                    beat_cycles.size(), granule.gidx,
                    beat_cycles.size() > 0 ? beat_cycles[0] : -1,
                    beat_cycles.size() > 0 ? beat_cycles[$] : -1,
                    first, first + beats - 1));
    if (beat_cycles.size() == beats && beat_cycles[beats-1] != first + beats - 1) begin
      $display("[%0d] granule %0d took its beats from cycle %0d to %0d", env.state.cycle(),
               granule.gidx, beat_cycles[0], beat_cycles[beats-1]);
    end
  endtask

  // Send a granule from a set first cycle and hold its last beat back to a set cycle
  task send_split(tb_granule granule, longint first, longint last);
    int beats = est_beats(env.nant, env.nlayer);
    env.state.check(env.state.cycle() <= first - send_latency, $sformatf(
                    "no time left to send a granule for cycle %0d", first));
    fork
      begin
        env.state.wait_until(first - send_latency);
        env.est.last_at = last;
        env.est.send(granule);
      end
      record_beats(last + 8);
    join
    env.state.check(beat_cycles.size() == beats && beat_cycles[0] == first &&
                    beat_cycles[beats-1] == last, $sformatf(
                    "%0d beats of granule %0d taken from cycle %0d to %0d, aimed at %0d to %0d",
                    beat_cycles.size(), granule.gidx,
                    beat_cycles.size() > 0 ? beat_cycles[0] : -1,
                    beat_cycles.size() > 0 ? beat_cycles[$] : -1, first, last));
  endtask

  // Send a symbol whose first beat is accepted in a set cycle, with the last beat of its first RE
  // in the cycles after it
  task send_symbol_at(tb_symbol symbol, longint start);
    env.smp.hold(0, 0);
    env.smp_mon.watch(0);
    env.smp.send(symbol);
    while (!env.smp.held) @(posedge env.ctl.clk);
    env.smp.release_at = start;
  endtask

  task check_first_re(longint start);
    longint last = start + smp_beats(env.nant) - 1;
    env.state.wait_until(last + 1);
    env.state.check(env.smp_mon.watch_first == start && env.smp_mon.watch_last == last, $sformatf(
                    "first RE taken in cycles %0d to %0d, aimed at %0d to %0d",
                    env.smp_mon.watch_first, env.smp_mon.watch_last, start, last));
  endtask

  // Compare the counts and the REs of one slot with the intake rules
  task check_slot(string what, logic [31:0] prior[4], int accepted, int closed, int missing,
                  longint missing_before, int missing_res);
    logic [31:0] later[4];
    env.drain();
    env.state.wait_cycles(20);
    read_counters(later);
    env.state.check(later[0] - prior[0] == 32'(accepted) && later[1] - prior[1] == 32'(closed) &&
                    later[2] == prior[2] && later[3] - prior[3] == 32'(missing), $sformatf(
                    "%s: counters 6, 7, 8 and 9 rose by %0d, %0d, %0d and %0d, expected %0d, %0d, 0 and %0d",
                    what, later[0] - prior[0], later[1] - prior[1], later[2] - prior[2],
                    later[3] - prior[3], accepted, closed, missing));
    env.state.check(env.sb.ctr[CTR_RE_MISSING] - missing_before == longint'(missing_res), $sformatf(
                    "%s: %0d REs flagged EST_MISSING, expected %0d", what,
                    env.sb.ctr[CTR_RE_MISSING] - missing_before, missing_res));
    $display("[%0d] %s: %0d accepted, %0d dropped at the close, %0d missing, %0d REs missing",
             env.state.cycle(), what, later[0] - prior[0], later[1] - prior[1],
             later[3] - prior[3], env.sb.ctr[CTR_RE_MISSING] - missing_before);
  endtask

  // A lead close in cycle x of one slot, with position 1 ending in cycle x + offset. c is the last
  // beat of the first waiting RE, the first RE of a symbol. With the lead at or above the budget
  // x is c + 3, otherwise D - lead + 1 with D the deadline of the symbol.
  task lead_case(string what, int lead, int offset, bit taken);
    tb_granule list[$];
    logic [31:0] prior[4];
    longint missing_before = env.sb.ctr[CTR_RE_MISSING];
    longint start;
    longint c;
    longint x;
    int beats = est_beats(env.nant, env.nlayer);
    int tag;

    intake_lead = lead;
    setup();
    env.wait_boundary();
    tag = env.sb.current().slot_num;
    stim.make_granules(cfg, tag, env.epoch, list);
    read_counters(prior);
    send_measured(list[0]);

    // The first RE is one beat at 8 antennas and two at 32, so c is its last beat
    start = env.state.cycle() + 200;
    c = start + smp_beats(env.nant) - 1;
    x = (lead >= cfg.budget) ? c + 3 : start + cfg.budget - lead + 1;
    $display("[%0d] %s: lead %0d, symbol from cycle %0d, first waiting RE in %0d, close in %0d, granule 1 ends in %0d",
             env.state.cycle(), what, lead, start, c, x, x + offset);
    fork
      send_symbol_at(stim.make_symbol(cfg, list, tag, 0, env.epoch), start);
      send_at(list[1], x + offset - beats + 1, 1'b1);
    join
    check_first_re(start);
    check_slot(what, prior, taken ? 2 : 1, taken ? 0 : 1, taken ? 1 : 2, missing_before,
               (taken ? 1 : 2) * cfg.gran[0] * SC_PER_PRB);
  endtask

  // A close of the BUDGET timer in x = f + BUDGET + 1, with f the cycle after the last beat of
  // position 0. Position 1 starts in cycle x + offset and position 2 follows it.
  task timer_case(string what, int offset, bit taken);
    tb_granule list[$];
    logic [31:0] prior[4];
    longint missing_before = env.sb.ctr[CTR_RE_MISSING];
    longint x;
    int beats = est_beats(env.nant, env.nlayer);
    int tag;

    env.wait_boundary();
    tag = env.sb.current().slot_num;
    stim.make_granules(cfg, tag, env.epoch, list);
    read_counters(prior);
    send_measured(list[0]);
    x = env.est_mon.granule.first_beat + beats + cfg.budget + 1;
    $display("[%0d] %s: timer close in %0d, granule 1 starts in %0d", env.state.cycle(), what, x,
             x + offset);
    send_at(list[1], x + offset, 1'b0);
    env.est.send(list[2]);
    while (env.est.busy > 0) @(posedge env.ctl.clk);

    // The symbol comes after the close, so that no lead close meets it
    env.smp.send(stim.make_symbol(cfg, list, tag, 1, env.epoch));
    check_slot(what, prior, taken ? 3 : 1, taken ? 0 : 2, taken ? 0 : 2, missing_before,
               taken ? 0 : 2 * cfg.gran[0] * SC_PER_PRB);
  endtask

  // Position 0 of slot s ends in cycle b + offset, with b the boundary of slot s + 2, which closes
  // the intake of slot s in b + 1. A first beat that is not the last comes a few cycles ahead of
  // b, so that it is judged before the boundary, and the last beat is held back. Slot s sends nothing before it, so
  // no timer closes the intake first, and it sends no REs, because the close at that boundary
  // leaves the slot without a bank.
  task boundary_case(string what, int offset, bit taken);
    tb_granule list[$];
    tb_slot_rec rec;
    logic [31:0] prior[4];
    longint missing_before = env.sb.ctr[CTR_RE_MISSING];
    longint b;
    int beats = est_beats(env.nant, env.nlayer);

    env.wait_boundary();
    rec = env.sb.previous();
    b = env.strobe.next_boundary();
    stim.make_granules(cfg, rec.slot_num, rec.epoch, list);
    read_counters(prior);
    $display("[%0d] %s: slot %0d closes at the boundary of cycle %0d, granule 0 ends in %0d",
             env.state.cycle(), what, rec.slot_num, b, b + offset);
    send_split(list[0], (beats == 1) ? b + offset : b - beats - 4, b + offset);
    env.state.check(env.sb.current().slot_num == (rec.slot_num + 2) % 256 &&
                    env.sb.current().boundary == b, $sformatf(
                    "%s: boundary of slot %0d in cycle %0d, expected slot %0d in cycle %0d", what,
                    env.sb.current().slot_num, env.sb.current().boundary,
                    (rec.slot_num + 2) % 256, b));

    // Read the counters from a set cycle after the close
    env.state.wait_until(b + 64);
    check_slot(what, prior, taken ? 1 : 0, taken ? 0 : 1, taken ? rec.nlist - 1 : rec.nlist,
               missing_before, 0);
  endtask

  // Take the delay from a send to its first beat with a granule of a slot long gone, which the
  // intake drops
  task measure_latency();
    tb_granule list[$];
    stim.make_granules(cfg, (env.sb.current().slot_num + 256 - 8) % 256, env.epoch, list);
    send_measured(list[0]);
    $display("[%0d] %0d cycles from a send to its first beat", env.state.cycle(), send_latency);
  endtask

  task run_boundary();
    env.wait_boundary();
    measure_latency();
    boundary_case("boundary close, granule ends in b - 1", -1, 1'b1);
    boundary_case("boundary close, granule ends in b", 0, 1'b0);
    boundary_case("boundary close, granule ends in b + 1", 1, 1'b0);
  endtask

  virtual task run();
    int budget;

    // Three granules of two PRBs, with slots long enough for the timer close of a whole budget
    cfg = base_cfg();
    cfg.set_alloc(0, layers, 2, 0, 6, stim.noise_for(snr_db), all_antennas());
    budget = cfg.budget;
    setup();
    env.configure(cfg);
    $display("[%0d] budget %0d, estimate %0d", env.state.cycle(), budget, dn_m_estimate());
    env.strobe.start(first_slot, 20);
    if (mode == "boundary") begin
      run_boundary();
      env.check_counters();
      report();
      return;
    end

    // Lead at or above the budget: the first waiting RE closes the intake in c + 3
    lead_case("lead close, granule ends in c", budget + 1000, -3, 1'b1);
    lead_case("lead close, granule ends in c + 1", budget + 1000, -2, 1'b1);
    lead_case("lead close, granule ends in c + 2", budget + 1000, -1, 1'b0);

    // Lead below the budget: the close is in D - lead + 1, here 100 cycles into the symbol
    lead_case("deadline lead close, granule ends in x - 2", budget - 99, -2, 1'b1);
    lead_case("deadline lead close, granule ends in x - 1", budget - 99, -1, 1'b0);

    // The BUDGET timer, with the lead back at its value for the symbol
    intake_lead = default_lead();
    setup();
    timer_case("timer close, granule starts in x - 2", -2, 1'b1);
    timer_case("timer close, granule starts in x - 1", -1, 1'b0);

    env.check_counters();
    report();
  endtask
endclass
