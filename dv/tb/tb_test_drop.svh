// Dropped, last-dropped and repeated estimate granules

class tb_test_drop extends tb_test;
  int drop_pos;

  function new(tb_env env, string name);
    super.new(env, name);
    if (!$value$plusargs("drop=%d", drop_pos)) drop_pos = 60;
  endfunction

  // Send the slot's granules with one left out or one sent twice
  task send_estimates(tb_granule list[$], int skip, int repeat_pos);
    foreach (list[p]) begin
      if (p != skip) env.est.send(list[p]);
      if (p == repeat_pos) begin
        tb_granule again = new(list[p].slot_tag, list[p].epoch, list[p].alloc, list[p].gidx);
        stim.rayleigh(again, layers);
        env.est.send(again);
      end
    end
  endtask

  // PRBs of one granule of allocation 0, the last one possibly short
  function int prbs_of(tb_slot_cfg cfg, int index);
    int left = cfg.prb_count[0] - index * cfg.gran[0];
    return (left < cfg.gran[0]) ? left : cfg.gran[0];
  endfunction

  virtual task run();
    tb_slot_cfg cfg = base_cfg();
    tb_granule list[$];
    int last;
    int tag;
    longint missing;
    cfg.set_alloc(0, layers, 2, 0, env.nrb_max, stim.noise_for(snr_db), all_antennas());
    last = cfg.list_total() - 1;
    if (drop_pos > last) drop_pos = last / 2;
    missing = prbs_of(cfg, drop_pos) * SC_PER_PRB + prbs_of(cfg, last) * SC_PER_PRB;
    $display("%0d granules, dropping %0d, then %0d, then repeating %0d", last + 1, drop_pos, last,
             drop_pos);
    env.sb.plan_skip[0][drop_pos] = 1'b1;
    env.sb.plan_skip[1][last] = 1'b1;
    setup();
    env.configure(cfg);
    env.strobe.start(first_slot, 20);

    for (int n = 0; n < 3; n++) begin
      env.wait_boundary();
      tag = env.sb.current().slot_num;
      stim.make_granules(cfg, tag, env.epoch, list);
      case (n)
        0: send_estimates(list, drop_pos, -1);
        1: send_estimates(list, last, -1);
        default: send_estimates(list, -1, drop_pos);
      endcase
      env.smp.send(stim.make_symbol(cfg, list, tag, 0, env.epoch));
      $display("[%0d] slot %0d sent", env.state.cycle(), tag);
    end
    env.drain(300000);
    env.check_counters();
    env.state.check(env.sb.ctr[CTR_RE_MISSING] == missing, $sformatf(
                    "%0d REs flagged EST_MISSING, expected %0d of the two dropped granules",
                    env.sb.ctr[CTR_RE_MISSING], missing));
    env.state.check(env.sb.ctr[CTR_GRAN_ORDER] == 1, "repeated granule not dropped");
    report();
  endtask
endclass
