// Interrupt sources, mask, level output and clear

class tb_test_irq extends tb_test;
  localparam logic [31:0] ALL_SOURCES = (1 << IRQ_W) - 1;
  tb_slot_cfg cfg;
  tb_granule list[$];
  int write_latency;
  int sources;
  int past_carrier;
  bit irq_level[longint];

  function new(tb_env env, string name);
    super.new(env, name);
    if (!$value$plusargs("sources=%h", sources)) sources = int'(ALL_SOURCES);
    if (!$value$plusargs("past_carrier=%d", past_carrier)) past_carrier = 0;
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
        env.smp.send(unknown_symbol(tag, 0));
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

  // A symbol of an unknown slot tag, running past the carrier when asked
  function tb_symbol unknown_symbol(int tag, int sym);
    tb_symbol symbol = stim.make_symbol(cfg, list, (tag + 100) % 256, sym, env.epoch);
    for (int i = 0; i < past_carrier; i++) symbol.re.push_back(symbol.re[i]);
    return symbol;
  endfunction

  // End an unknown-slot symbol in the boundary cycle that applies a commit, so that its last RE
  // carries the new epoch
  task check_boundary_epoch();
    tb_symbol symbol;
    longint boundary;
    int last_re;
    int tag = env.sb.current().slot_num;

    env.write_cfg(cfg);
    env.commit(cfg);
    boundary = env.strobe.next_boundary();
    if (boundary < env.commit_ready) boundary += longint'(syms_per_slot) * sym_cycles;
    symbol = unknown_symbol(tag, 2);
    last_re = symbol.re.size() - 1;
    env.smp.hold(last_re, smp_beats(env.nant) - 1);
    env.smp_mon.watch(last_re);
    env.smp.send(symbol);
    while (!env.smp.held) @(posedge env.ctl.clk);
    env.smp.release_at = boundary;
    env.drain();
    env.state.check(env.smp_mon.watch_last == boundary, $sformatf(
                    "last unknown-slot RE ended in cycle %0d, aimed at the boundary in %0d",
                    env.smp_mon.watch_last,
                    boundary
                    ));
    $display("[%0d] unknown-slot RE ended in the boundary cycle %0d, epoch %0d from then",
             env.state.cycle(), boundary, env.epoch);
  endtask

  // REs of a symbol that the active table lets out
  function int covered(tb_symbol symbol);
    int count = 0;
    if (env.sb.lookup(symbol.slot_tag) == null) return symbol.re.size();
    foreach (symbol.re[sc]) if (env.active_cfg.alloc_of_prb(sc / SC_PER_PRB) >= 0) count++;
    return count;
  endfunction

  // Read a status bit after a clear in the event cycle of its source (the set wins) or in the
  // cycle after (the clear wins), then clear every bit
  task expect_cleared(int bit_index, longint event_cycle, int offset);
    logic [31:0] value;
    read_status(value);
    env.state.check(value[bit_index] == (offset == 0), $sformatf(
                    "status bit %0d reads %0d after its event in cycle %0d and a clear in cycle %0d",
                    bit_index,
                    value[bit_index],
                    event_cycle,
                    event_cycle + offset
                    ));
    $display("[%0d] source %0d: event in cycle %0d, clear in cycle %0d, bit %0s",
             env.state.cycle(), bit_index, event_cycle, event_cycle + offset,
             value[bit_index] ? "stayed set" : "cleared");
    env.axil.write_check(REG_IRQ_STATUS, ALL_SOURCES);
  endtask

  // Applied commit, with its event in the cycle after the boundary
  task same_cycle_applied(int offset);
    longint event_cycle;
    env.axil.write_check(REG_IRQ_STATUS, ALL_SOURCES);
    env.write_cfg(cfg);
    env.commit(cfg);
    event_cycle = env.strobe.next_boundary();
    if (event_cycle < env.commit_ready) event_cycle += longint'(syms_per_slot) * sym_cycles;
    event_cycle++;
    clear_at(IRQ_COMMIT_APPLIED, event_cycle + offset);
    expect_cleared(IRQ_COMMIT_APPLIED, event_cycle, offset);
  endtask

  // Rejected commit, with its event in cycle t + V
  task same_cycle_rejected(int offset);
    longint event_cycle;
    env.axil.write_check(REG_IRQ_STATUS, ALL_SOURCES);
    env.axil.write_check(REG_SH_NRB, 32'd0);
    env.axil.write_check(REG_COMMIT, 32'd1, AXI_OKAY, 0);
    event_cycle = env.axil.last_write_cycle + VAL_CYCLES;
    env.sb.ctr[CTR_COMMIT_REJECTED]++;
    clear_at(IRQ_COMMIT_REJECTED, event_cycle + offset);
    env.axil.write_check(REG_SH_NRB, cfg.nrb);
    expect_cleared(IRQ_COMMIT_REJECTED, event_cycle, offset);
  endtask

  // Shadow write refused in cycle w. Its event is in w + 1, so the clear follows it back to back.
  task same_cycle_refused(int offset);
    longint t;
    longint refused;
    while (env.commit_pending) env.wait_boundary();
    env.axil.write_check(REG_IRQ_STATUS, ALL_SOURCES);
    env.axil.write_check(REG_SH_NRB, 32'd0);
    env.axil.write_check(REG_COMMIT, 32'd1, AXI_OKAY, 0);
    t = env.axil.last_write_cycle;
    env.sb.ctr[CTR_COMMIT_REJECTED]++;
    env.axil.write_pair(REG_SH_BUDGET, cfg.budget, AXI_SLVERR, REG_IRQ_STATUS,
                        32'(1 << IRQ_SHADOW_LOCKED), 1 + offset, refused);
    env.sb.ctr[CTR_SHADOW_LOCKED]++;
    env.state.check(refused < t + VAL_CYCLES, "shadow write placed after the validation");
    env.state.wait_until(t + VAL_CYCLES + 1);
    env.axil.write_check(REG_SH_NRB, cfg.nrb);
    expect_cleared(IRQ_SHADOW_LOCKED, refused + 1, offset);
  endtask

  // Estimate granule of an earlier slot. Its first beat is accepted in cycle a and judged in a + 1,
  // so the event of counter 7 is in a + 2. The granule is placed away from boundaries, where no
  // intake opens or closes.
  task same_cycle_drop(int offset);
    tb_granule stray;
    longint start;
    longint accepted;
    int latency;
    int tag = (env.sb.current() != null) ? env.sb.current().slot_num : 0;

    env.axil.write_check(REG_IRQ_STATUS, ALL_SOURCES);
    stray = new((tag + 251) % 256, env.epoch, 1, 0);
    stim.rayleigh(stray, cfg.layers[1]);

    // Measure the driver's delay to the first beat
    env.state.wait_cycles(4);
    start = env.state.cycle();
    env.est.send(stray);
    while (env.est.busy > 0) @(posedge env.ctl.clk);
    latency = int'(env.est_mon.granule.first_beat - start);
    env.axil.write_check(REG_IRQ_STATUS, ALL_SOURCES);

    // Keep the judgment clear of the boundaries
    accepted = env.state.cycle() + 200;
    if (env.strobe.next_boundary() < accepted + 300) begin
      env.wait_boundary();
      accepted = env.state.cycle() + 200;
    end
    fork
      begin
        env.state.wait_until(accepted - latency);
        env.est.send(stray);
      end
      clear_at(IRQ_EST_ERROR, accepted + 2 + offset);
    join
    while (env.est.busy > 0) @(posedge env.ctl.clk);
    env.state.check(env.est_mon.granule.first_beat == accepted, $sformatf(
                    "stray granule accepted in cycle %0d, aimed at %0d",
                    env.est_mon.granule.first_beat,
                    accepted
                    ));
    env.model.settle(env.state.cycle());
    expect_cleared(IRQ_EST_ERROR, accepted + 2, offset);
  endtask

  // Hold the last RE of a symbol at the output until a set cycle
  task same_cycle_output(int bit_index, int offset);
    tb_symbol symbol;
    longint free_at;
    int leaving;
    int tag = (env.sb.current() != null) ? env.sb.current().slot_num : 0;
    int rate = smp_beats(env.nant) + env.nant / env.eq_ant_per_cycle;

    env.axil.write_check(REG_IRQ_STATUS, ALL_SOURCES);
    if (bit_index == IRQ_LATE) begin
      for (int p = 0; p < cfg.list_total(); p++) env.sb.plan_skip[env.slot_index+1][p] = 1'b1;
      env.sb.plan_late[env.slot_index+1][0] = 1'b1;
      env.wait_boundary();
      tag = env.sb.current().slot_num;
      stim.make_granules(cfg, tag, env.epoch, list);
      symbol = stim.make_symbol(cfg, list, tag, 0, env.epoch);
    end else if (bit_index == IRQ_EPOCH_MISMATCH) begin
      symbol = stim.make_symbol(cfg, list, tag, 1, (env.epoch + 3) % 16);
    end else begin
      symbol = unknown_symbol(tag, 1);
    end
    leaving = covered(symbol);
    env.state.check(leaving > 0, $sformatf("no RE of the symbol for source %0d leaves", bit_index));

    // Late REs leave from the deadline of their symbol on
    free_at = env.state.cycle() + longint'(symbol.re.size()) * rate + 512;
    if (bit_index == IRQ_LATE) free_at += env.active_cfg.budget;
    env.out_mon.hold(env.out_mon.beats + leaving - 1, free_at);
    env.smp.send(symbol);
    clear_at(bit_index, free_at + offset);
    env.state.check(
        env.out_mon.beats == env.out_mon.hold_after + 1 && env.out_mon.last_cycle == free_at,
        $sformatf(
        "last RE for source %0d left in cycle %0d, aimed at %0d",
        bit_index,
        env.out_mon.last_cycle,
        free_at
        ));
    env.out_mon.hold(-1, 0);

    // Nothing is in flight, so the model decides the data-path bits of the read
    env.model.settle(env.state.cycle());
    expect_cleared(bit_index, free_at, offset);
  endtask

  // Clear a bit in the event cycle of its source and in the cycle after
  task check_same_cycle(int bit_index);
    for (int offset = 0; offset < 2; offset++) begin
      case (bit_index)
        IRQ_COMMIT_APPLIED: same_cycle_applied(offset);
        IRQ_COMMIT_REJECTED: same_cycle_rejected(offset);
        IRQ_SHADOW_LOCKED: same_cycle_refused(offset);
        IRQ_EST_ERROR: same_cycle_drop(offset);
        IRQ_LATE, IRQ_EPOCH_MISMATCH, IRQ_UNKNOWN_SLOT: same_cycle_output(bit_index, offset);
        default: ;
      endcase
    end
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

  // Note the level of irq in every cycle up to a set cycle
  task record_irq(longint last);
    irq_level.delete();
    while (env.state.cycle() < last) begin
      @(posedge env.ctl.clk);
      irq_level[env.state.cycle()] = env.ctl.irq;
    end
  endtask

  // Check that irq takes a level in exactly one cycle and keeps it for two more
  function void expect_edge(longint from, bit level, string what);
    bit seen[4];
    env.state.check(irq_level.exists(from - 1) && irq_level.exists(from + 2), $sformatf(
                    "irq not recorded around cycle %0d (%s)", from, what));
    for (int i = 0; i < 4; i++) seen[i] = irq_level[from-1+i];
    env.state.check(seen[0] == !level && seen[1] == level && seen[2] == level && seen[3] == level,
                    $sformatf(
                    "irq reads %0d%0d%0d%0d in cycles %0d to %0d, expected %0d from cycle %0d (%s)",
                    seen[0],
                    seen[1],
                    seen[2],
                    seen[3],
                    from - 1,
                    from + 2,
                    level,
                    from,
                    what
                    ));
  endfunction

  // Write a register with AW and W together while irq is recorded, and return the write cycle
  task write_seen(logic [11:0] addr, logic [31:0] data, logic [1:0] resp, output longint w);
    fork
      record_irq(env.state.cycle() + 40);
      env.axil.write_check(addr, data, resp, 0);
    join
    w = env.axil.last_write_cycle;
  endtask

  // With only one source enabled, irq rises two cycles after the event of that source, and follows
  // IRQ_ENABLE writes and the status clear by two cycles
  task check_irq_cycle(int bit_index);
    logic [31:0] mask = 32'(1 << bit_index);
    logic [31:0] value;
    longint e, t, w;
    string what;

    env.axil.write_check(REG_IRQ_ENABLE, 32'd0);
    env.axil.write_check(REG_IRQ_STATUS, ALL_SOURCES);
    env.axil.write_check(REG_IRQ_ENABLE, mask);
    env.state.wait_cycles(4);
    case (bit_index)
      IRQ_COMMIT_APPLIED: begin
        env.write_cfg(cfg);
        env.commit(cfg);
        e = env.strobe.next_boundary();
        if (e < env.commit_ready) e += longint'(syms_per_slot) * sym_cycles;
        e++;
        env.state.wait_until(e - 8);
        record_irq(e + 6);
        what = "commit applied";
      end
      IRQ_COMMIT_REJECTED: begin
        env.axil.write_check(REG_SH_NRB, 32'd0);
        env.axil.write_check(REG_COMMIT, 32'd1, AXI_OKAY, 0);
        t = env.axil.last_write_cycle;
        env.sb.ctr[CTR_COMMIT_REJECTED]++;
        e = t + VAL_CYCLES;
        env.state.wait_until(e - 8);
        record_irq(e + 6);
        env.axil.write_check(REG_SH_NRB, cfg.nrb);
        what = "commit rejected";
      end
      IRQ_SHADOW_LOCKED: begin
        while (env.commit_pending) env.wait_boundary();
        env.axil.write_check(REG_SH_NRB, 32'd0);
        env.axil.write_check(REG_COMMIT, 32'd1, AXI_OKAY, 0);
        t = env.axil.last_write_cycle;
        env.sb.ctr[CTR_COMMIT_REJECTED]++;
        write_seen(REG_SH_BUDGET, cfg.budget, AXI_SLVERR, w);
        env.sb.ctr[CTR_SHADOW_LOCKED]++;
        env.state.check(w < t + VAL_CYCLES, "shadow write placed after the validation");
        e = w + 1;
        env.state.wait_until(t + VAL_CYCLES + 1);
        env.axil.write_check(REG_SH_NRB, cfg.nrb);
        what = "shadow write refused";
      end
      default: begin
        write_seen(REG_ABORT, 32'd1, AXI_OKAY, t);
        do env.axil.read_check(REG_ABORT, value); while (value[0]);
        env.sb.ctr[CTR_ABORT_DONE]++;

        // With no RE in the block, bit 8 reads 1 from cycle t + 4
        e = t + 3;
        what = "abort completed with no RE in the block";
      end
    endcase
    expect_edge(e + 2, 1'b1, $sformatf("source %0d, %s in cycle %0d", bit_index, what, e));
    $display("[%0d] source %0d: event in cycle %0d, irq high from cycle %0d", env.state.cycle(),
             bit_index, e, e + 2);

    // Mask, unmask and clear
    write_seen(REG_IRQ_ENABLE, 32'd0, AXI_OKAY, w);
    expect_edge(w + 2, 1'b0, $sformatf("IRQ_ENABLE cleared in cycle %0d", w));
    write_seen(REG_IRQ_ENABLE, mask, AXI_OKAY, w);
    expect_edge(w + 2, 1'b1, $sformatf("IRQ_ENABLE set in cycle %0d", w));
    write_seen(REG_IRQ_STATUS, mask, AXI_OKAY, w);
    expect_edge(w + 2, 1'b0, $sformatf("status bit %0d cleared in cycle %0d", bit_index, w));
    env.axil.write_check(REG_IRQ_ENABLE, 32'd0);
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
    env.state.check(sources != 0 && (sources & ~int'(ALL_SOURCES)) == 0, $sformatf(
                    "+sources=%0h names no interrupt source or one beyond bit %0d", sources,
                    IRQ_W - 1));
    setup();
    env.strobe.start(first_slot, 20);

    // Unknown REs carry the epoch of the table in force
    if (past_carrier > 0) begin
      env.configure(cfg);
      env.wait_boundary();
    end

    foreach (order[i]) begin
      if (!sources[order[i]]) continue;
      check_source(order[i]);
      check_same_cycle(order[i]);
      if (order[i] inside {IRQ_COMMIT_APPLIED, IRQ_COMMIT_REJECTED, IRQ_SHADOW_LOCKED, IRQ_ABORT_DONE})
        check_irq_cycle(order[i]);
      if (order[i] == IRQ_ABORT_DONE && $test$plusargs("abort_cycle")) begin
        check_abort_cycle(2);
        check_abort_cycle(1);
      end
    end
    if (past_carrier > 0) check_boundary_epoch();
    env.drain(400000);
    env.check_counters();
    report();
  endtask
endclass
