// Reset in mid-traffic and accesses in the first cycle after it

class tb_test_reset extends tb_test;
  function new(tb_env env, string name);
    super.new(env, name);
  endfunction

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
    env.reset(5);
    released = env.state.cycle();

    // First cycle: a register read, a register write and an unknown-slot sample symbol
    stim.make_granules(cfg, 77, 0, list);
    env.smp.send(stim.make_symbol(cfg, list, 77, 0, 0));

    // Send AW and W together, because a random order may hold one of them back past the first
    // cycle
    fork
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
