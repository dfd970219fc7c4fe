// Testbench environment

class tb_env;
  int nant;
  int nlayer;
  int nrb_max;
  int eq_ant_per_cycle;
  virtual tb_ctl_if ctl;
  virtual tb_axis_if smp_vif;
  virtual tb_axis_if est_vif;
  virtual tb_axis_if out_vif;
  tb_run_state state;
  tb_axil_master axil;
  tb_strobe_gen strobe;
  tb_smp_driver smp;
  tb_est_driver est;
  tb_scoreboard sb;
  tb_smp_monitor smp_mon;
  tb_est_monitor est_mon;
  tb_out_monitor out_mon;
  tb_model_check model;

  // Expected commit and epoch state
  tb_slot_cfg active_cfg;
  tb_slot_cfg commit_cfg;
  bit commit_pending;
  longint commit_ready;
  int epoch;
  longint slot_index;
  int commits_applied;
  int commits_rejected;
  int commit_code;
  int commit_alloc;
  int reject_alloc;
  longint progress_cycles;
  longint reset_start;

  // Tallies of the sustained-rate test
  bit smp_ready_dropped;
  bit watch_smp_ready;
  longint smp_ready_low_cycles;

  function new(int nant, int nlayer, int nrb_max, virtual tb_ctl_if ctl,
               virtual tb_axil_if axil_vif, virtual tb_axis_if smp_vif, virtual tb_axis_if est_vif,
               virtual tb_axis_if out_vif);
    this.nant = nant;
    this.nlayer = nlayer;
    this.nrb_max = nrb_max;
    this.ctl = ctl;
    this.smp_vif = smp_vif;
    this.est_vif = est_vif;
    this.out_vif = out_vif;
    state = new(ctl);
    axil = new(axil_vif, state);
    strobe = new(ctl, state);
    smp = new(smp_vif, state, nant);
    est = new(est_vif, state, nant, nlayer);
    sb = new(state, nant, nlayer);
    smp_mon = new(smp_vif, sb, nant);
    est_mon = new(est_vif, sb, nant, nlayer);
    out_mon = new(out_vif, sb);
    model = new(state, ctl, axil_vif, smp_vif, est_vif, out_vif, nant, nlayer, nrb_max);
    if (!$value$plusargs("progress=%d", progress_cycles)) progress_cycles = 20000;
    forget();
  endfunction

  // Return the expected state to its reset values
  function void forget();
    active_cfg = new(nrb_max);
    commit_cfg = null;
    commit_pending = 1'b0;
    epoch = 0;
    slot_index = -1;
    commits_applied = 0;
    commits_rejected = 0;
    commit_code = VAL_OK;
    commit_alloc = 0;
    reject_alloc = 0;
    sb.clear();
    model.reset();
    smp_mon.restart();
    est_mon.restart();
  endfunction

  // Drive every input low
  function void quiet();
    axil.idle();
    strobe.idle();
    smp.idle();
    est.idle();
    out_mon.idle();
  endfunction

  task start();
    quiet();
    fork
      strobe.run();
      smp.run();
      est.run();
      watch();
    join_none
  endtask

  // Sample every port once per edge. The boundary comes before the sample beat, which is matched
  // to the contexts of the cycle after it.
  task watch();
    forever begin
      @(posedge ctl.clk);
      if (ctl.rst_n) begin
        longint cycle = state.cycle();
        model.check_epoch(cycle);
        model.sample(cycle);
        if (model.abort_accepted) begin
          sb.abort(cycle);
          $display("[%0d] abort accepted at sample beat %0d of an RE, estimate beat %0d of a granule",
                   cycle, smp_mon.beat, est_mon.beat);
        end
        if (slot_index >= 0) begin
          state.check(ctl.active_epoch == 4'(epoch), $sformatf(
                      "active_epoch %0d, expected %0d", ctl.active_epoch, epoch));
        end
        if (watch_smp_ready && !smp_vif.tready) begin
          smp_ready_dropped = 1'b1;
          smp_ready_low_cycles++;
        end
        out_mon.sample(cycle);
        if (ctl.sym_strobe && ctl.sym_index == 0) boundary(int'(ctl.slot_num), cycle);
        smp_mon.sample(cycle);
        if (smp_vif.tvalid && !smp_vif.tready)
          sb.smp_stall(cycle, nrb_max * SC_PER_PRB, smp_mon.beat != 0);
        sb.tick(cycle);
        est_mon.sample(cycle);
        if (cycle % progress_cycles == 0) begin
          $display("[%0d] progress: %0d REs in, %0d REs out, %0d granules in, %0d waiting", cycle,
                   sb.res_accepted, sb.outputs, est_mon.granules, sb.expected.size());
        end
      end
      out_mon.drive(state.in_reset);
    end
  endtask

  function void boundary(int slot_num, longint cycle);
    if (commit_pending && cycle >= commit_ready) begin
      active_cfg = commit_cfg;
      commit_pending = 1'b0;
      epoch = (epoch + 1) % 16;
      commits_applied++;
      sb.ctr[CTR_COMMIT_APPLIED]++;
      $display("[%0d] boundary slot %0d applies the commit, epoch %0d", cycle, slot_num, epoch);
    end
    slot_index++;
    sb.boundary(slot_index, slot_num, epoch, cycle, active_cfg);
  endfunction

  // Hold reset for a number of cycles, with every input quiet
  task reset(int cycles);
    @(negedge ctl.clk);
    reset_start = state.cycle();
    state.in_reset = 1'b1;
    ctl.rst_n = 1'b0;
    smp_vif.tvalid = 1'b0;
    est_vif.tvalid = 1'b0;
    out_vif.tready = 1'b0;
    axil.vif.awvalid = 1'b0;
    axil.vif.wvalid = 1'b0;
    axil.vif.arvalid = 1'b0;
    axil.vif.bready = 1'b0;
    axil.vif.rready = 1'b0;
    ctl.sym_strobe = 1'b0;
    strobe.stop();
    smp.flush();
    est.flush();
    repeat (cycles) @(posedge ctl.clk);
    forget();
    #1;
    ctl.rst_n = 1'b1;
    state.in_reset = 1'b0;
    $display("[%0d] reset released", state.cycle());
  endtask

  // Write the shadow copy of a configuration
  task write_cfg(tb_slot_cfg cfg);
    axil.write_check(REG_SH_NRB, cfg.nrb);
    axil.write_check(REG_SH_BUDGET, cfg.budget);
    axil.write_check(REG_SH_DET_FLOOR, cfg.det_floor);
    axil.write_check(REG_SH_OUT_SHIFT, cfg.out_shift);
    for (int a = 0; a < NALLOC; a++) begin
      for (int w = 0; w < 4; w++) begin
        axil.write_check(REG_SH_DESC_BASE + 12'(16 * a + 4 * w), cfg.desc_word(a, w));
      end
    end
  endtask

  // Request a commit of what was written and note when it may apply
  task commit(tb_slot_cfg cfg, int order = -1, logic [3:0] strb = 4'hF);
    logic [1:0] resp;
    axil.write(REG_COMMIT, 32'd1, resp, order, strb);
    state.check(resp == AXI_OKAY, $sformatf("commit write got bresp %0d", resp));
    note_commit(cfg, axil.last_write_cycle);
  endtask

  // Note a commit accepted in a given cycle and when it may apply
  function void note_commit(tb_slot_cfg cfg, longint accepted);
    commit_ready = accepted + VAL_CYCLES;

    // Take the verdict from the model, which validates by the interface rules alone
    state.check(dn_m_commit_result(commit_code, commit_alloc) != 0, "model saw no commit write");
    if (commit_code == VAL_OK) begin
      commit_cfg = cfg.copy();
      commit_pending = 1'b1;
      $display("[%0d] commit accepted, may apply from cycle %0d", accepted, commit_ready);
    end else begin
      commits_rejected++;
      reject_alloc = commit_alloc;
      sb.ctr[CTR_COMMIT_REJECTED]++;
      $display("[%0d] commit accepted, rejection with code %0d at allocation %0d due in cycle %0d",
               accepted, commit_code, commit_alloc, commit_ready);
    end
  endfunction

  // Read the validation result once it has landed
  task check_commit_status();
    logic [31:0] status;
    state.wait_until(commit_ready + 1);
    axil.read_check(REG_COMMIT_STATUS, status);
    state.check(status[7:4] == 4'(commit_code) && status[11:8] == 4'(reject_alloc) && status[16],
                $sformatf(
                "COMMIT_STATUS 0x%08h, expected code %0d and allocation %0d",
                status,
                commit_code,
                reject_alloc
                ));
    if (commit_code != VAL_OK) begin
      state.check(status[1:0] == COMMIT_IDLE, $sformatf(
                  "COMMIT_STATUS 0x%08h after a rejection, expected idle", status));
    end else begin
      state.check(status[1:0] == COMMIT_PENDING || status[1:0] == COMMIT_IDLE, $sformatf(
                  "COMMIT_STATUS 0x%08h after a clean validation", status));
    end
  endtask

  // Configure, commit and check that validation passed
  task configure(tb_slot_cfg cfg);
    logic [31:0] status;
    write_cfg(cfg);
    commit(cfg);
    state.wait_until(commit_ready + 1);
    axil.read_check(REG_COMMIT_STATUS, status);
    state.check(status[1:0] == COMMIT_PENDING && status[7:4] == VAL_OK && status[16], $sformatf(
                "commit status 0x%08h after validation, expected pending with result OK", status));
  endtask

  task wait_boundary();
    longint seen = slot_index;
    while (slot_index == seen) @(posedge ctl.clk);
  endtask

  // Wait until every driver is empty and every RE has left
  task drain(longint limit = 200000);
    longint deadline = state.cycle() + limit;
    while ((smp.busy > 0 || est.busy > 0 || sb.expected.size() > 0) && state.cycle() < deadline) begin
      @(posedge ctl.clk);
    end

    // Fail on a symbol or granule that the block never took
    state.check(smp.busy == 0 && est.busy == 0, $sformatf(
                "%0d sample symbols and %0d estimate granules not taken after %0d cycles", smp.busy,
                est.busy, limit));
    state.check(sb.expected.size() == 0, $sformatf(
                "%0d REs still outstanding after %0d cycles", sb.expected.size(), limit));
    state.check(dn_m_out_pending() == 0, $sformatf(
                "model still expects %0d output beats", dn_m_out_pending()));
    state.wait_cycles(50);
  endtask

  // Read back the active copy and the status registers
  task check_registers();
    logic [31:0] value;
    axil.read_check(REG_ACT_NRB, value);
    state.check(value == active_cfg.nrb, $sformatf(
                "ACT_NRB %0d, expected %0d", value, active_cfg.nrb));
    axil.read_check(REG_ACT_BUDGET, value);
    state.check(value == active_cfg.budget, $sformatf(
                "ACT_BUDGET %0d, expected %0d", value, active_cfg.budget));
    axil.read_check(REG_ACT_DET_FLOOR, value);
    state.check(value == active_cfg.det_floor, $sformatf(
                "ACT_DET_FLOOR %0d, expected %0d", value, active_cfg.det_floor));
    axil.read_check(REG_ACT_OUT_SHIFT, value);
    state.check(value == active_cfg.out_shift, $sformatf(
                "ACT_OUT_SHIFT %0d, expected %0d", value, active_cfg.out_shift));
    for (int a = 0; a < NALLOC; a++) begin
      for (int w = 0; w < 4; w++) begin
        axil.read_check(REG_ACT_DESC_BASE + 12'(16 * a + 4 * w), value);
        state.check(value == active_cfg.desc_word(a, w), $sformatf(
                    "ACT_DESC[%0d] word %0d is 0x%08h, expected 0x%08h",
                    a,
                    w,
                    value,
                    active_cfg.desc_word(
                        a, w
                    )
                    ));
      end
    end
    axil.read_check(REG_SLOT_STATUS, value);
    if (slot_index >= 0) begin
      state.check(
          value[3:0] == 4'(epoch) && value[15:8] == 8'(sb.current().slot_num) && value[16],
          $sformatf(
          "SLOT_STATUS 0x%08h, expected epoch %0d slot %0d", value, epoch, sb.current().slot_num));
    end
    axil.read_check(REG_COMMIT_STATUS, value);
    axil.read_check(REG_IRQ_STATUS, value);
    $display("[%0d] interrupt status 0x%03h", state.cycle(), value[IRQ_W-1:0]);
  endtask

  // Compare the counters with the expected tallies
  // Read one counter, compare it with a count, and require the model to decide it
  task expect_counter(int index, longint want, string source);
    logic [31:0] value;
    model.settle(state.cycle());
    axil.read_check(REG_CTR_BASE + 12'(4 * index), value);
    state.check(longint'(value) == want, $sformatf(
                "counter %0d is %0d, %s gives %0d", index, value, source, want));
    state.check(model.check_counter(index, value), $sformatf(
                "the model left counter %0d undecided", index));
    $display("[%0d] counter %0d = %0d", state.cycle(), index, value);
  endtask

  task check_counters(bit check_missing = 1'b1);
    logic [31:0] value;
    longint open_gran = 0;
    string open_counters = "";
    foreach (sb.recs[i]) open_gran += sb.recs[i].count_unresolved();
    model.settle(state.cycle());
    for (int i = 0; i < NCTR; i++) begin
      axil.read_check(REG_CTR_BASE + 12'(4 * i), value);
      if (i == CTR_GRAN_MISSING) begin
        if (check_missing) begin
          longint lo, hi;
          sb.ctr_range(i, lo, hi);
          state.check(value >= lo && value <= hi + open_gran, $sformatf(
                      "counter %0d is %0d, expected %0d to %0d", i, value, lo, hi + open_gran));
        end
      end else if (i != CTR_BANK_EXPIRED) begin
        longint lo, hi;
        sb.ctr_range(i, lo, hi);
        state.check(value >= lo && value <= hi, $sformatf(
                    "counter %0d is %0d, expected %0d to %0d", i, value, lo, hi));
      end
      if (!model.check_counter(i, value)) open_counters = {open_counters, $sformatf(" %0d", i)};
      $display("[%0d] counter %0d = %0d", state.cycle(), i, value);
    end
    if (open_counters != "") begin
      $display("[%0d] counters left open by the model:%s", state.cycle(), open_counters);
    end
    check_registers();
  endtask
endclass
