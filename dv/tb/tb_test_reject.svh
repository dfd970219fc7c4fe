// Every validation fault rejected whole while traffic runs

class tb_test_reject extends tb_test_traffic;
  int rejects;
  bit layer_sweep;

  function new(tb_env env, string name);
    super.new(env, name);
    layer_sweep = $test$plusargs("layer_sweep");
  endfunction

  // Two allocations with uncovered PRBs after each
  function tb_slot_cfg good_cfg();
    tb_slot_cfg cfg = base_cfg();
    int n = env.nrb_max;
    cfg.set_alloc(0, layers, 2, 0, n / 2 - 2, stim.noise_for(snr_db), all_antennas());
    cfg.set_alloc(1, (layers == 1) ? 2 : 1, 1, n / 2, n - n / 2 - 3, stim.noise_for(snr_db),
                  all_antennas());
    return cfg;
  endfunction

  // Commit a faulty table and check that nothing of it takes effect
  task expect_reject(tb_slot_cfg cfg, int code, int alloc, string what, int raw_alloc = -1,
                     logic [31:0] raw_word = '0);
    logic [31:0] value;
    int epoch = env.epoch;

    $display("[%0d] reject case: %s, expected code %0d at allocation %0d", env.state.cycle(), what,
             code, alloc);
    env.write_cfg(cfg);
    if (raw_alloc >= 0) begin
      env.axil.write_check(REG_SH_DESC_BASE + 12'(16 * raw_alloc), raw_word);
    end
    env.commit(cfg);
    env.state.check(env.commit_code == code && env.commit_alloc == alloc, $sformatf(
                    "%s: model decides code %0d at allocation %0d, expected %0d at %0d",
                    what,
                    env.commit_code,
                    env.commit_alloc,
                    code,
                    alloc
                    ));
    env.check_commit_status();

    // The active table and epoch stay, and the reject interrupt is raised
    env.check_registers();
    env.state.check(env.epoch == epoch && !env.commit_pending, $sformatf(
                    "%s: epoch %0d after the rejection, expected %0d", what, env.epoch, epoch));
    env.axil.read_check(REG_IRQ_STATUS, value);
    env.state.check(value[IRQ_COMMIT_REJECTED], $sformatf(
                    "%s: interrupt status 0x%03h lacks the reject bit", what, value));
    env.axil.write_check(REG_IRQ_STATUS, 32'(1) << IRQ_COMMIT_REJECTED);
    rejects++;
  endtask

  task faults();
    tb_slot_cfg good = good_cfg();
    tb_slot_cfg cfg;
    tb_slot_cfg last;
    int n = env.nrb_max;
    int unsigned one_antenna = 32'h1;

    // Mask bits at or above NANT do not count as antennas
    if (env.nant < 32) one_antenna |= 32'h3 << env.nant;

    // Every LAYERS value the field can hold above NLAYER. A build carries only the inverter
    // programs its NLAYER needs, so any of these that got through would reach a program the
    // build does not have.
    if (layer_sweep) begin
      for (int count = env.nlayer + 1; count < 16; count++) begin
        cfg = good.copy();
        cfg.set_alloc(6, count, 1, n - 3, 2, 0, all_antennas());
        expect_reject(cfg, VAL_ILLEGAL_FIELD, 6, $sformatf("LAYERS %0d above NLAYER", count));
      end
    end

    // Global fields
    cfg = good.copy();
    cfg.nrb = 0;
    expect_reject(cfg, VAL_ILLEGAL_FIELD, 0, "NRB 0");
    cfg = good.copy();
    cfg.nrb = n + 1;
    expect_reject(cfg, VAL_ILLEGAL_FIELD, 0, "NRB above NRB_MAX");
    cfg = good.copy();
    cfg.budget = 0;
    expect_reject(cfg, VAL_ILLEGAL_FIELD, 0, "BUDGET 0");
    cfg = good.copy();
    cfg.det_floor = 0;
    expect_reject(cfg, VAL_ILLEGAL_FIELD, 0, "DET_FLOOR 0");
    cfg = good.copy();
    cfg.det_floor = 1 << 23;
    expect_reject(cfg, VAL_ILLEGAL_FIELD, 0, "DET_FLOOR 2^23");

    // Illegal descriptor fields
    cfg = good.copy();
    cfg.set_alloc(4, 1, 1, n - 3, 2, 0, all_antennas());
    expect_reject(cfg, VAL_ILLEGAL_FIELD, 4, "GRAN 3", 4, {
                  7'd0, 9'(n - 3), 6'd0, 2'd3, 4'd1, 3'd0, 1'b1});
    cfg = good.copy();
    cfg.set_alloc(6, env.nlayer + 1, 1, n - 3, 2, 0, all_antennas());
    expect_reject(cfg, VAL_ILLEGAL_FIELD, 6, "LAYERS above NLAYER");
    cfg = good.copy();
    cfg.set_alloc(7, 0, 1, n - 3, 2, 0, all_antennas());
    expect_reject(cfg, VAL_ILLEGAL_FIELD, 7, "LAYERS 0");
    cfg = good.copy();
    cfg.set_alloc(9, 1, 1, n - 3, 0, 0, all_antennas());
    expect_reject(cfg, VAL_ILLEGAL_FIELD, 9, "PRB_COUNT 0");

    // PRB range, by the descriptor and by a smaller carrier
    cfg = good.copy();
    cfg.set_alloc(2, 1, 2, n - 3, 4, 0, all_antennas());
    expect_reject(cfg, VAL_PRB_RANGE, 2, "PRB_START + PRB_COUNT above NRB");
    cfg = good.copy();
    cfg.nrb = n - 4;
    expect_reject(cfg, VAL_PRB_RANGE, 1, "NRB below an allocation's end");

    // Layers against enabled antennas
    cfg = good.copy();
    cfg.set_alloc(5, 2, 1, n - 3, 2, 0, one_antenna);
    expect_reject(cfg, VAL_LAYERS_ANT, 5, "2 layers on one enabled antenna");

    // Overlap with a lower index
    cfg = good.copy();
    cfg.set_alloc(3, 1, 4, n / 2 - 3, 2, 0, all_antennas());
    expect_reject(cfg, VAL_OVERLAP, 3, "overlap with allocation 0");

    // First fault in index order, and illegal field ahead of PRB range in one allocation
    cfg = good.copy();
    cfg.set_alloc(2, 1, 1, 0, 1, 0, all_antennas());
    cfg.set_alloc(8, 0, 1, n - 3, 2, 0, all_antennas());
    expect_reject(cfg, VAL_OVERLAP, 2, "overlap at 2 ahead of an illegal field at 8");
    cfg = good.copy();
    cfg.set_alloc(3, 0, 1, n - 3, 9, 0, all_antennas());
    expect_reject(cfg, VAL_ILLEGAL_FIELD, 3, "LAYERS 0 and PRB range in one allocation");

    // Over budget
    cfg = good.copy();
    cfg.budget = 1;
    expect_reject(cfg, VAL_OVER_BUDGET, first_block_alloc(cfg), "BUDGET 1");

    // A disabled descriptor with illegal fields is ignored
    last = good.copy();
    last.out_shift = 11;
    last.layers[10] = 0;
    last.gran[10] = 4;
    last.prb_start[10] = 0;
    last.prb_count[10] = 500;
    env.write_cfg(last);
    env.commit(last);
    env.check_commit_status();
    env.state.check(env.commit_code == VAL_OK && env.commit_pending,
                    "table with a disabled illegal descriptor was not accepted");
  endtask

  virtual task run();
    tb_slot_cfg good = good_cfg();
    show_cfg(good);
    setup();
    env.configure(good);
    env.strobe.start(first_slot, 20);
    traffic_on = 1'b1;
    fork
      traffic(slots, data_syms);
      begin
        env.wait_boundary();
        faults();
      end
    join
    env.drain();
    env.check_counters();
    check_accounting();
    env.state.check(env.commits_rejected == rejects && env.commits_applied == 2, $sformatf(
                    "%0d rejected and %0d applied, expected %0d and 2",
                    env.commits_rejected,
                    env.commits_applied,
                    rejects
                    ));
    report();
  endtask
endclass
