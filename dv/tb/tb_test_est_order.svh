// Badly framed and badly placed estimate granules

class tb_test_est_order extends tb_test;
  localparam logic [31:0] ALL_SOURCES = (1 << IRQ_W) - 1;
  localparam int BAD_BEFORE = 2;
  tb_slot_cfg cfg;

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

  // A granule that the intake must drop, sent ahead of list position BAD_BEFORE
  function tb_granule make_bad(string kind, tb_granule list[$]);
    tb_granule next = list[BAD_BEFORE];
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

  // Send one slot's list with a bad granule in it, then check the counters, interrupt status
  // bit 4 and the REs of every granule of the slot
  task run_case(string kind);
    tb_granule list[$];
    tb_granule bad;
    logic [31:0] prior[3];
    logic [31:0] later[3];
    logic [31:0] status;
    int counters[3] = '{CTR_GRAN_ACCEPTED, CTR_GRAN_ORDER, CTR_GRAN_MISSING};
    longint missing_res = env.sb.ctr[CTR_RE_MISSING];
    int tag;

    env.wait_boundary();
    tag = env.sb.current().slot_num;
    stim.make_granules(cfg, tag, env.epoch, list);
    bad = make_bad(kind, list);
    $display("[%0d] slot %0d, %s: allocation %0d index %0d of %0d beats ahead of list position %0d",
             env.state.cycle(), tag, kind, bad.alloc, bad.gidx,
             bad.beats > 0 ? bad.beats : est_beats(env.nant, env.nlayer), BAD_BEFORE);

    // Counts and status before the slot's estimates
    env.model.settle(env.state.cycle());
    foreach (counters[i]) read_counter(counters[i], prior[i]);
    env.axil.write_check(REG_IRQ_STATUS, ALL_SOURCES);
    env.axil.read_check(REG_IRQ_STATUS, status);
    env.state.check(!status[IRQ_EST_ERROR], $sformatf(
                    "interrupt status 0x%03h before the bad granule", status));

    // Send the list with the bad granule in it
    foreach (list[p]) begin
      if (p == BAD_BEFORE) env.est.send(bad);
      env.est.send(list[p]);
    end
    while (env.est.busy > 0) @(posedge env.ctl.clk);
    env.state.wait_cycles(20);
    env.model.settle(env.state.cycle());

    // One granule dropped on counter 8, every listed one accepted, none missing
    foreach (counters[i]) read_counter(counters[i], later[i]);
    env.state.check(later[1] == prior[1] + 1 && later[1] == 32'(env.sb.ctr[CTR_GRAN_ORDER]),
                    $sformatf("%s: counter 8 went from %0d to %0d, expected one more (%0d)", kind,
                              prior[1], later[1], env.sb.ctr[CTR_GRAN_ORDER]));
    env.state.check(later[0] == prior[0] + 32'(list.size()), $sformatf(
                    "%s: counter 6 went from %0d to %0d, expected %0d more",
                    kind,
                    prior[0],
                    later[0],
                    list.size()
                    ));
    env.state.check(later[2] == prior[2], $sformatf(
                    "%s: counter 9 went from %0d to %0d, expected no granule missing",
                    kind,
                    prior[2],
                    later[2]
                    ));
    env.axil.read_check(REG_IRQ_STATUS, status);
    env.state.check(status[IRQ_EST_ERROR] && status[31:IRQ_W] == '0, $sformatf(
                    "%s: interrupt status 0x%03h, expected bit 4", kind, status));
    $display("[%0d] %s: counter 8 %0d to %0d, counter 6 %0d to %0d, interrupt status 0x%03h",
             env.state.cycle(), kind, prior[1], later[1], prior[0], later[0], status);

    // Every granule of the list equalizes its REs, the bad one's neighbours included
    env.smp.send(stim.make_symbol(cfg, list, tag, 0, env.epoch));
    env.drain();
    env.state.check(env.sb.ctr[CTR_RE_MISSING] == missing_res, $sformatf(
                    "%s: %0d REs flagged EST_MISSING", kind, env.sb.ctr[CTR_RE_MISSING] - missing_res));
    $display("[%0d] %s: slot %0d equalized", env.state.cycle(), kind, tag);
  endtask

  virtual task run();
    string kinds[4] = '{"early", "late", "disabled", "beyond"};

    // Allocation 1 stays disabled between two enabled ones
    cfg = base_cfg();
    cfg.set_alloc(0, layers, 2, 0, 8, stim.noise_for(snr_db), all_antennas());
    cfg.set_alloc(2, layers, 2, 8, 8, stim.noise_for(snr_db), all_antennas());
    setup();
    env.configure(cfg);
    env.strobe.start(first_slot, 20);
    foreach (kinds[i]) run_case(kinds[i]);
    env.check_counters();
    report();
  endtask
endclass
