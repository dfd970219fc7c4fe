// Badly framed and badly placed estimate granules

class tb_test_est_order extends tb_test;
  localparam logic [31:0] ALL_SOURCES = (1 << IRQ_W) - 1;
  localparam int BAD_BEFORE = 2;
  tb_slot_cfg cfg;
  int read_latency;
  int send_latency;
  longint beat_cycles[$];

  function new(tb_env env, string name);
    super.new(env, name);
  endfunction

  // Read a counter once nothing is in flight, with the model deciding it
  task read_counter(int index, output logic [31:0] value);
    int addr = int'(REG_CTR_BASE) + 4 * index;
    env.axil.read_check(REG_CTR_BASE + 12'(4 * index), value);
    env.state.check(env.model.read_known.exists(addr) && env.model.read_known[addr] == -1,
                    $sformatf("model leaves counter %0d open", index));
  endtask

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

  // Send one granule alone and measure the delay from the send to its first beat
  task send_measured(tb_granule granule);
    longint start = env.state.cycle();
    env.est.send(granule);
    while (env.est.busy > 0) @(posedge env.ctl.clk);
    send_latency = int'(env.est_mon.granule.first_beat - start);
  endtask

  // Note the cycle of every estimate beat accepted up to a set cycle
  task record_beats(longint last);
    beat_cycles.delete();
    while (env.state.cycle() < last) begin
      @(posedge env.ctl.clk);
      if (env.est_vif.tvalid && env.est_vif.tready) beat_cycles.push_back(env.state.cycle());
    end
  endtask

  // Read counter 8 in a given cycle and compare it with the interface and the model
  task read_order_at(longint target, longint expected, string what);
    logic [31:0] value;
    int addr = int'(REG_CTR_BASE) + 4 * CTR_GRAN_ORDER;
    env.state.check(env.state.cycle() <= target - read_latency, $sformatf(
                    "no time left to read counter 8 in cycle %0d", target));
    env.state.wait_until(target - read_latency);
    env.axil.read_check(12'(addr), value);
    env.state.check(env.axil.last_read_cycle == target, $sformatf(
                    "read of counter 8 landed in cycle %0d, not %0d", env.axil.last_read_cycle, target));
    env.state.check(value == 32'(expected), $sformatf(
                    "counter 8 reads %0d in cycle %0d (%s), expected %0d", value, target, what,
                    expected));
    env.state.check(env.model.read_known[addr] == -1, $sformatf(
                    "model leaves counter 8 open in cycle %0d", target));
    $display("[%0d] counter 8 reads %0d in cycle %0d, %s", env.state.cycle(), value, target, what);
  endtask

  // Send a badly framed granule with its beats back to back, and read counter 8 in cycle
  // e + offset of the beat that breaks the framing. An early tlast breaks it, and a late one
  // breaks it at the beat where the tlast was due. The intake takes that beat in the cycle
  // after it, and e is the cycle after that.
  task send_framed(tb_granule bad, int offset);
    int beats = est_beats(env.nant, env.nlayer);
    int broken = (bad.beats < beats) ? bad.beats - 1 : beats - 1;
    longint first = env.state.cycle() + 40;
    longint e = first + broken + 2;
    longint counted = env.sb.ctr[CTR_GRAN_ORDER];
    fork
      begin
        env.state.wait_until(first - send_latency);
        env.est.send(bad);
      end
      record_beats(first + bad.beats + 2);
      begin
        env.state.wait_until(e);
        env.model.settle(e);
      end
      read_order_at(e + offset, counted + (offset >= 2), $sformatf(
                    "e + %0d of a tlast after %0d of %0d beats", offset, bad.beats, beats));
    join
    env.state.check(beat_cycles.size() == bad.beats && beat_cycles[0] == first &&
                    beat_cycles[bad.beats-1] == first + bad.beats - 1, $sformatf(
                    "%0d beats of the bad granule taken from cycle %0d to %0d, aimed at %0d to %0d",
                    beat_cycles.size(),
                    beat_cycles.size() > 0 ? beat_cycles[0] : -1,
                    beat_cycles.size() > 0 ? beat_cycles[$] : -1,
                    first,
                    first + bad.beats - 1
                    ));
  endtask

  // A granule that the intake must drop, sent ahead of list position BAD_BEFORE. A badly framed
  // one names the position skip places further on.
  function tb_granule make_bad(string kind, int skip, tb_granule list[$]);
    tb_granule next = list[BAD_BEFORE + skip];
    tb_granule bad;
    int beats = est_beats(env.nant, env.nlayer);
    case (kind)
      "early": begin
        bad = new(next.slot_tag, next.epoch, next.alloc, next.gidx);
        bad.beats = beats - 1;
      end
      "late": begin
        bad = new(next.slot_tag, next.epoch, next.alloc, next.gidx);
        bad.beats = beats + 1;
      end
      "disabled": bad = new(next.slot_tag, next.epoch, 1, 0);
      default: bad = new(next.slot_tag, next.epoch, 0, cfg.gran_count(0));
    endcase

    // Other data than the granule it stands beside, so that weights taken from it would show
    stim.rayleigh(bad, layers);
    return bad;
  endfunction

  // Sample REs in the list positions from first to first + count - 1
  function int list_res(tb_granule list[$], int first, int count);
    int res = 0;
    for (int p = first; p < first + count; p++) begin
      int a = list[p].alloc;
      int start = cfg.prb_start[a] + list[p].gidx * cfg.gran[a];
      int stop = start + cfg.gran[a];
      if (stop > cfg.prb_start[a] + cfg.prb_count[a]) stop = cfg.prb_start[a] + cfg.prb_count[a];
      res += (stop - start) * SC_PER_PRB;
    end
    return res;
  endfunction

  // Send one slot's list with a bad granule in it, then check the counters, interrupt status
  // bit 4 and the REs of every granule of the slot. A badly framed granule that skips positions
  // marks them missing, and their copies later in the list are dropped on counter 8.
  task run_case(string kind, int skip);
    tb_granule list[$];
    tb_granule bad;
    logic [31:0] prior[3];
    logic [31:0] later[3];
    logic [31:0] status;
    int counters[3] = '{CTR_GRAN_ACCEPTED, CTR_GRAN_ORDER, CTR_GRAN_MISSING};
    longint missing_res = env.sb.ctr[CTR_RE_MISSING];
    bit exact;
    int tag;
    int framing_drops;

    env.wait_boundary();
    tag = env.sb.current().slot_num;
    stim.make_granules(cfg, tag, env.epoch, list);
    bad = make_bad(kind, skip, list);
    $display("[%0d] slot %0d, %s: allocation %0d index %0d of %0d beats ahead of list position %0d, skipping %0d",
             env.state.cycle(), tag, kind, bad.alloc, bad.gidx,
             bad.beats > 0 ? bad.beats : est_beats(env.nant, env.nlayer), BAD_BEFORE, skip);

    // Counts and status before the slot's estimates
    env.model.settle(env.state.cycle());
    foreach (counters[i]) read_counter(counters[i], prior[i]);
    env.axil.write_check(REG_IRQ_STATUS, ALL_SOURCES);
    env.axil.read_check(REG_IRQ_STATUS, status);
    env.state.check(!status[IRQ_EST_ERROR], $sformatf(
                    "interrupt status 0x%03h before the bad granule", status));

    // Send the list with the bad granule in it. Where the ports fix the event cycle of a framing
    // drop, send the bad granule twice and read counter 8 in e + 1 and e + 2.
    exact = (kind == "late") || (kind == "early" && bad.beats > 1);
    env.state.wait_cycles(10);
    send_measured(list[0]);
    for (int p = 1; p < BAD_BEFORE; p++) env.est.send(list[p]);
    while (env.est.busy > 0) @(posedge env.ctl.clk);
    if (exact) begin
      send_framed(bad, 1);
      send_framed(bad, 2);
    end else begin
      env.est.send(bad);
    end
    for (int p = BAD_BEFORE; p < list.size(); p++) env.est.send(list[p]);
    while (env.est.busy > 0) @(posedge env.ctl.clk);
    env.state.wait_cycles(20);
    env.model.settle(env.state.cycle());

    // The bad granule and the copies of the skipped ones dropped on counter 8, the skipped ones
    // missing and every other listed one accepted
    framing_drops = exact ? 2 : 1;
    foreach (counters[i]) read_counter(counters[i], later[i]);
    env.state.check(
        later[1] == prior[1] + 32'(framing_drops + skip) &&
            later[1] == 32'(env.sb.ctr[CTR_GRAN_ORDER]),
        $sformatf("%s: counter 8 went from %0d to %0d, expected %0d more (%0d)", kind, prior[1],
                  later[1], framing_drops + skip, env.sb.ctr[CTR_GRAN_ORDER]));
    env.state.check(later[0] == prior[0] + 32'(list.size() - skip), $sformatf(
                    "%s: counter 6 went from %0d to %0d, expected %0d more",
                    kind,
                    prior[0],
                    later[0],
                    list.size() - skip
                    ));
    env.state.check(later[2] == prior[2] + 32'(skip), $sformatf(
                    "%s: counter 9 went from %0d to %0d, expected %0d granules missing",
                    kind,
                    prior[2],
                    later[2],
                    skip
                    ));
    env.axil.read_check(REG_IRQ_STATUS, status);
    env.state.check(status[IRQ_EST_ERROR] && status[31:IRQ_W] == '0, $sformatf(
                    "%s: interrupt status 0x%03h, expected bit 4", kind, status));
    $display("[%0d] %s: counter 8 %0d to %0d, counter 6 %0d to %0d, interrupt status 0x%03h",
             env.state.cycle(), kind, prior[1], later[1], prior[0], later[0], status);

    // Every other granule of the list equalizes its REs, the bad one's neighbours included, and
    // the REs of the skipped ones are missing
    env.smp.send(stim.make_symbol(cfg, list, tag, 0, env.epoch));
    env.drain();
    env.state.check(
        env.sb.ctr[CTR_RE_MISSING] - missing_res == longint'(list_res(list, BAD_BEFORE, skip)),
        $sformatf("%s: %0d REs flagged EST_MISSING, expected %0d", kind,
                  env.sb.ctr[CTR_RE_MISSING] - missing_res, list_res(list, BAD_BEFORE, skip)));
    $display("[%0d] %s: slot %0d equalized, %0d REs missing", env.state.cycle(), kind, tag,
             env.sb.ctr[CTR_RE_MISSING] - missing_res);
  endtask

  // A badly framed granule of the current slot closes the intake of the slot before, whose
  // outstanding granules are then missing and whose later granules are dropped on counter 7
  task run_close_case();
    tb_granule earlier[$];
    tb_granule list[$];
    tb_granule bad;
    logic [31:0] prior[4];
    logic [31:0] later[4];
    int counters[4] = '{CTR_GRAN_ACCEPTED, CTR_GRAN_OLD, CTR_GRAN_ORDER, CTR_GRAN_MISSING};
    longint missing_res;
    int old_tag;
    int tag;

    // Only the first granule of a slot, late enough that its timer does not close the intake
    env.wait_boundary();
    old_tag = env.sb.current().slot_num;
    stim.make_granules(cfg, old_tag, env.epoch, earlier);
    env.model.settle(env.state.cycle());
    foreach (counters[i]) read_counter(counters[i], prior[i]);
    env.state.wait_until(env.strobe.next_boundary() - cfg.budget / 2);
    env.est.send(earlier[0]);
    env.wait_boundary();

    // An early tlast at the first position of the next slot, then the rest of the slot before
    tag = env.sb.current().slot_num;
    stim.make_granules(cfg, tag, env.epoch, list);
    bad = new(tag, env.epoch, list[0].alloc, list[0].gidx);
    bad.beats = est_beats(env.nant, env.nlayer) - 1;
    stim.rayleigh(bad, layers);
    $display("[%0d] slot %0d: early tlast at list position 0 while the intake of slot %0d is open",
             env.state.cycle(), tag, old_tag);
    env.est.send(bad);
    env.est.send(earlier[1]);
    foreach (list[i]) env.est.send(list[i]);
    while (env.est.busy > 0) @(posedge env.ctl.clk);
    env.state.wait_cycles(20);
    env.model.settle(env.state.cycle());
    foreach (counters[i]) read_counter(counters[i], later[i]);
    env.state.check(later[0] - prior[0] == 32'(1 + list.size()) && later[1] - prior[1] == 1 &&
                    later[2] - prior[2] == 1 && later[3] - prior[3] == 32'(earlier.size() - 1),
                    $sformatf(
                    "closing tlast: counters 6, 7, 8 and 9 rose by %0d, %0d, %0d and %0d, expected %0d, 1, 1 and %0d",
                    later[0] - prior[0], later[1] - prior[1], later[2] - prior[2],
                    later[3] - prior[3], 1 + list.size(), earlier.size() - 1));

    // The slot before equalizes only its first granule, and the current slot every granule
    missing_res = env.sb.ctr[CTR_RE_MISSING];
    env.smp.send(stim.make_symbol(cfg, earlier, old_tag, 0, env.epoch));
    env.smp.send(stim.make_symbol(cfg, list, tag, 0, env.epoch));
    env.drain();
    env.state.check(
        env.sb.ctr[CTR_RE_MISSING] - missing_res ==
            longint'(list_res(earlier, 1, earlier.size() - 1)),
        $sformatf("closing tlast: %0d REs flagged EST_MISSING, expected %0d",
                  env.sb.ctr[CTR_RE_MISSING] - missing_res,
                  list_res(earlier, 1, earlier.size() - 1)));
    $display("[%0d] closing tlast: slot %0d kept %0d granule, slot %0d equalized", env.state.cycle(),
             old_tag, later[0] - prior[0] - list.size(), tag);
  endtask

  virtual task run();
    string kinds[4] = '{"early", "late", "disabled", "beyond"};

    // Allocation 1 stays disabled between two enabled ones
    cfg = base_cfg();
    cfg.set_alloc(0, layers, 2, 0, 8, stim.noise_for(snr_db), all_antennas());
    cfg.set_alloc(2, layers, 2, 8, 8, stim.noise_for(snr_db), all_antennas());
    setup();
    env.configure(cfg);
    measure_read();
    env.strobe.start(first_slot, 20);
    foreach (kinds[i]) run_case(kinds[i], 0);

    // Badly framed granules that skip two list positions
    run_case("early", 2);
    run_case("late", 2);
    run_close_case();
    env.check_counters();
    report();
  endtask
endclass
