// Command writes with and without byte lane 0

class tb_test_strobe extends tb_test;
  function new(tb_env env, string name);
    super.new(env, name);
  endfunction

  function tb_slot_cfg cfg_a();
    tb_slot_cfg cfg = base_cfg();
    cfg.set_alloc(0, 1, 2, 0, env.nrb_max, stim.noise_for(snr_db), all_antennas());
    return cfg;
  endfunction

  function tb_slot_cfg cfg_b();
    tb_slot_cfg cfg = base_cfg();
    cfg.out_shift = 11;
    cfg.set_alloc(0, 2, 4, 1, env.nrb_max - 2, stim.noise_for(snr_db - 3.0), all_antennas());
    return cfg;
  endfunction

  task read_state(output logic [31:0] status);
    env.axil.read_check(REG_COMMIT_STATUS, status);
  endtask

  // Clear the counters only through byte lane 0
  task check_clear();
    logic [31:0] value;
    env.state.check(env.sb.ctr[CTR_RE_OUT] > 0 && env.sb.ctr[CTR_COMMIT_APPLIED] > 0,
                    "no counts to clear");
    env.axil.write_check(REG_CTR_CLEAR, 32'd1, AXI_OKAY, 0, 4'b1110);
    $display("[%0d] CTR_CLEAR written with lane 0 off", env.axil.last_write_cycle);
    env.check_counters();
    env.axil.write_check(REG_CTR_CLEAR, 32'd0, AXI_OKAY, 0, 4'b1111);
    $display("[%0d] CTR_CLEAR written with bit 0 low", env.axil.last_write_cycle);
    env.check_counters();
    env.axil.write_check(REG_CTR_CLEAR, 32'd1, AXI_OKAY, 0, 4'b0001);
    $display("[%0d] CTR_CLEAR written with lane 0 only", env.axil.last_write_cycle);
    env.sb.clear_counters();
    env.check_counters();
    env.axil.read_check(REG_CTR_BASE + 12'(4 * CTR_RE_OUT), value);
    env.state.check(value == 0, $sformatf("counter 0 is %0d after the clear", value));
  endtask

  // A commit write without lane 0 neither validates nor locks the shadow copy
  task check_no_commit(tb_slot_cfg cfg, logic [31:0] data, logic [3:0] strb);
    logic [31:0] prior;
    logic [31:0] status;
    longint written;
    int epoch = env.epoch;
    read_state(prior);
    env.axil.write_check(REG_COMMIT, data, AXI_OKAY, 0, strb);
    written = env.axil.last_write_cycle;
    $display("[%0d] COMMIT written with 0x%08h, strobe %04b", written, data, strb);
    env.axil.write_check(REG_SH_OUT_SHIFT, cfg.out_shift);
    read_state(status);
    env.state.check(status == prior, $sformatf(
                    "COMMIT_STATUS 0x%08h after an ignored commit write, 0x%08h before", status, prior
                    ));
    env.state.wait_until(written + VAL_CYCLES + 2);
    read_state(status);
    env.state.check(status == prior, $sformatf(
                    "COMMIT_STATUS 0x%08h after the validation time, 0x%08h before", status, prior));
    env.wait_boundary();
    env.state.wait_cycles(2);
    env.state.check(env.epoch == epoch && env.ctl.active_epoch == 4'(epoch), $sformatf(
                    "epoch %0d after an ignored commit write, %0d before", env.ctl.active_epoch, epoch));
  endtask

  // An abort write without lane 0 while REs are in flight
  task check_no_abort();
    logic [31:0] value;
    while (env.sb.expected.size() < 20) @(posedge env.ctl.clk);
    env.axil.write_check(REG_ABORT, 32'd1, AXI_OKAY, 0, 4'b1110);
    $display("[%0d] ABORT written with lane 0 off, %0d REs in flight", env.axil.last_write_cycle,
             env.sb.expected.size());
    env.axil.read_check(REG_ABORT, value);
    env.state.check(value == 0, $sformatf("ABORT reads 0x%08h after a write without lane 0", value));
  endtask

  virtual task run();
    tb_slot_cfg a = cfg_a();
    tb_slot_cfg b = cfg_b();
    logic [31:0] status;

    setup();
    env.configure(a);
    env.strobe.start(first_slot, 20);
    env.wait_boundary();
    run_slot(a, 0, 1);
    env.drain();
    env.check_counters();
    check_clear();

    // Commit writes that must be ignored, then one with lane 0 alone
    env.write_cfg(b);
    check_no_commit(b, 32'd1, 4'b1110);
    check_no_commit(b, 32'd0, 4'b1111);
    env.commit(b, 0, 4'b0001);
    read_state(status);
    env.state.check(status[1:0] == COMMIT_VALIDATING, $sformatf(
                    "COMMIT_STATUS 0x%08h after a commit write on lane 0 alone", status));
    env.check_commit_status();
    env.wait_boundary();
    env.state.check(env.epoch == 2, $sformatf("epoch %0d after the lane 0 commit", env.epoch));

    // Traffic under the new table, with an ignored abort write while it runs
    fork
      run_slot(b, 0, 1);
    join_none
    check_no_abort();
    env.drain();
    env.check_counters();

    // Check that the ignored abort left every RE of the new table equalized
    env.state.check(env.sb.ctr[CTR_RE_EQUALIZED] == b.prb_count[0] * SC_PER_PRB, $sformatf(
                    "%0d REs equalized after the ignored abort, expected %0d",
                    env.sb.ctr[CTR_RE_EQUALIZED], b.prb_count[0] * SC_PER_PRB));
    report();
  endtask
endclass
