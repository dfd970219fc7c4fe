// Reset in mid-traffic and accesses in the first cycle after it

class tb_test_reset extends tb_test;
  int reset_cycles;

  function new(tb_env env, string name);
    super.new(env, name);
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 5;
  endfunction

  // Compare the outputs of the first cycle after reset with their reset values
  task check_first_cycle(longint released);
    virtual tb_axil_if axil = env.axil.vif;
    bit ready;
    bit quiet;
    bit cleared;
    @(negedge env.ctl.clk);
    ready   = env.smp_vif.tready && axil.awready && axil.wready && axil.arready;
    quiet   = !env.est_vif.tready && !env.out_vif.tvalid && !axil.bvalid && !axil.rvalid;
    cleared = !env.ctl.irq && env.ctl.active_epoch == 0 && axil.bresp == 0 && axil.rresp == 0;
    env.state.check(env.state.cycle() == released, $sformatf(
                    "outputs sampled in cycle %0d, the first cycle after reset is %0d",
                    env.state.cycle(),
                    released
                    ));
    env.state.check(ready && quiet && cleared && axil.rdata == 0, $sformatf(
                    "first cycle after reset: sample, AW, W, AR ready %0d%0d%0d%0d, estimate tready %0d, output tvalid %0d, bvalid %0d, rvalid %0d, irq %0d, active_epoch %0d, bresp %0d, rresp %0d, rdata 0x%08h",
                    env.smp_vif.tready,
                    axil.awready,
                    axil.wready,
                    axil.arready,
                    env.est_vif.tready,
                    env.out_vif.tvalid,
                    axil.bvalid,
                    axil.rvalid,
                    env.ctl.irq,
                    env.ctl.active_epoch,
                    axil.bresp,
                    axil.rresp,
                    axil.rdata
                    ));
    $display("[%0d] outputs of the first cycle after reset at their reset values", released);
  endtask

  virtual task run();
    tb_slot_cfg cfg = base_cfg();
    tb_granule list[$];
    logic [31:0] id;
    logic [31:0] version;
    logic [31:0] param;
    logic [31:0] build_param = {7'd0, 9'(env.nrb_max), 4'd0, 4'(env.nlayer), 2'd0, 6'(env.nant)};
    logic [1:0] resp;
    longint released;
    longint res = longint'(env.nrb_max) * SC_PER_PRB;
    int tag;

    cfg.set_alloc(0, layers, 2, 0, env.nrb_max, stim.noise_for(snr_db), all_antennas());
    setup();
    env.configure(cfg);
    env.strobe.start(first_slot, 20);
    env.wait_boundary();
    run_slot(cfg, 0, 1);

    // Reset once output is flowing and samples are still arriving
    while (env.out_mon.beats < 20) @(posedge env.ctl.clk);
    $display("[%0d] reset with %0d REs in flight", env.state.cycle(), env.sb.expected.size());
    env.reset(reset_cycles);
    released = env.state.cycle();
    env.state.check(released - env.reset_start == reset_cycles, $sformatf(
                    "rst_n low from cycle %0d to %0d, expected %0d cycles",
                    env.reset_start,
                    released - 1,
                    reset_cycles
                    ));
    $display("[%0d] rst_n was low from cycle %0d to %0d", released, env.reset_start, released - 1);

    // First cycle: a register read, a register write and an unknown-slot sample symbol
    stim.make_granules(cfg, 77, 0, list);
    env.smp.send(stim.make_symbol(cfg, list, 77, 0, 0));

    // Send AW and W together, because a random order may hold one of them back past the first
    // cycle
    fork
      check_first_cycle(released);
      env.axil.read(REG_ID, id, resp);
      env.axil.write_check(REG_IRQ_ENABLE, 32'hFF, AXI_OKAY, 0);
    join
    env.state.check(resp == AXI_OKAY && id == ID_VALUE, $sformatf(
                    "ID read 0x%08h resp %0d after reset", id, resp));
    env.state.check(env.axil.last_read_cycle == released, $sformatf(
                    "register read accepted in cycle %0d, first cycle after reset is %0d",
                    env.axil.last_read_cycle,
                    released
                    ));
    env.state.check(env.axil.last_write_cycle == released, $sformatf(
                    "register write accepted in cycle %0d, first cycle after reset is %0d",
                    env.axil.last_write_cycle,
                    released
                    ));
    env.state.check(env.smp_mon.sym_start == released, $sformatf(
                    "first sample beat accepted in cycle %0d, first cycle after reset is %0d",
                    env.smp_mon.sym_start,
                    released
                    ));
    env.drain();

    // Check that the whole symbol left with an unknown slot
    env.state.check(env.sb.ctr[CTR_RE_OUT] == res && env.sb.ctr[CTR_RE_UNKNOWN] == res, $sformatf(
                    "%0d REs out after the reset, %0d with UNKNOWN_SLOT, expected %0d",
                    env.sb.ctr[CTR_RE_OUT], env.sb.ctr[CTR_RE_UNKNOWN], res));
    $display("[%0d] unknown-slot symbol returned zeroed", env.state.cycle());

    // Check the release number
    env.axil.read(12'h008, version, resp);
    env.state.check(resp == AXI_OKAY && version == 32'h0000_0100, $sformatf(
                    "VERSION read 0x%08h resp %0d, expected release 1.0", version, resp));

    // Check the build parameters
    env.axil.read(REG_PARAM, param, resp);
    env.state.check(resp == AXI_OKAY && param == build_param, $sformatf(
                    "PARAM read 0x%08h resp %0d, expected 0x%08h (NANT %0d, NLAYER %0d, NRB_MAX %0d)",
                    param,
                    resp,
                    build_param,
                    env.nant,
                    env.nlayer,
                    env.nrb_max
                    ));
    $display("[%0d] PARAM 0x%08h", env.state.cycle(), param);

    // Normal traffic after the reset
    intake_lead = default_lead();
    setup();
    env.configure(cfg);
    env.strobe.start(first_slot + 10, 20);
    env.wait_boundary();
    tag = env.sb.current().slot_num;
    run_slot(cfg, 0, 1);
    $display("[%0d] slot %0d sent after reset", env.state.cycle(), tag);
    env.drain();
    env.check_counters();
    env.state.check(env.sb.ctr[CTR_RE_EQUALIZED] == res, $sformatf(
                    "%0d REs equalized after the reset, expected %0d", env.sb.ctr[CTR_RE_EQUALIZED],
                    res));
    report();
  endtask
endclass
