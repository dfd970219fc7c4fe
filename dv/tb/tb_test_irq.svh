// Interrupt sources, mask, level output and clear

class tb_test_irq extends tb_test;
  localparam logic [31:0] ALL_SOURCES = (1 << IRQ_W) - 1;
  tb_slot_cfg cfg;
  tb_granule list[$];
  int write_latency;
  int sources;

  function new(tb_env env, string name);
    super.new(env, name);
    if (!$value$plusargs("sources=%h", sources)) sources = int'(ALL_SOURCES);
  endfunction

  // Write the status register so that the write is accepted in a given cycle
  task clear_at(int bit_index, longint target);
    measure_latency();
    env.state.check(env.state.cycle() < target - write_latency, "no time left to place the clear");
    env.state.wait_until(target - write_latency);
    env.axil.write_check(REG_IRQ_STATUS, 32'(1 << bit_index), AXI_OKAY, 0);
    env.state.check(env.axil.last_write_cycle == target, $sformatf(
                    "status clear landed in cycle %0d, not %0d", env.axil.last_write_cycle, target));
  endtask

  // Measure how many cycles the slave takes to accept a write issued from an idle port
  task measure_latency();
    longint start;
    env.state.wait_cycles(4);
    start = env.state.cycle();
    env.axil.write_check(REG_IRQ_ENABLE, 32'd0, AXI_OKAY, 0);
    write_latency = int'(env.axil.last_write_cycle - start);
    env.state.wait_cycles(4);
  endtask

  task read_status(output logic [31:0] value);
    env.axil.read_check(REG_IRQ_STATUS, value);
    env.state.check(value[31:IRQ_W] == '0, $sformatf("interrupt status 0x%08h", value));
  endtask

  task wait_status(int bit_index, longint limit);
    logic [31:0] value;
    longint deadline = env.state.cycle() + limit;
    do begin
      read_status(value);
      env.state.check(env.state.cycle() < deadline, $sformatf(
                      "interrupt status bit %0d not set within %0d cycles", bit_index, limit));
    end while (!value[bit_index]);
  endtask

  task expect_irq(bit level, string what);
    env.state.wait_cycles(3);
    env.state.check(env.ctl.irq == level, $sformatf("irq %0d %s", env.ctl.irq, what));
  endtask

  // Commit a table with no carrier, which validation rejects
  task reject_commit(output longint accepted);
    env.axil.write_check(REG_SH_NRB, 32'd0);
    env.axil.write_check(REG_COMMIT, 32'd1, AXI_OKAY, 0);
    accepted = env.axil.last_write_cycle;
    env.sb.ctr[CTR_COMMIT_REJECTED]++;
    env.state.wait_until(accepted + VAL_CYCLES + 1);
    env.axil.write_check(REG_SH_NRB, cfg.nrb);
  endtask

  // Make the event of one source happen
  task trigger(int bit_index);
    longint accepted;
    tb_granule stray;
    int tag = (env.sb.current() != null) ? env.sb.current().slot_num : 0;
    case (bit_index)
      IRQ_COMMIT_APPLIED: begin
        env.write_cfg(cfg);
        env.commit(cfg);
        env.wait_boundary();
      end
      IRQ_COMMIT_REJECTED: reject_commit(accepted);
      IRQ_LATE: begin
        intake_lead = 0;
        env.sb.intake_lead = 0;
        env.axil.write_check(REG_INTAKE_LEAD, 32'd0);
        for (int p = 0; p < cfg.list_total(); p++) env.sb.plan_skip[env.slot_index+1][p] = 1'b1;
        env.sb.plan_late[env.slot_index+1][0] = 1'b1;
        env.wait_boundary();
        tag = env.sb.current().slot_num;
        stim.make_granules(cfg, tag, env.epoch, list);
        env.smp.send(stim.make_symbol(cfg, list, tag, 0, env.epoch));
      end
      IRQ_NEAR_SINGULAR: begin
        env.wait_boundary();
        tag = env.sb.current().slot_num;
        stim.make_granules(cfg, tag, env.epoch, list);

        // Zero the second column of the first granule, whose allocation has no noise
        for (int k = 0; k < env.nant; k++) begin
          list[0].h[2*(k*env.nlayer+1)]   = 0;
          list[0].h[2*(k*env.nlayer+1)+1] = 0;
        end
        foreach (list[i]) env.est.send(list[i]);
        env.smp.send(stim.make_symbol(cfg, list, tag, 0, env.epoch));
      end
      IRQ_EST_ERROR: begin
        stray = new((tag + 251) % 256, env.epoch, 1, 0);
        stim.rayleigh(stray, cfg.layers[1]);
        env.est.send(stray);
      end
      IRQ_EPOCH_MISMATCH: begin
        env.smp.send(stim.make_symbol(cfg, list, tag, 1, (env.epoch + 3) % 16));
      end
      IRQ_SHADOW_LOCKED: begin
        env.write_cfg(cfg);
        env.commit(cfg);
        env.axil.write_check(REG_SH_NRB, cfg.nrb, AXI_SLVERR);
        env.sb.ctr[CTR_SHADOW_LOCKED]++;
      end
      IRQ_UNKNOWN_SLOT: begin
        env.smp.send(stim.make_symbol(cfg, list, (tag + 100) % 256, 0, env.epoch));
      end
      default: begin
        logic [31:0] value;
        env.axil.write_check(REG_ABORT, 32'd1);
        do env.axil.read_check(REG_ABORT, value); while (value[0]);
        env.sb.ctr[CTR_ABORT_DONE]++;
      end
    endcase
  endtask

  // Raise, mask, enable and clear one source
  task check_source(int bit_index);
    logic [31:0] value;
    logic [31:0] mask = 32'(1 << bit_index);
    logic [1:0] resp;

    $display("[%0d] interrupt source %0d", env.state.cycle(), bit_index);
    env.axil.write_check(REG_IRQ_ENABLE, 32'd0);
    env.axil.write_check(REG_IRQ_STATUS, ALL_SOURCES);
    read_status(value);
    env.state.check(!value[bit_index], $sformatf(
                    "status bit %0d set before its event (0x%03h)", bit_index, value));

    // Raise it with every source masked
    trigger(bit_index);
    env.drain(400000);
    wait_status(bit_index, 4 * sym_cycles);
    expect_irq(1'b0, "with every source masked");

    // Enable only this source, then mask it again
    env.axil.write_check(REG_IRQ_ENABLE, mask);
    expect_irq(1'b1, $sformatf("with source %0d enabled and set", bit_index));
    env.axil.read_check(REG_IRQ_ENABLE, value);
    env.state.check(value == mask, $sformatf("IRQ_ENABLE reads 0x%08h", value));
    env.axil.write_check(REG_IRQ_ENABLE, 32'd0);
    expect_irq(1'b0, "after the enable was cleared");
    env.axil.write_check(REG_IRQ_ENABLE, mask);
    expect_irq(1'b1, "after the enable was set again");

    // Clear the other bits, then a write without its byte lane, then the bit itself
    env.axil.write_check(REG_IRQ_STATUS, ALL_SOURCES & ~mask);
    read_status(value);
    env.state.check(value[bit_index], $sformatf(
                    "status bit %0d cleared by a write to the other bits", bit_index));
    env.axil.write(REG_IRQ_STATUS, mask, resp, 0, ~(4'd1 << (bit_index / 8)));
    read_status(value);
    env.state.check(resp == AXI_OKAY && value[bit_index], $sformatf(
                    "status bit %0d cleared by a write without its byte lane", bit_index));
    expect_irq(1'b1, "before the clear");
    env.axil.write_check(REG_IRQ_STATUS, mask);
    read_status(value);
    env.state.check(!value[bit_index], $sformatf(
                    "status bit %0d still set after write-1-to-clear", bit_index));
    expect_irq(1'b0, "after the clear");
  endtask

  // Clear a bit in the cycle its event sets it
  task check_same_cycle(int bit_index);
    logic [31:0] value;
    longint event_cycle;
    env.axil.write_check(REG_IRQ_STATUS, ALL_SOURCES);
    if (bit_index == IRQ_COMMIT_APPLIED) begin
      env.write_cfg(cfg);
      env.commit(cfg);
      event_cycle = env.strobe.next_boundary();
      if (event_cycle < env.commit_ready) event_cycle += longint'(syms_per_slot) * sym_cycles;
      clear_at(bit_index, event_cycle);
    end else begin
      env.axil.write_check(REG_SH_NRB, 32'd0);
      env.axil.write_check(REG_COMMIT, 32'd1, AXI_OKAY, 0);
      event_cycle = env.axil.last_write_cycle + VAL_CYCLES;
      env.sb.ctr[CTR_COMMIT_REJECTED]++;
      clear_at(bit_index, event_cycle);
      env.axil.write_check(REG_SH_NRB, cfg.nrb);
    end
    read_status(value);
    env.state.check(value[bit_index], $sformatf(
                    "status bit %0d set and cleared in cycle %0d did not stay set",
                    bit_index,
                    event_cycle
                    ));
    env.axil.write_check(REG_IRQ_STATUS, 32'(1 << bit_index));
    read_status(value);
    env.state.check(!value[bit_index], $sformatf("status bit %0d not cleared", bit_index));
    $display("[%0d] source %0d set and cleared in cycle %0d stayed set", env.state.cycle(),
             bit_index, event_cycle);
  endtask

  // Release the last RE held by an abort in a set cycle X, then clear bit 8 in cycle X + offset.
  // The bit reads 1 from cycle X + 2, so it is set in cycle X + 1 and a clear there leaves it set.
  task check_abort_cycle(int offset);
    logic [31:0] value;
    longint t, last_out, clear;
    int held;
    int tag;

    // Fill the block with one symbol while the output is stopped
    if (env.active_cfg.list_total() == 0) begin
      env.configure(cfg);
      env.wait_boundary();
      env.state.wait_cycles(4);
    end
    env.axil.write_check(REG_IRQ_STATUS, ALL_SOURCES);
    tag = env.sb.current().slot_num;
    env.out_mon.ready_pct = 0;
    env.smp.send(stim.make_symbol(env.active_cfg, list, tag, 2, env.epoch));
    while (env.smp.busy > 0) @(posedge env.ctl.clk);
    env.state.wait_cycles(64);
    held = env.sb.expected.size();
    env.state.check(held > 1, $sformatf("%0d REs in the block before the abort", held));

    // Abort, then let every RE but the last leave
    env.axil.write_check(REG_ABORT, 32'd1, AXI_OKAY, 0);
    t = env.axil.last_write_cycle;
    last_out = t + longint'(env.nant / env.eq_ant_per_cycle + 1) * env.nrb_max * SC_PER_PRB + 512;
    env.out_mon.hold(env.out_mon.beats + held - 1, last_out);
    env.out_mon.ready_pct = 100;
    clear = last_out + offset;

    // The abort is still in progress while its last RE waits at the output
    env.state.wait_until(last_out - 40);
    env.axil.read_check(REG_ABORT, value);
    env.state.check(value == 32'd1 && env.out_mon.beats == env.out_mon.hold_after, $sformatf(
                    "ABORT reads 0x%08h with %0d REs out, the last still held",
                    value,
                    env.out_mon.beats - env.out_mon.hold_after + held - 1
                    ));
    read_status(value);
    env.state.check(!value[IRQ_ABORT_DONE], $sformatf(
                    "interrupt status 0x%03h while the last RE of the abort waits", value));
    clear_at(IRQ_ABORT_DONE, clear);
    env.state.check(
        env.out_mon.beats == env.out_mon.hold_after + 1 && env.out_mon.last_cycle == last_out,
        $sformatf(
        "last RE held by the abort left in cycle %0d, aimed at %0d", env.out_mon.last_cycle, last_out
        ));
    env.out_mon.hold(-1, 0);
    read_status(value);
    env.state.check(value[IRQ_ABORT_DONE] == (offset <= 1), $sformatf(
                    "interrupt status 0x%03h after a clear in cycle %0d, last RE out in cycle %0d",
                    value,
                    clear,
                    last_out
                    ));
    do env.axil.read_check(REG_ABORT, value); while (value[0]);
    env.sb.ctr[CTR_ABORT_DONE]++;
    env.axil.write_check(REG_IRQ_STATUS, ALL_SOURCES);
    $display("[%0d] last RE out in cycle %0d, bit 8 cleared in cycle %0d: %0s", env.state.cycle(),
             last_out, clear, offset <= 1 ? "stayed set" : "cleared");
  endtask

  virtual task run();
    int order[IRQ_W] = '{
        IRQ_COMMIT_APPLIED,
        IRQ_COMMIT_REJECTED,
        IRQ_NEAR_SINGULAR,
        IRQ_EST_ERROR,
        IRQ_EPOCH_MISMATCH,
        IRQ_SHADOW_LOCKED,
        IRQ_UNKNOWN_SLOT,
        IRQ_ABORT_DONE,
        IRQ_LATE
    };

    // One allocation with no noise for the near-singular granule, one regular
    cfg = base_cfg();
    cfg.set_alloc(0, 2, 1, 0, 4, 0, all_antennas());
    cfg.set_alloc(1, layers, 2, 4, env.nrb_max - 4, stim.noise_for(snr_db), all_antennas());
    setup();
    env.strobe.start(first_slot, 20);

    foreach (order[i]) begin
      if (!sources[order[i]]) continue;
      check_source(order[i]);
      if (order[i] == IRQ_COMMIT_APPLIED || order[i] == IRQ_COMMIT_REJECTED) begin
        check_same_cycle(order[i]);
      end
      if (order[i] == IRQ_ABORT_DONE && $test$plusargs("abort_cycle")) begin
        check_abort_cycle(2);
        check_abort_cycle(1);
      end
    end
    env.drain(400000);
    env.check_counters();
    report();
  endtask
endclass
