// Counter reads around their event cycles

class tb_test_counter extends tb_test;
  tb_slot_cfg cfg;
  string mode;
  int read_latency;
  int write_latency;

  function new(tb_env env, string name);
    super.new(env, name);
    if (!$value$plusargs("mode=%s", mode)) mode = "read";
  endfunction

  // Measure how many cycles the slave takes to accept a request issued from an idle port
  task measure_latency();
    logic [31:0] value;
    longint start;
    env.state.wait_cycles(4);
    start = env.state.cycle();
    env.axil.write_check(REG_IRQ_ENABLE, 32'd0, AXI_OKAY, 0);
    write_latency = int'(env.axil.last_write_cycle - start);
    env.state.wait_cycles(4);
    start = env.state.cycle();
    env.axil.read_check(REG_IRQ_ENABLE, value);
    read_latency = int'(env.axil.last_read_cycle - start);
    env.state.wait_cycles(4);
    $display("[%0d] register port accepts a write after %0d cycles and a read after %0d",
             env.state.cycle(), write_latency, read_latency);
  endtask

  // Write so that the write is accepted in a given cycle
  task write_at(logic [11:0] addr, logic [31:0] data, logic [1:0] expect_resp, longint target);
    env.state.check(env.state.cycle() <= target - write_latency, $sformatf(
                    "no time left to place the write of 0x%03h in cycle %0d", addr, target));
    env.state.wait_until(target - write_latency);
    env.axil.write_check(addr, data, expect_resp, 0);
    env.state.check(env.axil.last_write_cycle == target, $sformatf(
                    "write of 0x%03h landed in cycle %0d, not %0d",
                    addr,
                    env.axil.last_write_cycle,
                    target
                    ));
  endtask

  // Read a counter in a given cycle and compare it with the interface and the model
  task read_at(int index, longint target, longint expected, string what);
    logic [31:0] value;
    int addr = int'(REG_CTR_BASE) + 4 * index;
    env.state.check(env.state.cycle() <= target - read_latency, $sformatf(
                    "no time left to read counter %0d in cycle %0d", index, target));
    env.state.wait_until(target - read_latency);
    env.axil.read_check(REG_CTR_BASE + 12'(4 * index), value);
    env.state.check(env.axil.last_read_cycle == target, $sformatf(
                    "read of counter %0d landed in cycle %0d, not %0d",
                    index,
                    env.axil.last_read_cycle,
                    target
                    ));
    env.state.check(value == 32'(expected), $sformatf(
                    "counter %0d reads %0d in cycle %0d (%s), expected %0d",
                    index,
                    value,
                    target,
                    what,
                    expected
                    ));
    env.state.check(env.model.read_known[addr] == -1, $sformatf(
                    "model leaves counter %0d open in cycle %0d", index, target));
    $display("[%0d] counter %0d reads %0d in cycle %0d, %s", env.state.cycle(), index, value,
             target, what);
  endtask

  // Commit a table with no carrier, which validation rejects in cycle t + V
  task reject_commit(output longint accepted);
    env.axil.write_check(REG_SH_NRB, 32'd0);
    env.commit(cfg);
    env.state.check(env.commit_code != VAL_OK, "commit of a table with no carrier was not rejected");
    accepted = env.axil.last_write_cycle;
  endtask

  // Refuse a shadow write in cycle w and read counter 12 in cycle w + 1 + offset, then read
  // counter 14 in cycle t + V + offset of the rejection that held the lock
  task check_locked(int offset);
    longint t;
    longint w;
    longint refused = env.sb.ctr[CTR_SHADOW_LOCKED];
    longint rejected = env.sb.ctr[CTR_COMMIT_REJECTED];

    reject_commit(t);
    w = env.state.cycle() + 20;
    fork
      write_at(REG_SH_BUDGET, cfg.budget, AXI_SLVERR, w);
      read_at(CTR_SHADOW_LOCKED, w + 1 + offset, refused + (offset >= 2),
              $sformatf("e + %0d of a write refused in %0d", offset, w));
    join
    env.sb.ctr[CTR_SHADOW_LOCKED]++;
    read_at(CTR_COMMIT_REJECTED, t + VAL_CYCLES + offset, rejected + (offset >= 2),
            $sformatf("e + %0d of a commit written in %0d", offset, t));
    env.state.wait_until(t + VAL_CYCLES + 1);
    env.axil.write_check(REG_SH_NRB, cfg.nrb);
  endtask

  // Apply a commit at a boundary b and read counter 13 in cycle b + 1 + offset
  task check_applied(int offset);
    longint b;
    longint applied = env.sb.ctr[CTR_COMMIT_APPLIED];

    env.write_cfg(cfg);
    env.commit(cfg);
    b = env.strobe.next_boundary();
    if (b < env.commit_ready) b += longint'(syms_per_slot) * sym_cycles;
    read_at(CTR_COMMIT_APPLIED, b + 1 + offset, applied + (offset >= 2),
            $sformatf("e + %0d of the boundary in %0d", offset, b));
    env.state.check(env.sb.ctr[CTR_COMMIT_APPLIED] == applied + 1, $sformatf(
                    "boundary in cycle %0d did not apply the commit", b));
  endtask

  // Clear the counters in cycle e + offset of a rejection. A clear in e keeps the event, a clear
  // in e + 1 drops it, and a read in the cycle after the clear still shows the counts before it.
  // The clear leaves the interrupt status as the rejection set it.
  task check_clear(int offset);
    longint t;
    longint w;
    longint rejected = env.sb.ctr[CTR_COMMIT_REJECTED];
    logic [31:0] status;
    int status_known;

    // Empty the interrupt status, so that the rejection sets the only bit
    env.axil.write_check(REG_IRQ_STATUS, 32'((1 << IRQ_W) - 1));
    reject_commit(t);
    w = t + VAL_CYCLES + offset;
    fork
      write_at(REG_CTR_CLEAR, 32'd1, AXI_OKAY, w);
      if (offset == 0) begin
        read_at(CTR_COMMIT_REJECTED, w + 2, 1, "w + 2 of a clear in the event cycle");
      end else begin
        read_at(CTR_COMMIT_REJECTED, w + 1, rejected + 1, "w + 1 of a clear in e + 1");
        read_at(CTR_COMMIT_REJECTED, w + 3, 0, "w + 3 of a clear in e + 1");
      end
    join

    // Read the status after the clear and hold it to the model and to the rejection bit
    env.axil.read_check(REG_IRQ_STATUS, status);
    status_known = env.model.read_known[int'(REG_IRQ_STATUS)];
    env.state.check(status_known[IRQ_COMMIT_REJECTED] && status == 32'(1 << IRQ_COMMIT_REJECTED),
                    $sformatf(
                    "interrupt status 0x%03h in cycle %0d after a counter clear in %0d, expected 0x%03h",
                    status,
                    env.axil.last_read_cycle,
                    w,
                    1 << IRQ_COMMIT_REJECTED
                    ));
    $display("[%0d] interrupt status 0x%03h in cycle %0d, after a counter clear in cycle %0d",
             env.state.cycle(), status, env.axil.last_read_cycle, w);
    env.sb.clear_counters();
    if (offset == 0) env.sb.ctr[CTR_COMMIT_REJECTED] = 1;
    env.axil.write_check(REG_SH_NRB, cfg.nrb);
  endtask

  task run_read();
    cfg = base_cfg();
    setup();
    env.strobe.start(first_slot, 20);
    env.wait_boundary();
    measure_latency();
    for (int offset = 0; offset < 4; offset++) begin
      check_locked(offset);
      check_applied(offset);
    end
    check_clear(0);
    check_clear(1);

    // Stop the boundaries, so that no count changes while the counters are read
    env.strobe.stop();
    env.state.wait_cycles(100);
  endtask

  // Fill the banks of two slots with no RE to take them, then skip a slot number so that one
  // boundary expires both banks
  task run_expiry();
    tb_granule list[$];
    logic [31:0] prior;
    longint b;
    int tags[2];

    cfg = base_cfg();
    cfg.set_alloc(0, layers, 2, 0, 4, stim.noise_for(snr_db), all_antennas());
    setup();
    env.configure(cfg);
    measure_latency();
    env.strobe.start(first_slot, 20);
    for (int n = 0; n < 2; n++) begin
      env.wait_boundary();
      tags[n] = env.sb.current().slot_num;
      stim.make_granules(cfg, tags[n], env.epoch, list);
      foreach (list[i]) env.est.send(list[i]);
      while (env.est.busy > 0) @(posedge env.ctl.clk);
      $display("[%0d] slot %0d: %0d granules sent", env.state.cycle(), tags[n], list.size());
    end
    env.state.check(env.est_mon.granules == 2 * cfg.list_total(), $sformatf(
                    "%0d granules taken, expected %0d", env.est_mon.granules, 2 * cfg.list_total()));
    env.model.settle(env.state.cycle());

    // The bank of the second slot must be ready well before the boundary
    b = env.strobe.next_boundary();
    env.state.check(b - env.state.cycle() > 2 * dn_m_estimate(), $sformatf(
                    "boundary in cycle %0d leaves too little time for the weights (estimate %0d)",
                    b,
                    dn_m_estimate()
                    ));
    env.state.wait_until(b - 100);
    foreach (tags[n]) begin
      env.state.check(
          tb_bank_log::ready_cycle(tags[n], 0) >= 0 && tb_bank_log::left_cycle_of(tags[n], 0) < 0,
          $sformatf("bank of slot %0d is not ready ahead of the boundary", tags[n]));
      $display("[%0d] bank of slot %0d ready from cycle %0d", env.state.cycle(), tags[n],
               tb_bank_log::ready_cycle(tags[n], 0));
    end
    env.strobe.skip = 1;
    env.axil.read_check(REG_CTR_BASE + 12'(4 * CTR_BANK_EXPIRED), prior);
    read_at(CTR_BANK_EXPIRED, b + 1, prior, "e of a boundary that expires two banks");
    read_at(CTR_BANK_EXPIRED, b + 3, prior + 1, "e + 2 of a boundary that expires two banks");
    env.strobe.stop();
    env.state.check(env.sb.current().slot_num == (tags[1] + 2) % 256, $sformatf(
                    "boundary named slot %0d, expected %0d",
                    env.sb.current().slot_num,
                    (tags[1] + 2) % 256
                    ));
    env.state.wait_cycles(200);

    // Both banks leave ready at the boundary, checked inside the block
    foreach (tags[n]) begin
      longint left = tb_bank_log::left_cycle_of(tags[n], 0);
      env.state.check(left > b && left <= b + 4, $sformatf(
                      "bank of slot %0d left ready in cycle %0d, boundary in %0d", tags[n], left, b));
      $display("[%0d] bank of slot %0d freed in cycle %0d", env.state.cycle(), tags[n], left);
    end
    read_at(CTR_BANK_EXPIRED, env.state.cycle() + 10, prior + 1,
            $sformatf("after slot %0d expired the banks of slots %0d and %0d",
                      env.sb.current().slot_num, tags[0], tags[1]));
  endtask

  virtual task run();
    case (mode)
      "read": run_read();
      "expiry": run_expiry();
      default: env.state.check(1'b0, $sformatf("unknown counter test mode %s", mode));
    endcase
    env.drain();
    env.check_counters();
    report();
  endtask
endclass
