// Sample tlast early and late against the symbol framing

class tb_test_framing extends tb_test;
  int carrier;
  int first;
  tb_slot_cfg cfg;

  // What the block must do with the REs sent, counted from the framing alone
  int framing_sc;
  longint want_out;
  longint want_uncovered;
  longint want_last;

  // Port tallies
  longint irq_high;
  longint out_last;

  function new(tb_env env, string name);
    super.new(env, name);
    if (!$value$plusargs("nrb=%d", carrier)) carrier = env.nrb_max - 1;
  endfunction

  // Two allocations with two uncovered PRBs between them
  function tb_slot_cfg split_cfg();
    tb_slot_cfg  split = base_cfg();
    int unsigned noise = stim.noise_for(snr_db);
    first = (carrier - 2) / 2;
    split.nrb = carrier;
    split.set_alloc(0, layers, 2, 0, first, noise, all_antennas());
    split.set_alloc(1, (layers == 1) ? 2 : 1, 1, first + 2, carrier - first - 2, noise,
                    all_antennas());
    return split;
  endfunction

  // Noise samples for an RE past the carrier
  function tb_re noise_re();
    tb_re re = new();
    for (int k = 0; k < env.nant; k++) begin
      re.y[2*k]   = stim.clip16(stim.amplitude * tb_stimulus::gauss());
      re.y[2*k+1] = stim.clip16(stim.amplitude * tb_stimulus::gauss());
    end
    return re;
  endfunction

  // Tally one symbol RE by RE, with subcarriers that run on past a missing tlast
  function void tally(tb_symbol symbol);
    int sent = (symbol.truncate_at >= 0) ? symbol.truncate_at + 1 : symbol.re.size();
    for (int r = 0; r < sent; r++) begin
      int alloc = -1;
      bit carried = (r == sent - 1) && !symbol.open_end;
      if (framing_sc < carrier * SC_PER_PRB) alloc = cfg.alloc_of_prb(framing_sc / SC_PER_PRB);
      if (alloc < 0) begin
        want_uncovered++;
      end else begin
        want_out++;
        if (carried || framing_sc == cfg.last_sc(alloc)) want_last++;
      end
      framing_sc++;
    end
    if (!symbol.open_end) framing_sc = 0;
  endfunction

  task send(tb_symbol symbol, string what, bit at_strobe = 1'b1);
    if (at_strobe) wait_symbol(symbol.sym);
    tally(symbol);
    env.smp.send(symbol);
    $display("[%0d] slot %0d symbol %0d: %0s, %0d REs", env.state.cycle(), symbol.slot_tag,
             symbol.sym, what, symbol.re.size());
  endtask

  // A symbol that ends after RE count - 1
  function tb_symbol early(tb_granule list[$], int tag, int sym, int epoch, int count);
    tb_symbol symbol = stim.make_symbol(cfg, list, tag, sym, epoch);
    symbol.re = symbol.re[0:count-1];
    return symbol;
  endfunction

  // A symbol with extra REs past the carrier, the last of them cut at its first beat if asked
  function tb_symbol late(tb_granule list[$], int tag, int sym, int epoch, int extra, bit cut);
    tb_symbol symbol = stim.make_symbol(cfg, list, tag, sym, epoch);
    repeat (extra) symbol.re.push_back(noise_re());
    if (cut) symbol.truncate_at = symbol.re.size() - 1;
    return symbol;
  endfunction

  task watch_ports();
    forever begin
      @(posedge env.ctl.clk);
      if (env.ctl.rst_n && env.ctl.irq) irq_high++;
      if (env.out_vif.tvalid && env.out_vif.tready && env.out_vif.tlast) out_last++;
    end
  endtask

  virtual task run();
    tb_granule list[$];
    int beats = smp_beats(env.nant);
    int nsc = carrier * SC_PER_PRB;
    int tag;
    int epoch;
    logic [31:0] status;
    tb_symbol unended;

    env.state.check(syms_per_slot >= 10, "the test needs 10 symbols per slot");
    cfg = split_cfg();
    setup();
    env.configure(cfg);

    // Enable every interrupt but the commit that the first boundary applies
    env.axil.write_check(REG_IRQ_ENABLE, 32'((1 << IRQ_W) - 1) & ~32'(1 << IRQ_COMMIT_APPLIED));
    fork
      watch_ports();
    join_none
    env.strobe.start(first_slot, 20);
    env.wait_boundary();
    tag   = env.sb.current().slot_num;
    epoch = env.epoch;
    stim.make_granules(cfg, tag, epoch, list);
    foreach (list[i]) env.est.send(list[i]);

    // Whole symbols between early tlasts in allocation 0, in the uncovered PRBs and in allocation 1
    send(stim.make_symbol(cfg, list, tag, 0, epoch), "whole", 1'b0);
    send(early(list, tag, 1, epoch, first * SC_PER_PRB / 2 + 6), "early tlast in allocation 0");
    send(stim.make_symbol(cfg, list, tag, 2, epoch), "whole");
    send(early(list, tag, 3, epoch, first * SC_PER_PRB + 8), "early tlast in the uncovered PRBs");
    send(early(list, tag, 4, epoch, (first + 2) * SC_PER_PRB + 31), "early tlast in allocation 1");

    // Late tlasts, 13 REs past the carrier and then a whole symbol past it
    send(late(list, tag, 5, epoch, 13, 1'b0), "tlast 13 REs past the carrier");
    unended = stim.make_symbol(cfg, list, tag, 6, epoch);
    unended.open_end = 1'b1;
    send(unended, "no tlast");
    send(stim.make_symbol(cfg, list, tag, 7, epoch), "whole, taken past the carrier", 1'b0);

    // A late tlast on the first beat of an RE, which truncates it where an RE takes two beats
    send(late(list, tag, 8, epoch, 3, beats > 1),
         beats > 1 ? "tlast on the first beat of the third RE past the carrier" :
         "tlast 3 REs past the carrier");
    send(stim.make_symbol(cfg, list, tag, 9, epoch), "whole");
    env.drain();
    env.check_counters();

    // Check the outcome that the framing gives at the ports
    env.expect_counter(CTR_RE_OUT, want_out, "the framing");
    env.expect_counter(CTR_RE_UNCOVERED, want_uncovered, "the framing");
    env.expect_counter(CTR_RE_EQUALIZED, want_out, "the framing");
    env.expect_counter(CTR_RE_LATE, 0, "the framing");
    env.expect_counter(CTR_RE_MISSING, 0, "the framing");
    env.expect_counter(TB_CTR_RE_TRUNCATED, 0, "the framing");
    env.state.check(env.sb.outputs == want_out, $sformatf(
                    "%0d output beats, the framing gives %0d", env.sb.outputs, want_out));
    env.state.check(out_last == want_last, $sformatf(
                    "%0d output beats with tlast, the framing gives %0d", out_last, want_last));
    env.axil.read_check(REG_IRQ_STATUS, status);
    env.state.check(status[IRQ_W-1:0] == IRQ_W'(1 << IRQ_COMMIT_APPLIED), $sformatf(
                    "interrupt status 0x%03h, expected 0x001", status[IRQ_W-1:0]));
    env.state.check(irq_high == 0, $sformatf(
                    "irq high in %0d cycles with every source but the commit enabled", irq_high));
    $display("[%0d] carrier of %0d REs: %0d REs out, %0d with tlast, %0d uncovered",
             env.state.cycle(), nsc, want_out, out_last, want_uncovered);
    report();
  endtask
endclass
