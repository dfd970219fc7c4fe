// Commits and shadow writes placed around the boundary and the end of validation

class tb_test_commit extends tb_test;
  localparam logic [31:0] ALL_SOURCES = (1 << IRQ_W) - 1;
  localparam logic [11:0] REG_LOCKED_COUNT = REG_CTR_BASE + 12'(4 * CTR_SHADOW_LOCKED);
  localparam logic [11:0] REG_SH_PRB_COUNT_1 = REG_SH_DESC_BASE + 12'(16 + 4);
  bit after_boundary;
  string mode;

  function new(tb_env env, string name);
    super.new(env, name);
    after_boundary = $test$plusargs("commit_after_boundary");
    if (!$value$plusargs("mode=%s", mode)) mode = "boundary";
  endfunction

  function tb_slot_cfg cfg_a();
    tb_slot_cfg cfg = base_cfg();
    cfg.set_alloc(0, 1, 2, 0, env.nrb_max / 2, stim.noise_for(snr_db), all_antennas());
    cfg.set_alloc(1, 2, 2, env.nrb_max / 2, env.nrb_max - env.nrb_max / 2, stim.noise_for(snr_db),
                  all_antennas());
    return cfg;
  endfunction

  function tb_slot_cfg cfg_b();
    tb_slot_cfg cfg = base_cfg();
    cfg.out_shift = 11;
    cfg.set_alloc(0, 2, 4, 2, env.nrb_max - 5, stim.noise_for(snr_db - 3.0), all_antennas());
    return cfg;
  endfunction

  // Write a new shadow copy and commit it so that its write lands at a set cycle
  task commit_at(tb_slot_cfg cfg, longint target);
    longint start;
    longint latency;
    env.write_cfg(cfg);

    // Measure how many cycles the slave takes to accept a write issued now
    start = env.state.cycle();
    env.axil.write_check(REG_SH_OUT_SHIFT, cfg.out_shift, AXI_OKAY, 0);
    latency = env.axil.last_write_cycle - start;
    env.state.check(env.state.cycle() < target - latency, "no time left to place the commit");
    env.state.wait_until(target - latency);
    env.commit(cfg, 0);
    env.state.check(env.axil.last_write_cycle == target, $sformatf(
                    "commit landed in cycle %0d, not %0d", env.axil.last_write_cycle, target));
  endtask

  // Read COMMIT_STATUS and compare state, code and the allocation index of the last rejection
  task expect_status(int state_code, int code, string what);
    logic [31:0] status;
    bit match;
    env.axil.read_check(REG_COMMIT_STATUS, status);
    match = status[1:0] == 2'(state_code) && status[7:4] == 4'(code) &&
        status[11:8] == 4'(env.reject_alloc) && status[16];
    env.state.check(match, $sformatf(
                    "%s: COMMIT_STATUS 0x%08h, expected state %0d code %0d allocation %0d",
                    what,
                    status,
                    state_code,
                    code,
                    env.reject_alloc
                    ));
  endtask

  // Read counter 12 and interrupt status bit 6 against the refusals so far
  task expect_refusals(int unsigned count_before, int refused, string what);
    logic [31:0] value;
    env.axil.read_check(REG_LOCKED_COUNT, value);
    env.state.check(value == count_before + refused, $sformatf(
                    "%s: counter 12 is %0d, expected %0d", what, value, count_before + refused));
    env.axil.read_check(REG_IRQ_STATUS, value);
    env.state.check(
        value[IRQ_SHADOW_LOCKED] == (refused > 0), $sformatf(
        "%s: interrupt status 0x%03h, bit 6 expected %0d", what, value[IRQ_W-1:0], refused > 0));
  endtask

  // Clear the interrupt status and return counter 12
  task start_round(output int unsigned count_before);
    logic [31:0] value;
    env.axil.write_check(REG_IRQ_STATUS, ALL_SOURCES);
    env.axil.read_check(REG_LOCKED_COUNT, value);
    count_before = value;
  endtask

  // Commit the shadow copy with no carrier, which validation rejects with code 1
  task reject_commit(output longint accepted);
    env.commit(env.active_cfg);
    accepted = env.axil.last_write_cycle;
    env.state.check(env.commit_code == VAL_ILLEGAL_FIELD && env.commit_alloc == 0, $sformatf(
                    "model gives code %0d allocation %0d for NRB 0, expected code 1",
                    env.commit_code,
                    env.commit_alloc
                    ));
  endtask

  // Shadow write in cycle t + V + offset of a rejected commit
  task reject_shadow_probe(logic [11:0] addr, logic [31:0] value, int offset);
    logic [11:0] addrs[$] = '{addr};
    logic [31:0] data[$] = '{value};
    logic [1:0] resp[$];
    logic [31:0] old_value;
    logic [31:0] new_value;
    int unsigned count_before;
    longint t;
    bit refused = offset < 0;
    string what = $sformatf(
        "shadow write 0x%03h in t + V %0s%0d",
        addr,
        offset < 0 ? "- " : "+ ",
        offset < 0 ? -offset : offset
    );

    start_round(count_before);
    env.axil.read_check(addr, old_value);
    reject_commit(t);
    env.axil.write_run(addrs, data, t + VAL_CYCLES + offset, resp);
    $display("[%0d] %s, cycle %0d: bresp %0d", env.state.cycle(), what, t + VAL_CYCLES + offset,
             resp[0]);
    env.state.check(resp[0] == (refused ? AXI_SLVERR : AXI_OKAY), $sformatf(
                    "%s: bresp %0d, expected %0d", what, resp[0], refused ? AXI_SLVERR : AXI_OKAY));
    if (refused) env.sb.ctr[CTR_SHADOW_LOCKED]++;

    // Read back once counter 12 shows the refusal, from cycle w + 3
    env.state.wait_until(t + VAL_CYCLES + offset + 3);
    env.axil.read_check(addr, new_value);
    env.state.check(
        new_value == (refused ? old_value : value), $sformatf(
        "%s: reads 0x%08h, expected 0x%08h", what, new_value, refused ? old_value : value));
    expect_status(COMMIT_IDLE, VAL_ILLEGAL_FIELD, what);
    expect_refusals(count_before, int'(refused), what);
    env.axil.write_check(addr, old_value);
  endtask

  // COMMIT writes in cycles t + V - 1 and t + V of a rejected commit, and a shadow write in the
  // cycle after, which meets the new commit. A COMMIT in t + V + 1 of that one starts a third.
  task reject_commit_probe();
    logic [11:0] addrs[$] = '{REG_COMMIT, REG_COMMIT, REG_SH_DET_FLOOR};
    logic [31:0] data[$] = '{32'd1, 32'd1, 32'd100};
    logic [1:0] resp[$];
    int unsigned count_before;
    longint t;

    start_round(count_before);
    reject_commit(t);
    env.axil.write_run(addrs, data, t + VAL_CYCLES - 1, resp);
    $display("[%0d] COMMIT in t + V - 1 and t + V, shadow write in t + V + 1: bresp %0d %0d %0d",
             env.state.cycle(), resp[0], resp[1], resp[2]);
    env.state.check(resp[0] == AXI_SLVERR, $sformatf(
                    "COMMIT in t + V - 1: bresp %0d, expected SLVERR", resp[0]));
    env.state.check(resp[1] == AXI_OKAY, $sformatf(
                    "COMMIT in t + V: bresp %0d, expected OKAY", resp[1]));
    env.state.check(
        resp[2] == AXI_SLVERR, $sformatf(
        "shadow write in t + V + 1 after a new commit: bresp %0d, expected SLVERR", resp[2]));
    env.sb.ctr[CTR_SHADOW_LOCKED]++;
    env.note_commit(env.active_cfg, t + VAL_CYCLES);
    env.state.check(env.commit_code == VAL_ILLEGAL_FIELD, $sformatf(
                    "model gives code %0d to the commit of cycle t + V", env.commit_code));

    // The new commit validates from t + V + 1 and shows the last result meanwhile
    env.state.wait_until(t + VAL_CYCLES + 4);
    expect_status(1, VAL_ILLEGAL_FIELD, "commit accepted in t + V");
    expect_refusals(count_before, 1, "commit accepted in t + V");

    // A COMMIT in t + V + 1 of that rejected commit is accepted
    t += VAL_CYCLES;
    addrs = '{REG_COMMIT};
    data  = '{32'd1};
    env.axil.write_run(addrs, data, t + VAL_CYCLES + 1, resp);
    $display("[%0d] COMMIT in t + V + 1: bresp %0d", env.state.cycle(), resp[0]);
    env.state.check(resp[0] == AXI_OKAY, $sformatf(
                    "COMMIT in t + V + 1: bresp %0d, expected OKAY", resp[0]));
    env.note_commit(env.active_cfg, t + VAL_CYCLES + 1);
    expect_status(1, VAL_ILLEGAL_FIELD, "commit accepted in t + V + 1");
    env.state.wait_until(t + 2 * VAL_CYCLES + 2);
    expect_status(COMMIT_IDLE, VAL_ILLEGAL_FIELD, "commit accepted in t + V + 1, after its result");
    expect_refusals(count_before, 1, "commit accepted in t + V + 1");
  endtask

  // A clean commit keeps the lock from t + V - 1 through its boundary cycle b. A shadow write or
  // COMMIT in b + 1 is accepted.
  task clean_probe(tb_slot_cfg cfg, logic [11:0] addr, logic [31:0] value);
    logic [11:0] addrs[$] = '{addr, addr, addr};
    logic [31:0] data[$] = '{value, value, value};
    logic [1:0] resp[$];
    logic [31:0] old_value;
    logic [31:0] new_value;
    int unsigned count_before;
    int refused;
    int applied = env.commits_applied;
    longint t;
    longint b;
    bit shadow = addr != REG_COMMIT;
    string what = shadow ? $sformatf("shadow write 0x%03h", addr) : "COMMIT";

    start_round(count_before);
    env.axil.read_check(REG_SH_DET_FLOOR, old_value);
    env.commit(cfg);
    t = env.axil.last_write_cycle;
    env.state.check(env.commit_code == VAL_OK, $sformatf(
                    "model rejects the clean table with code %0d", env.commit_code));
    if (env.strobe.running) b = env.strobe.next_boundary();
    else begin
      env.strobe.start(first_slot, int'(t + VAL_CYCLES + 40 - env.state.cycle()));
      b = env.strobe.next_boundary();
    end
    env.state.check(b > t + VAL_CYCLES + 10, $sformatf(
                    "boundary in cycle %0d too close to cycle t + V = %0d", b, t + VAL_CYCLES));

    // Around the result
    env.axil.write_run(addrs, data, t + VAL_CYCLES - 1, resp);
    $display("[%0d] %s in t + V - 1, t + V and t + V + 1 of a clean commit: bresp %0d %0d %0d",
             env.state.cycle(), what, resp[0], resp[1], resp[2]);
    foreach (resp[i]) begin
      env.state.check(
          resp[i] == AXI_SLVERR, $sformatf(
          "%s in t + V %0d of a clean commit: bresp %0d, expected SLVERR", what, i - 1, resp[i]));
    end
    refused = shadow ? 3 : 0;
    env.state.wait_until(t + VAL_CYCLES + 4);
    expect_status(COMMIT_PENDING, VAL_OK, $sformatf("%s while pending", what));
    expect_refusals(count_before, refused, $sformatf("%s while pending", what));

    // Around the boundary that applies it
    addrs = '{addr, addr};
    data  = '{value, value};
    env.axil.write_run(addrs, data, b, resp);
    $display("[%0d] %s in b and b + 1 of the applying boundary: bresp %0d %0d", env.state.cycle(),
             what, resp[0], resp[1]);
    env.state.check(resp[0] == AXI_SLVERR, $sformatf(
                    "%s in the applying boundary cycle: bresp %0d, expected SLVERR", what, resp[0]
                    ));
    env.state.check(
        resp[1] == AXI_OKAY, $sformatf(
        "%s in the cycle after the applying boundary: bresp %0d, expected OKAY", what, resp[1]));
    env.state.check(env.commits_applied == applied + 1 && !env.commit_pending,
                    "the boundary applied no commit");
    if (shadow) begin
      refused += 1;
      env.sb.ctr[CTR_SHADOW_LOCKED] += refused;
      env.axil.read_check(addr, new_value);
      env.state.check(new_value == value, $sformatf(
                      "%s in b + 1: reads 0x%08h, expected 0x%08h", what, new_value, value));
      env.axil.write_check(addr, old_value);
    end else begin
      env.note_commit(cfg, b + 1);
    end
    env.state.wait_until(b + 4);
    expect_refusals(count_before, refused, $sformatf("%s around the boundary", what));
  endtask

  // Writes placed around cycle t + V of rejected and clean commits
  task run_edge();
    tb_slot_cfg clean = base_cfg();
    int offsets[3] = '{-1, 0, 1};

    // A table with no allocation is clean and leaves the slots without traffic
    clean.budget = int'(BUDGET_RESET);
    setup();
    env.axil.write_check(REG_SH_NRB, 32'd0);
    foreach (offsets[i]) begin
      reject_shadow_probe(REG_SH_DET_FLOOR, 32'd100 + 32'(i), offsets[i]);
      reject_shadow_probe(REG_SH_PRB_COUNT_1, 32'd40 + 32'(i), offsets[i]);
    end
    reject_commit_probe();

    env.write_cfg(clean);
    clean_probe(clean, REG_SH_DET_FLOOR, 32'd100);
    clean_probe(clean, REG_COMMIT, 32'd1);
    while (env.commit_pending) env.wait_boundary();
    env.strobe.stop();
    env.drain();
    env.check_counters();
    env.state.check(env.commits_applied == 3 && env.commits_rejected == 9, $sformatf(
                    "%0d commits applied and %0d rejected, expected 3 and 9",
                    env.commits_applied,
                    env.commits_rejected
                    ));
    report();
  endtask

  virtual task run();
    tb_slot_cfg a = cfg_a();
    tb_slot_cfg b = cfg_b();
    int offsets[4] = '{0, 1, VAL_CYCLES, VAL_CYCLES - 1};
    tb_slot_cfg next;
    int expected_epoch;

    if (mode == "edge") begin
      run_edge();
      return;
    end

    // An offset of -1 lands the commit in the cycle after the boundary
    if (after_boundary) offsets = '{-1, 0, -1, 1};
    setup();
    env.configure(a);
    env.strobe.start(first_slot, 20);
    env.wait_boundary();

    // Isolate the slot senders, because wait fork in this process would also wait for the
    // drivers that the environment forked before the test began
    fork
      begin
        fork
          run_slot(env.active_cfg, 0, 1);
        join_none

        // Each commit aims at the next boundary minus an offset
        foreach (offsets[i]) begin
          longint boundary = env.strobe.next_boundary();
          next = (i % 2 == 0) ? b : a;
          expected_epoch = (offsets[i] >= VAL_CYCLES) ? (env.epoch + 1) % 16 : env.epoch;
          $display("[%0d] commit %0d cycles %0s the boundary at %0d", env.state.cycle(),
                   offsets[i] < 0 ? -offsets[i] : offsets[i], offsets[i] < 0 ? "after" : "before",
                   boundary);
          commit_at(next, boundary - offsets[i]);

          // Check the epoch of the targeted boundary, which a commit written in its own cycle has
          // already passed when commit_at returns
          env.state.wait_until(boundary + 2);
          env.state.check(env.epoch == expected_epoch, $sformatf(
                          "model epoch %0d, expected %0d", env.epoch, expected_epoch));
          fork
            run_slot(env.active_cfg, 0, 1);
          join_none
          if (env.commit_pending) begin
            env.wait_boundary();
            env.state.check(!env.commit_pending && env.epoch == (expected_epoch + 1) % 16,
                            $sformatf(
                            "commit of cycle %0d not applied at the boundary after %0d, epoch %0d",
                            boundary - offsets[i],
                            boundary,
                            env.epoch
                            ));
            fork
              run_slot(env.active_cfg, 0, 1);
            join_none
          end
        end
        wait fork;
      end
    join
    env.drain();
    env.check_counters();
    env.state.check(env.commits_applied == 5, $sformatf(
                    "%0d commits applied, expected 5", env.commits_applied));
    report();
  endtask
endclass
