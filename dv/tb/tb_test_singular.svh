// Near-singular granules

class tb_test_singular extends tb_test;
  function new(tb_env env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    tb_slot_cfg cfg = base_cfg();
    tb_granule list[$];
    tb_slot_rec rec;
    int tag;
    longint covered = 0;

    // P = 2 by default, every case at the requested count above two layers
    int wide = (layers > 2) ? layers : 2;
    int zero = (layers > 2) ? layers : 1;

    // Noise-free allocations, one per case, beside a regular one
    cfg.set_alloc(0, wide, 1, 0, 4, 0, all_antennas());
    cfg.set_alloc(1, wide, 1, 5, 4, 0, all_antennas());
    cfg.set_alloc(2, zero, 1, 10, 4, 0, all_antennas());
    cfg.set_alloc(3, wide, 2, 15, 6, stim.noise_for(snr_db), all_antennas());
    if (layers > 2) cfg.set_alloc(4, wide, 1, 21, 4, 0, all_antennas());
    $display("singular cases at %0d layers, zero matrix at %0d", wide, zero);
    setup();
    env.configure(cfg);
    env.strobe.start(first_slot, 20);
    env.wait_boundary();
    tag = env.sb.current().slot_num;
    stim.make_granules(cfg, tag, env.epoch, list);

    // Zero the second column, copy the first into the second, zero the whole matrix, and
    // above P = 2 copy the first column into the last, so that only the Schur complement is singular
    foreach (list[p]) begin
      for (int k = 0; k < env.nant; k++) begin
        int e = k * env.nlayer;
        case (list[p].alloc)
          0: begin
            list[p].h[2*(e+1)]   = 0;
            list[p].h[2*(e+1)+1] = 0;
          end
          1: begin
            list[p].h[2*(e+1)]   = list[p].h[2*e];
            list[p].h[2*(e+1)+1] = list[p].h[2*e+1];
          end
          2: begin
            for (int l = 0; l < env.nlayer; l++) begin
              list[p].h[2*(e+l)]   = 0;
              list[p].h[2*(e+l)+1] = 0;
            end
          end
          4: begin
            list[p].h[2*(e+wide-1)]   = list[p].h[2*e];
            list[p].h[2*(e+wide-1)+1] = list[p].h[2*e+1];
          end
          default: ;
        endcase
      end
      env.est.send(list[p]);
    end
    env.smp.send(stim.make_symbol(cfg, list, tag, 0, env.epoch));
    env.drain();
    env.check_counters();

    // Every degenerate granule must have been flagged by the model and the design
    rec = env.sb.current();
    for (int p = 0; p < rec.nlist; p++) begin
      tb_weights res = rec.result[p];
      int a = rec.list_alloc[p];
      env.state.check(res != null, $sformatf("granule %0d not received", p));
      if (a < 3 || a == 4) begin
        env.state.check(res.flags[0] == 1'b1, $sformatf(
                        "allocation %0d granule %0d not near-singular in the model", a, p));
      end
    end

    // Check that every RE left equalized, the degenerate ones with the floor
    for (int a = 0; a < NALLOC; a++) if (cfg.enable[a]) covered += cfg.prb_count[a] * SC_PER_PRB;
    env.state.check(env.sb.ctr[CTR_RE_EQUALIZED] == covered && env.sb.outputs == covered, $sformatf(
                    "%0d REs out and %0d equalized, expected %0d", env.sb.outputs,
                    env.sb.ctr[CTR_RE_EQUALIZED], covered));
    $display("%0d near-singular granules", env.sb.ctr[CTR_GRAN_SINGULAR]);
    report();
  endtask
endclass
