// Storms of close slot boundaries

class tb_test_close_storm extends tb_test_slot_walk;
  localparam int PLAN_START = 0;
  localparam int PLAN_SOON = 1;
  localparam int PLAN_LATE = 2;
  localparam int PLAN_PARTIAL = 3;
  localparam int PLAN_COV_ONLY = 4;
  localparam int PLAN_NONE = 5;
  localparam int NPLAN = 6;

  localparam int KIND_IRC = 0;
  localparam int KIND_MMSE = 1;
  localparam int KIND_MIXED = 2;
  localparam int KIND_EMPTY = 3;
  localparam int KIND_HEAD = 4;
  localparam int NKIND = 5;

  int burst_pct;
  int head_pct;
  int commit_pct;
  int rest_pct;
  int fast_pct;
  int spread_max;
  bit mmse_only;

  // Tables drawn from the seed, their kinds and the final table
  tb_slot_cfg menu[$];
  int menu_kind[$];
  int head_table;
  int final_table;
  int budget_max;

  // Boundary schedule: number, planned cycle, gap to the next, and what the slot carries
  int plan_num[$];
  longint plan_cycle[$];
  int plan_gap[$];
  bit plan_quiet[$];
  bit plan_head[$];
  bit plan_rest[$];
  int plan_table[$];

  // Commits: the boundary each must apply at and its table
  int commit_at[$];
  int commit_table[$];
  longint write_need;

  // Entries waiting for the estimate input, each with its slot record
  tb_granule feed[$];
  tb_slot_rec feed_rec[$];

  // Tallies
  int bursts;
  int heads;
  int rests;
  int come_rounds;
  int gap_ones;
  int plans_seen[NPLAN];
  int kinds_applied[NKIND];
  int entries_gone;
  int symbols_sent;
  int symbols_gone;
  int commits_placed;
  tb_slot_rec final_rec;
  int final_res;

  function new(tb_env env, string name);
    super.new(env, name);
    if (!$value$plusargs("boundaries=%d", boundaries)) boundaries = 64;
    if (!$value$plusargs("burst_pct=%d", burst_pct)) burst_pct = 30;
    if (!$value$plusargs("head_pct=%d", head_pct)) head_pct = 15;
    if (!$value$plusargs("commit_pct=%d", commit_pct)) commit_pct = 20;
    if (!$value$plusargs("rest_pct=%d", rest_pct)) rest_pct = 10;
    if (!$value$plusargs("fast_pct=%d", fast_pct)) fast_pct = 20;
    if (!$value$plusargs("spread_max=%d", spread_max)) spread_max = 400;
    mmse_only = $test$plusargs("mmse_only");
    if (!$value$plusargs("re_pct=%d", re_pct)) re_pct = 50;
  endfunction

  // Place allocations one after another from PRB 0, with an occasional PRB left out between
  function int place(tb_slot_cfg c, int a, int layers, int gran_prbs, int start, int count);
    c.set_alloc(a, layers, gran_prbs, start, count, stim.noise_for(snr_db), all_antennas());
    return start + count + $urandom_range(1);
  endfunction

  function int draw_layers();
    return 1 + $urandom_range(env.nlayer - 1);
  endfunction

  function int draw_gran(int limit);
    int g;
    do g = 1 << $urandom_range(2); while (g > limit);
    return g;
  endfunction

  // IRC allocation of a given number of covariance groups
  function int place_irc(tb_slot_cfg c, int a, int start, int groups);
    int group_prbs = 4 << $urandom_range(1);
    int count = (groups - 1) * group_prbs + 1 + $urandom_range(group_prbs - 1);
    int next = place(c, a, draw_layers(), draw_gran(group_prbs), start, count);
    c.set_irc(a, group_prbs);
    return next;
  endfunction

  function tb_slot_cfg draw_table(int kind);
    tb_slot_cfg c = base_cfg();
    int next = 0;
    int groups;
    c.budget = budget;
    case (kind)
      KIND_IRC: begin
        groups = 1 + $urandom_range(2);
        if (groups > 1 && $urandom_range(1) == 0) begin
          int first = 1 + $urandom_range(groups - 2);
          next = place_irc(c, 0, next, first);
          next = place_irc(c, 1 + $urandom_range(2), next, groups - first);
        end else begin
          next = place_irc(c, $urandom_range(1), next, groups);
        end
      end
      KIND_MMSE: begin
        int count = 1 + $urandom_range(2);
        for (int a = 0; a < count; a++) begin
          next = place(c, a, draw_layers(), draw_gran(4), next, 1 + $urandom_range(7));
        end
      end
      KIND_MIXED: begin
        if ($urandom_range(1) == 0) begin
          next = place(c, 0, draw_layers(), draw_gran(4), next, 1 + $urandom_range(7));
          next = place_irc(c, 1, next, 1 + $urandom_range(1));
        end else begin
          next = place_irc(c, 0, next, 1 + $urandom_range(1));
          next = place(c, 2, draw_layers(), draw_gran(4), next, 1 + $urandom_range(7));
        end
      end
      KIND_HEAD: begin
        // Three 8-PRB groups at 1-PRB granules and every layer keep the weight path busy longest
        c.set_alloc(0, env.nlayer, 1, 0, 24, stim.noise_for(snr_db), all_antennas());
        if (!mmse_only) c.set_irc(0, 8);
        next = 24;
      end
      default: ;
    endcase
    c.nrb = next + $urandom_range(3);
    if (c.nrb < 8) c.nrb = 8;
    if (c.nrb > env.nrb_max) c.nrb = env.nrb_max;
    return c;
  endfunction

  // Validate a table with BUDGET 1 to read its cycle estimate, then give it the larger budget
  task size_table(tb_slot_cfg c);
    logic [31:0] value;
    tb_slot_cfg probe = c.copy();
    probe.budget = 1;
    env.write_cfg(probe);
    env.commit(probe, 0);
    env.check_commit_status();
    env.state.check(env.commit_code == VAL_OVER_BUDGET, $sformatf(
                    "table probe rejected with code %0d, expected %0d", env.commit_code,
                    VAL_OVER_BUDGET));
    env.axil.read_check(REG_ESTIMATE, value);

    // Give the table twice its estimate. The model takes the weights of a closed intake as ready
    // 4,096 cycles after the close, which a slot behind a busy weight path need not meet.
    if (2 * int'(value[19:0]) > c.budget) c.budget = 2 * int'(value[19:0]);
    env.state.check(c.budget <= 65535, $sformatf("cycle estimate %0d above any BUDGET", value[19:0]));
    if (c.budget > budget_max) budget_max = c.budget;
    $display("[%0d] table %0d: estimate %0d, BUDGET %0d", env.state.cycle(), menu.size(),
             value[19:0], c.budget);
  endtask

  task build_menu();
    longint start;
    int kinds[$] = '{KIND_IRC, KIND_IRC, KIND_IRC, KIND_MMSE, KIND_MMSE, KIND_MIXED, KIND_MIXED,
                     KIND_EMPTY, KIND_HEAD};
    budget_max = budget;

    // Keep IRC out of the run, so that closes reach the MMSE weight path alone
    if (mmse_only) kinds = '{KIND_MMSE, KIND_MMSE, KIND_MMSE, KIND_MMSE, KIND_MMSE, KIND_MMSE,
                             KIND_MMSE, KIND_EMPTY, KIND_HEAD};
    final_table = 0;
    foreach (kinds[i]) begin
      tb_slot_cfg c = draw_table(kinds[i]);
      if (kinds[i] != KIND_EMPTY) begin
        start = env.state.cycle();
        size_table(c);
        if (longint'(env.state.cycle() - start) > write_need) write_need = env.state.cycle() - start;
      end
      if (kinds[i] == KIND_HEAD) head_table = menu.size();
      if (kinds[i] == KIND_MIXED) final_table = menu.size();
      menu.push_back(c);
      menu_kind.push_back(kinds[i]);
      show_table(menu.size() - 1);
    end

    // Leave room for a write of the whole table at the slowest write order
    write_need = write_need - VAL_CYCLES + 200;
  endtask

  function void show_table(int t);
    tb_slot_cfg c = menu[t];
    string kind_names[NKIND] = '{"IRC", "MMSE", "mixed", "empty", "head"};
    $display("table %0d (%0s): %0d PRBs, BUDGET %0d, %0d granules, %0d covariance groups", t,
             kind_names[menu_kind[t]], c.nrb, c.budget, c.list_total() - c.cov_total(),
             c.cov_total());
    for (int a = 0; a < NALLOC; a++) begin
      if (c.enable[a]) begin
        $display("  allocation %0d: %0d layers, PRB %0d + %0d, granularity %0d%0s", a, c.layers[a],
                 c.prb_start[a], c.prb_count[a], c.gran[a],
                 c.irc[a] ? $sformatf(", IRC with %0d-PRB groups", c.cov_prbs[a]) : "");
      end
    end
  endfunction

  // Draw the step to the next number. Three steps that add up to 256 or 257 bring a number round.
  int round_steps[$];
  function int draw_storm_step();
    int pick;
    if (round_steps.size() > 0) return round_steps.pop_front();
    pick = $urandom_range(99);
    if (pick < 8) begin
      int a = $urandom_range(127, 100);
      int b = $urandom_range(127, 100);
      round_steps = '{b, 256 - a - b + $urandom_range(1)};
      come_rounds++;
      return a;
    end
    if (pick < 50) return 1;
    if (pick < 70) return $urandom_range(4, 2);
    if (pick < 80) return $urandom_range(99, 5);
    return $urandom_range(127, 100);
  endfunction

  function int draw_fast_gap();
    if ($urandom_range(2) == 0) begin
      gap_ones++;
      return 1;
    end
    return $urandom_range(20, 2);
  endfunction

  function int draw_spread_gap();
    int pick = $urandom_range(99);
    if (pick < fast_pct) return draw_fast_gap();
    if (pick < fast_pct + (100 - fast_pct) * 5 / 8) return $urandom_range(spread_max, 21);
    return $urandom_range(sym_cycles, spread_max + 1);
  endfunction

  // Add a boundary with the gap before it
  function void add_boundary(int gap_before, bit quiet, bit head);
    int num = (plan_num.size() > 0) ? (plan_num[$] + draw_storm_step()) % 256 : $urandom_range(255);
    if (plan_num.size() > 0) begin
      plan_gap.push_back(gap_before);
      plan_cycle.push_back(plan_cycle[$] + gap_before);
    end else begin
      plan_cycle.push_back(gap_before);
    end
    plan_num.push_back(num);
    plan_quiet.push_back(quiet);
    plan_head.push_back(head);
    plan_rest.push_back(1'b0);
    plan_table.push_back(-1);
  endfunction

  // Draw the whole run of boundaries, with cycles counted from the first
  function void build_schedule();
    int walk = boundaries - 4;
    add_boundary(0, 1'b0, 1'b0);
    while (plan_num.size() < walk) begin
      int pick = $urandom_range(99);

      // Force a head into the second half of a run that has none
      if (heads == 0 && plan_num.size() > walk / 2) pick = 0;
      if (pick < head_pct) begin
        // A head slot with a long weight path, then fast boundaries with no traffic. Its gap
        // after runs to the end of its estimates or cuts into them.
        int burst = $urandom_range(20, 8);
        int head_beats = menu[head_table].cov_total() * cov_beats(env.nant) +
            (menu[head_table].list_total() - menu[head_table].cov_total()) *
            est_beats(env.nant, env.nlayer);
        add_boundary(int'(write_need) + VAL_CYCLES + $urandom_range(300, 20), 1'b0, 1'b1);
        add_boundary(($urandom_range(1) == 0) ? head_beats + $urandom_range(100, 40) :
                     $urandom_range(head_beats, 1), 1'b1, 1'b0);

        // Bring a number round in the burst, with boundaries in consecutive cycles
        if (round_steps.size() == 0) begin
          int a = $urandom_range(127, 100);
          int b = $urandom_range(127, 100);
          round_steps = '{a, b, 256 - a - b + $urandom_range(1)};
          come_rounds++;
        end
        add_boundary(1, 1'b1, 1'b0);
        gap_ones++;
        for (int i = 2; i < burst; i++) add_boundary(draw_fast_gap(), 1'b1, 1'b0);
        heads++;
        bursts++;
      end else if (pick < head_pct + rest_pct) begin
        // A slot that stays long enough for its weight path, so that its REs can be equalized
        add_boundary(draw_spread_gap(), 1'b0, 1'b0);
        plan_rest[$] = 1'b1;
        add_boundary($urandom_range(2 * budget_max, budget_max), 1'b0, 1'b0);
        rests++;
      end else if (pick < head_pct + rest_pct + burst_pct) begin
        int burst = $urandom_range(20, 8);
        add_boundary(draw_spread_gap(), 1'b0, 1'b0);
        for (int i = 1; i < burst; i++) add_boundary(draw_fast_gap(), 1'b0, 1'b0);
        bursts++;
      end else begin
        int count = 1 + $urandom_range(5);
        for (int i = 0; i < count; i++) add_boundary(draw_spread_gap(), 1'b0, 1'b0);
      end
    end

    // Step round the numbers in quiet slots, so that no entry still waits for its slot to
    // begin, then leave the final slot a long quiet lead
    round_steps.delete();
    for (int i = 0; i < 3; i++) begin
      round_steps.push_back($urandom_range(100, 86));
      add_boundary(500, 1'b1, 1'b0);
    end
    add_boundary(2 * budget_max + int'(write_need) + VAL_CYCLES, 1'b0, 1'b0);
  endfunction

  // Plan the commits. The head and the final slot need their own tables, and any other
  // boundary may apply a random one if its writes fit between the commits around it.
  function void plan_commits();
    int must[$];
    int last = 0;
    foreach (plan_num[k]) if (plan_head[k]) must.push_back(k);
    must.push_back(plan_num.size() - 1);
    plan_table[0] = $urandom_range(menu.size() - 1);
    for (int k = 1; k < plan_num.size(); k++) begin
      bit mandatory = (must.size() > 0 && must[0] == k);
      bit fits = plan_cycle[k] - VAL_CYCLES - plan_cycle[last] - 1 >= write_need;
      if (mandatory) begin
        void'(must.pop_front());
      end else begin
        // Keep the next mandatory commit reachable after this one
        if (must.size() > 0 && plan_cycle[must[0]] - VAL_CYCLES - plan_cycle[k] - 1 < write_need)
          fits = 1'b0;
        if (!fits || $urandom_range(99) >= commit_pct) continue;
      end
      if (!fits) $fatal(1, "no room to commit the table of boundary %0d", k);
      commit_at.push_back(k);
      commit_table.push_back(plan_head[k] ? head_table : (k == plan_num.size() - 1) ? final_table
                             : $urandom_range(menu.size() - 1));
      plan_table[k] = commit_table[$];
      last = k;
    end
  endfunction

  // Place each commit in a cycle that lands it at its own boundary
  task run_commits(longint base);
    foreach (commit_at[i]) begin
      int k = commit_at[i];
      tb_slot_cfg c = menu[commit_table[i]];
      longint lo = base + plan_cycle[k-1] - VAL_CYCLES + 1;
      longint hi = base + plan_cycle[k] - VAL_CYCLES;
      longint target;
      longint latency;
      longint start;
      logic [31:0] value;

      // Wait for the shadow copy to take writes after the last commit applied
      while (env.commit_pending) @(posedge env.ctl.clk);
      env.state.wait_cycles(1);
      if (lo < env.state.cycle() + write_need) lo = env.state.cycle() + write_need;
      target = (lo >= hi) ? hi : lo + $urandom_range(int'(hi - lo));

      env.write_cfg(c);
      start = env.state.cycle();
      env.axil.write_check(REG_SH_OUT_SHIFT, c.out_shift, AXI_OKAY, 0);
      latency = env.axil.last_write_cycle - start;
      env.state.check(env.state.cycle() < target - latency, $sformatf(
                      "no time left to place the commit of boundary %0d in cycle %0d", k, target));
      env.state.wait_until(target - latency);
      env.commit(c, 0);
      env.state.check(env.axil.last_write_cycle == target, $sformatf(
                      "commit landed in cycle %0d, not %0d", env.axil.last_write_cycle, target));
      commits_placed++;
      $display("[%0d] table %0d committed for boundary %0d in cycle %0d", env.state.cycle(),
               commit_table[i], k, base + plan_cycle[k]);

      // Read the status while no boundary is near
      if (next_planned(base) - env.state.cycle() > 200 && $urandom_range(1) == 0) read_irq(value);
    end
  endtask

  // Cycle of the next planned boundary, or far ahead after the last one
  function longint next_planned(longint base);
    foreach (plan_cycle[k]) if (base + plan_cycle[k] > env.state.cycle()) return base + plan_cycle[k];
    return env.state.cycle() + 1000000;
  endfunction

  function bit held(tb_slot_rec rec);
    return rec == env.sb.current() || rec == env.sb.previous();
  endfunction

  // Offer queued entries one at a time while their slot is held, so that none waits on the
  // bus for a slot number that has come round
  task feed_entries();
    forever begin
      @(posedge env.ctl.clk);
      if (env.est.busy == 0 && feed.size() > 0) begin
        tb_granule g = feed.pop_front();
        tb_slot_rec rec = feed_rec.pop_front();
        if (held(rec)) env.est.send(g);
        else entries_gone++;
      end
    end
  endtask

  function int draw_plan(tb_slot_rec rec);
    int pick = $urandom_range(99);
    if (pick < 25) return PLAN_START;
    if (pick < 40) return PLAN_SOON;
    if (pick < 55) return PLAN_LATE;
    if (pick < 70) return PLAN_PARTIAL;
    if (pick < 85 && rec.ncov > 0) return PLAN_COV_ONLY;
    return PLAN_NONE;
  endfunction

  task queue_entries(tb_slot_rec rec, int plan);
    tb_granule list[$];
    int delay;
    int kept = 0;
    stim.make_granules(rec.cfg, rec.slot_num, rec.epoch, list);
    case (plan)
      PLAN_START: delay = $urandom_range(10);
      PLAN_SOON: delay = $urandom_range(300, 11);
      PLAN_LATE: delay = $urandom_range(rec.cfg.budget * 3 / 2, rec.cfg.budget / 2);
      PLAN_NONE: return;
      default: delay = $urandom_range(200);
    endcase
    env.state.wait_cycles(delay);
    if (!held(rec)) begin
      $display("[%0d] slot %0d gone before its entries were queued", env.state.cycle(),
               rec.slot_num);
      return;
    end
    foreach (list[p]) begin
      if (plan == PLAN_PARTIAL && $urandom_range(2) == 0) continue;
      if (plan == PLAN_COV_ONLY && !list[p].cov) continue;
      feed.push_back(list[p]);
      feed_rec.push_back(rec);
      kept++;
    end
    $display("[%0d] slot %0d: %0d of %0d entries queued %0d cycles after the boundary",
             env.state.cycle(), rec.slot_num, kept, list.size(), delay);
  endtask

  task queue_symbol(tb_slot_rec rec, int sym);
    tb_granule list[$];
    int delay = ($urandom_range(1) == 0) ? $urandom_range(30) : $urandom_range(sym_cycles);
    stim.make_granules(rec.cfg, rec.slot_num, rec.epoch, list);
    env.state.wait_cycles(delay);
    if (!held(rec)) begin
      symbols_gone++;
      return;
    end
    env.smp.send(stim.make_symbol(rec.cfg, list, rec.slot_num, sym, rec.epoch));
    symbols_sent++;
    $display("[%0d] slot %0d symbol %0d queued", env.state.cycle(), rec.slot_num, sym);
  endtask

  // Start the traffic of boundary k
  task start_boundary(int k, tb_slot_rec rec);
    int plan = (plan_head[k] || plan_rest[k]) ? PLAN_START : draw_plan(rec);
    bit with_res = plan_rest[k] || (!plan_quiet[k] && $urandom_range(99) < re_pct);
    if (plan_quiet[k]) plan = PLAN_NONE;
    plans_seen[plan]++;
    if (with_res) re_slots++;
    $display("[%0d] boundary %0d: slot %0d, %0d entries, plan %0d%0s%0s", env.state.cycle(), k,
             rec.slot_num, rec.nlist, plan, with_res ? ", a symbol" : "",
             plan_head[k] ? ", head" : "");
    in_flight++;
    fork
      begin
        automatic tb_slot_rec own = rec;
        automatic int own_plan = plan;
        automatic bit own_res = with_res;
        fork
          queue_entries(own, own_plan);
          if (own_res) queue_symbol(own, $urandom_range(syms_per_slot - 1));
        join
        in_flight--;
      end
    join_none
  endtask

  // Send the final slot every entry, then a symbol once they are all in
  task run_final(tb_slot_rec rec);
    tb_granule list[$];
    longint limit = env.state.cycle() + 4 * budget_max;
    stim.make_granules(rec.cfg, rec.slot_num, rec.epoch, list);
    foreach (list[p]) begin
      feed.push_back(list[p]);
      feed_rec.push_back(rec);
    end
    while ((feed.size() > 0 || env.est.busy > 0) && env.state.cycle() < limit) begin
      @(posedge env.ctl.clk);
    end
    env.state.check(feed.size() == 0 && env.est.busy == 0, $sformatf(
                    "final slot %0d: %0d entries not taken by cycle %0d", rec.slot_num,
                    feed.size() + env.est.busy, limit));
    final_res = 0;
    for (int a = 0; a < NALLOC; a++) if (rec.cfg.enable[a]) final_res += rec.cfg.prb_count[a] * SC_PER_PRB;
    env.smp.send(stim.make_symbol(rec.cfg, list, rec.slot_num, 0, rec.epoch));
    $display("[%0d] final slot %0d: %0d entries taken, a symbol of %0d covered REs queued",
             env.state.cycle(), rec.slot_num, list.size(), final_res);
  endtask

  virtual task run();
    logic [31:0] value;
    longint base;
    int handled = 0;
    longint gap_min = -1;

    setup();
    env.sb.late_open = 1'b1;
    env.axil.write_check(REG_IRQ_ENABLE, irq_enable);

    // Draw the tables and the schedule, then commit the first table
    build_menu();
    build_schedule();
    plan_commits();
    $display("[%0d] %0d boundaries, %0d commits, %0d bursts, %0d heads, first table %0d, writes need %0d cycles",
             env.state.cycle(), plan_num.size(), commit_at.size(), bursts, heads, plan_table[0],
             write_need);
    env.configure(menu[plan_table[0]]);
    fork
      watch_irq();
      watch_banks();
      feed_entries();
    join_none

    // Start the strobe with every number and gap set
    foreach (plan_num[k]) env.strobe.planned.push_back(plan_num[k]);
    foreach (plan_gap[k]) env.strobe.gaps.push_back(plan_gap[k]);
    env.strobe.start(first_slot, 20);
    base = env.state.cycle() + 20;
    fork
      run_commits(base);
    join_none

    // Follow every boundary, one cycle late at worst
    while (handled < plan_num.size()) begin
      @(posedge env.ctl.clk);
      while (handled <= env.slot_index && handled < plan_num.size()) begin
        tb_slot_rec rec = env.sb.rec_at(handled);
        env.state.check(rec != null && rec.boundary == base + plan_cycle[handled] &&
                        rec.slot_num == plan_num[handled], $sformatf(
                        "boundary %0d: expected slot %0d in cycle %0d", handled,
                        plan_num[handled], base + plan_cycle[handled]));
        if (rec == null) break;
        if (handled > 0 && plan_num[handled] < plan_num[handled-1]) wraps++;
        if (handled > 0 && (gap_min < 0 || plan_gap[handled-1] < gap_min)) gap_min = plan_gap[handled-1];
        if (plan_table[handled] >= 0) kinds_applied[menu_kind[plan_table[handled]]]++;
        if (handled == plan_num.size() - 1) begin
          env.strobe.stop();
          final_rec = rec;
        end else begin
          start_boundary(handled, rec);
        end
        handled++;
      end
    end

    // Drain through the final slot, whose every RE must leave equalized
    run_final(final_rec);
    while (in_flight > 0) @(posedge env.ctl.clk);
    env.drain(8 * budget_max);
    env.state.check(final_rec.equalized == final_res, $sformatf(
                    "final slot %0d: %0d of %0d REs equalized", final_rec.slot_num,
                    final_rec.equalized, final_res));
    env.state.wait_cycles(100);

    // Compare every counter and the interrupt status with the model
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
    end

    $display("[%0d] %0d boundaries: %0d bursts, %0d heads, %0d numbers brought round, %0d wraps, %0d gaps of 1, shortest gap %0d",
             env.state.cycle(), plan_num.size(), bursts, heads, come_rounds, wraps, gap_ones, gap_min);
    $display("[%0d] plans: %0d start, %0d soon, %0d late, %0d partial, %0d covariance only, %0d none",
             env.state.cycle(), plans_seen[PLAN_START], plans_seen[PLAN_SOON],
             plans_seen[PLAN_LATE], plans_seen[PLAN_PARTIAL], plans_seen[PLAN_COV_ONLY],
             plans_seen[PLAN_NONE]);
    $display("[%0d] tables applied: %0d IRC, %0d MMSE, %0d mixed, %0d empty, %0d head; %0d commits placed, %0d applied",
             env.state.cycle(), kinds_applied[KIND_IRC], kinds_applied[KIND_MMSE],
             kinds_applied[KIND_MIXED], kinds_applied[KIND_EMPTY], kinds_applied[KIND_HEAD],
             commits_placed, env.commits_applied);
    $display("[%0d] %0d slots held for a weight path, %0d REs equalized, %0d of them in the final slot",
             env.state.cycle(), rests, env.sb.ctr[CTR_RE_EQUALIZED], final_rec.equalized);
    $display("[%0d] %0d symbols queued, %0d slots gone before their symbol, %0d entries gone before the bus",
             env.state.cycle(), symbols_sent, symbols_gone, entries_gone);

    // Fail a seed whose run misses what the test is for
    env.state.check(bursts > 0 && heads > 0 && come_rounds > 0 && wraps > 0 && gap_min == 1,
                    $sformatf("the run has %0d bursts, %0d heads, %0d numbers brought round, %0d wraps and a shortest gap of %0d",
                              bursts, heads, come_rounds, wraps, gap_min));
    env.state.check(env.commits_applied == commits_placed + 1, $sformatf(
                    "%0d commits applied, %0d placed after the first", env.commits_applied,
                    commits_placed));
    report();
  endtask
endclass
