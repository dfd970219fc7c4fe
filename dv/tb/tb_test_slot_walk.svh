// Random walk of slot numbers

class tb_test_slot_walk extends tb_test;
  localparam int EST_COMPLETE = 0;
  localparam int EST_PARTIAL = 1;
  localparam int EST_LATE = 2;
  localparam int EST_NONE = 3;

  tb_slot_cfg cfg;
  string mode;
  int boundaries;
  int skip_pct;
  int again_pct;
  int short_pct;
  int mid_pct;
  int long_pct;
  int short_max;
  int re_pct;
  int budget;
  int slot_cycles;
  int unsigned irq_enable;

  // Walk history and tallies
  int numbers[$];
  longint cycles[$];
  int est_plans[4];
  int re_slots;
  int skips;
  int wraps;
  int repeats;
  int gap_kinds[4];
  longint gap_min_seen;
  int irq_reads;
  int irq_clears;
  int in_flight;
  int linger;

  // Level of irq in every cycle, for the reads taken while traffic runs
  bit irq_level[longint];

  function new(tb_env env, string name);
    super.new(env, name);
    if (!$value$plusargs("mode=%s", mode)) mode = "mixed";
    if (!$value$plusargs("boundaries=%d", boundaries)) boundaries = 40;
    if (!$value$plusargs("skip_pct=%d", skip_pct)) skip_pct = 30;
    if (!$value$plusargs("again_pct=%d", again_pct)) again_pct = 50;
    if (!$value$plusargs("short_pct=%d", short_pct)) short_pct = 30;
    if (!$value$plusargs("mid_pct=%d", mid_pct)) mid_pct = 35;
    if (!$value$plusargs("long_pct=%d", long_pct)) long_pct = 20;
    if (!$value$plusargs("short_max=%d", short_max)) short_max = 64;
    if (!$value$plusargs("re_pct=%d", re_pct)) re_pct = 70;
    if (!$value$plusargs("budget=%d", budget)) budget = 2 * sym_cycles;

    // Keep the lead close well ahead of the deadline, so that the model can tell whether the
    // weights of a slot closed by it come in time
    if (!$test$plusargs("lead=")) intake_lead = budget * 3 / 4;
    slot_cycles = sym_cycles * syms_per_slot;
    irq_enable = (32'd1 << IRQ_W) - 1;
    gap_min_seen = -1;
  endfunction

  // Eight PRBs in two allocations, MMSE, IRC or one of each
  function tb_slot_cfg walk_cfg();
    tb_slot_cfg c = base_cfg();
    c.nrb = 8;
    c.budget = budget;
    c.set_alloc(0, 2, 2, 0, 4, stim.noise_for(snr_db), all_antennas());
    c.set_alloc(1, 1, 1, 4, 4, stim.noise_for(snr_db), all_antennas());
    case (mode)
      "mmse": ;
      "irc": begin
        c.set_irc(0, 4);
        c.set_irc(1, 4);
      end
      "mixed": c.set_irc(1, 4);
      default: $fatal(1, "unknown slot_walk mode %s", mode);
    endcase
    return c;
  endfunction

  // Draw the step to the next slot number. A repeat goes back to a number two to four boundaries
  // old, which is a legal step only after large skips, so a skip is often a large one.
  function int draw_step();
    int pick;
    if ($urandom_range(99) >= skip_pct) return 1;
    if ($urandom_range(99) < again_pct) begin
      for (int back = 2; back <= 4 && back <= numbers.size(); back++) begin
        int step = (numbers[numbers.size()-back] - numbers[$] + 256) % 256;
        if (step >= 2 && step <= 127) begin
          repeats++;
          return step;
        end
      end
    end
    pick = $urandom_range(99);
    if (pick < 40) return $urandom_range(4, 2);
    if (pick < 70) return $urandom_range(99, 5);
    return $urandom_range(127, 100);
  endfunction

  // Draw the cycles to the next boundary, 0 for a whole slot of symbol strobes
  function int draw_gap();
    int pick = $urandom_range(99);
    if (pick < short_pct) begin
      gap_kinds[0]++;
      return $urandom_range(short_max, 2);
    end
    pick -= short_pct;
    if (pick < mid_pct) begin
      gap_kinds[1]++;
      return $urandom_range(sym_cycles, short_max + 1);
    end
    pick -= mid_pct;
    if (pick < long_pct) begin
      gap_kinds[2]++;
      return $urandom_range(slot_cycles - 1, sym_cycles + 1);
    end
    gap_kinds[3]++;
    return 0;
  endfunction

  function int draw_est_plan();
    int pick = $urandom_range(99);
    if (pick < 40) return EST_COMPLETE;
    if (pick < 60) return EST_PARTIAL;
    if (pick < 75) return EST_LATE;
    return EST_NONE;
  endfunction

  // Whether a tag is held as the current or previous slot context
  function bit known(int tag);
    return env.sb.lookup(tag) != null;
  endfunction

  // Queue the entries of a slot, with a drawn delay, while its slot is still held
  task send_est(int tag, int epoch, int plan, tb_granule list[$]);
    int delay;
    int kept = 0;
    case (plan)
      EST_LATE: delay = $urandom_range(cfg.budget * 3 / 2, cfg.budget / 2);
      EST_NONE: return;
      default: delay = $urandom_range(200);
    endcase
    env.state.wait_cycles(delay);
    if (!known(tag)) begin
      $display("[%0d] slot %0d gone before its entries were queued", env.state.cycle(), tag);
      return;
    end

    // Leave out about a third of the entries of a partial plan
    foreach (list[p]) begin
      if (plan == EST_PARTIAL && $urandom_range(2) == 0) continue;
      env.est.send(list[p]);
      kept++;
    end
    $display("[%0d] slot %0d: %0d of %0d entries queued %0d cycles after the boundary",
             env.state.cycle(), tag, kept, list.size(), delay);
  endtask

  // Queue one symbol of a slot at a drawn delay, while its slot is still held
  task send_symbol(int tag, int epoch, tb_granule list[$]);
    int delay = $urandom_range(sym_cycles);
    int sym = $urandom_range(syms_per_slot - 1);
    env.state.wait_cycles(delay);
    if (!known(tag)) begin
      $display("[%0d] slot %0d gone before its symbol was queued", env.state.cycle(), tag);
      return;
    end
    env.smp.send(stim.make_symbol(cfg, list, tag, sym, epoch));
    $display("[%0d] slot %0d symbol %0d queued", env.state.cycle(), tag, sym);
  endtask

  // Note the level of irq in every cycle
  task watch_irq();
    forever begin
      @(posedge env.ctl.clk);
      irq_level[env.state.cycle()] = env.ctl.irq;
    end
  endtask

  // Print each bank that becomes ready or leaves ready, and with +trace each entry taken
  task watch_banks();
    int ready_seen = 0;
    int left_seen = 0;
    bit trace = $test$plusargs("trace");
    forever begin
      @(posedge env.ctl.clk);
      while (ready_seen < tb_bank_log::slot.size()) begin
        $display("[%0d] bank of slot %0d ready", tb_bank_log::cycle[ready_seen],
                 tb_bank_log::slot[ready_seen]);
        ready_seen++;
      end
      while (left_seen < tb_bank_log::left_slot.size()) begin
        $display("[%0d] bank of slot %0d left ready", tb_bank_log::left_cycle[left_seen],
                 tb_bank_log::left_slot[left_seen]);
        left_seen++;
      end
      if (trace && env.est_vif.tvalid && env.est_vif.tready && env.est_vif.tlast) begin
        $display("[%0d] entry slot %0d alloc %0d index %0d%0s ends", env.state.cycle(),
                 env.est_vif.tuser[7:0], env.est_vif.tuser[15:12], env.est_vif.tuser[24:16],
                 env.est_vif.tuser[25] ? " (covariance)" : "");
      end
    end
  endtask

  // Read IRQ_STATUS, which the model compares, and check irq in the cycle after the read
  task read_irq(output logic [31:0] value);
    longint at;
    env.axil.read_check(REG_IRQ_STATUS, value);
    at = env.axil.last_read_cycle + 1;
    env.state.wait_until(at + 1);
    env.state.check(irq_level.exists(at) && irq_level[at] == |(value[IRQ_W-1:0] & irq_enable[IRQ_W-1:0]),
                    $sformatf("irq %0d in cycle %0d, IRQ_STATUS 0x%03h in cycle %0d",
                              irq_level.exists(at) ? int'(irq_level[at]) : -1, at,
                              value[IRQ_W-1:0], at - 1));
    irq_reads++;
  endtask

  // Read the status, and now and then clear it, while the next boundary is far enough away
  task poke_registers();
    logic [31:0] value;
    if (env.strobe.next_boundary() - env.state.cycle() < 200) return;
    read_irq(value);
    if ($urandom_range(3) == 0) begin
      env.axil.write_check(REG_IRQ_STATUS, irq_enable);
      irq_clears++;
    end
    if ($urandom_range(1) == 0) begin
      env.axil.read_check(REG_CTR_BASE + 12'(4 * $urandom_range(NCTR - 1)), value);
    end
  endtask

  // Plan the traffic of the slot that has just begun
  task start_slot(int n);
    tb_slot_rec rec = env.sb.current();
    tb_granule list[$];
    int plan = draw_est_plan();
    bit with_res = $urandom_range(99) < re_pct;
    int tag = rec.slot_num;
    int epoch = env.epoch;

    stim.make_granules(cfg, tag, epoch, list);
    est_plans[plan]++;
    if (with_res) re_slots++;
    $display("[%0d] boundary %0d: slot %0d, estimates %0s, %0s", env.state.cycle(), n, tag,
             (plan == EST_COMPLETE) ? "complete" : (plan == EST_PARTIAL) ? "partial" :
             (plan == EST_LATE) ? "late" : "none", with_res ? "with a symbol" : "no REs");
    in_flight++;
    fork
      begin
        automatic tb_granule own[$] = list;
        automatic int own_tag = tag;
        automatic int own_epoch = epoch;
        automatic int own_plan = plan;
        automatic bit own_res = with_res;
        fork
          send_est(own_tag, own_epoch, own_plan, own);
          if (own_res) send_symbol(own_tag, own_epoch, own);
        join
        in_flight--;
      end
    join_none
  endtask

  // Plan the boundary after this one
  task plan_next(int n);
    int step = draw_step();
    int gap = draw_gap();
    int next = (numbers[$] + step) % 256;
    if (step > 1) skips++;
    if (next < numbers[$]) wraps++;
    env.strobe.planned.push_back(next);
    if (gap > 0) env.strobe.boundary_in(gap);
    $display("[%0d] next boundary: slot %0d (step %0d) in %0s", env.state.cycle(), next, step,
             (gap > 0) ? $sformatf("%0d cycles", gap) : "a whole slot");
  endtask

  virtual task run();
    logic [31:0] value;
    longint first_index;

    cfg = walk_cfg();
    setup();

    // Leave to the model whether a waiting RE meets its deadline
    env.sb.late_open = 1'b1;
    env.axil.write_check(REG_IRQ_ENABLE, irq_enable);
    env.configure(cfg);
    env.axil.read_check(REG_ESTIMATE, value);
    $display("[%0d] %s table: %0d granules, %0d covariance entries, BUDGET %0d, ESTIMATE %0d, symbol %0d cycles, slot %0d cycles",
             env.state.cycle(), mode, cfg.list_total() - cfg.cov_total(), cfg.cov_total(),
             cfg.budget, value[19:0], sym_cycles, slot_cycles);
    fork
      watch_irq();
      watch_banks();
    join_none

    // Walk the slot numbers
    env.strobe.start(first_slot, 20);
    for (int n = 0; n < boundaries; n++) begin
      env.wait_boundary();
      if (n == 0) first_index = env.slot_index;
      env.state.check(env.slot_index == first_index + n, $sformatf(
                      "boundary %0d seen as slot index %0d", n, env.slot_index - first_index));
      numbers.push_back(env.sb.current().slot_num);
      cycles.push_back(env.sb.current().boundary);
      if (n > 0) begin
        longint gap = cycles[$] - cycles[$-1];
        if (gap_min_seen < 0 || gap < gap_min_seen) gap_min_seen = gap;
      end
      if (n + 1 < boundaries) plan_next(n);
      start_slot(n);
      poke_registers();
    end

    // Let the strobe run on in whole slots until every RE and entry has been queued and has left
    $display("[%0d] walk done, draining with whole slots", env.state.cycle());
    while (in_flight > 0) @(posedge env.ctl.clk);
    env.drain(4 * slot_cycles);
    if ($value$plusargs("linger=%d", linger)) env.state.wait_cycles(linger);
    env.strobe.stop();
    env.state.wait_cycles(100);

    // Compare every counter and the interrupt status with the model, then clear the status
    env.model.settle(env.state.cycle());
    for (int i = 0; i < NCTR; i++) begin
      int known;
      int count = dn_m_counter(i, known);
      if (known == 0) begin
        $display("[%0d] model counts %0d for counter %0d, undecided", env.state.cycle(), count, i);
      end
    end
    env.check_counters();
    read_irq(value);
    begin
      int known;
      int want = dn_m_irq_status(known);
      env.state.check((value[IRQ_W-1:0] & known[IRQ_W-1:0]) == (want[IRQ_W-1:0] & known[IRQ_W-1:0]),
                      $sformatf("IRQ_STATUS 0x%03h, model 0x%03h under 0x%03h", value[IRQ_W-1:0],
                                want[IRQ_W-1:0], known[IRQ_W-1:0]));
      $display("[%0d] IRQ_STATUS 0x%03h, the model decides bits 0x%03h", env.state.cycle(),
               value[IRQ_W-1:0], known[IRQ_W-1:0]);
    end
    env.axil.write_check(REG_IRQ_STATUS, irq_enable);
    env.state.wait_cycles(4);
    read_irq(value);
    env.state.check(value[IRQ_W-1:0] == '0, $sformatf(
                    "IRQ_STATUS 0x%03h after the clear", value[IRQ_W-1:0]));

    $display("[%0d] %0d boundaries over slots %0d to %0d: %0d skips, %0d wraps past 255, %0d numbers repeated",
             env.state.cycle(), boundaries, numbers[0], numbers[$], skips, wraps, repeats);
    $display("[%0d] gaps: %0d short, %0d within a symbol, %0d within a slot, %0d whole slots, shortest %0d cycles",
             env.state.cycle(), gap_kinds[0], gap_kinds[1], gap_kinds[2], gap_kinds[3], gap_min_seen);
    $display("[%0d] estimates: %0d complete, %0d partial, %0d late, %0d none; %0d slots with a symbol",
             env.state.cycle(), est_plans[EST_COMPLETE], est_plans[EST_PARTIAL], est_plans[EST_LATE],
             est_plans[EST_NONE], re_slots);
    $display("[%0d] %0d IRQ_STATUS reads, %0d clears", env.state.cycle(), irq_reads, irq_clears);

    // Fail a seed whose walk misses what the test is for
    env.state.check(wraps > 0 && skips > 0 && gap_kinds[0] > 0, $sformatf(
                    "the walk has %0d wraps, %0d skips and %0d short gaps, each must be above 0",
                    wraps, skips, gap_kinds[0]));
    report();
  endtask
endclass
