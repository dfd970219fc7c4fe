// Random tables committed at random cycles under traffic

class tb_test_reconfig extends tb_test_traffic;
  int nrb_min;
  int cut_pct;
  int placed  [4];

  function new(tb_env env, string name);
    super.new(env, name);
    if (!$value$plusargs("nrb_min=%d", nrb_min)) nrb_min = env.nrb_max / 2;
    if (!$value$plusargs("cut_pct=%d", cut_pct)) cut_pct = 20;
  endfunction

  function int random_nrb();
    return nrb_min + $urandom_range(env.nrb_max - nrb_min);
  endfunction

  // Aim at the boundary cycle, the cycle before it, the end of validation or anywhere
  function longint pick_target(int kind);
    longint earliest = env.state.cycle() + 1000;
    longint slot_cycles = longint'(syms_per_slot) * sym_cycles;
    longint boundary = env.strobe.next_boundary();
    while (boundary - VAL_CYCLES < earliest) boundary += slot_cycles;
    case (kind)
      0: return boundary;
      1: return boundary - 1;
      2: return boundary - VAL_CYCLES + $urandom_range(1);
      default: return earliest + $urandom_range(int'(slot_cycles));
    endcase
  endfunction

  task commit_loop();
    int n = 0;
    while (traffic_on) begin
      tb_slot_cfg cfg;
      int kind = n % 4;
      longint target;

      // Wait until the shadow copy takes writes again
      while (env.commit_pending || env.state.cycle() <= env.commit_ready + 1) begin
        @(posedge env.ctl.clk);
      end
      if (!traffic_on) break;

      cfg = random_cfg(random_nrb());
      if ($urandom_range(99) < cut_pct) cfg.budget = sym_cycles / (2 + $urandom_range(6));
      target = pick_target(kind);
      $display("[%0d] commit %0d (kind %0d) placed in cycle %0d, next boundary %0d",
               env.state.cycle(), n, kind, target, env.strobe.next_boundary());
      show_cfg(cfg);
      commit_in_cycle(cfg, target);
      placed[kind]++;
      env.check_commit_status();
      n++;
    end
  endtask

  virtual task run();
    tb_slot_cfg first = base_cfg();
    first.set_alloc(0, 1, 2, 0, env.nrb_max, stim.noise_for(snr_db), all_antennas());

    // Without a lead given, close intakes only at the late release
    if (!$test$plusargs("lead=")) intake_lead = 0;
    setup();
    env.configure(first);
    env.strobe.start(first_slot, 20);
    traffic_on = 1'b1;
    fork
      traffic(slots, syms_per_slot);
      commit_loop();
    join
    env.drain(400000);
    env.check_counters();
    check_accounting();
    env.state.check(placed[0] > 0 && placed[1] > 0,
                    "no commit placed at or just before a boundary");
    $display("[%0d] %0d commits applied, %0d rejected, placed %0d at the boundary, %0d one before",
             env.state.cycle(), env.commits_applied, env.commits_rejected, placed[0], placed[1]);
    $display("[%0d] REs equalized with another epoch's weights: %0d", env.state.cycle(),
             env.sb.other_epoch);
    report();
  endtask
endclass
