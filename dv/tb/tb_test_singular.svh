// Near-singular granules

// Blocks handed to each INV2 of a granule's inverter program, in program order
import "DPI-C" function int dn_c_pivots(
  input int nant,
  input int nlayer,
  input int layers,
  input int unsigned mask,
  input int unsigned noise_var,
  input int unsigned det_floor,
  input int h[512],
  output int a[4],
  output int d[4],
  output longint block_det[4],
  output longint det[4],
  output int flag[4]
);

class tb_test_singular extends tb_test;
  localparam int SCHUR_ALLOC = 4;
  localparam int SEARCH_LIMIT = 32;

  tb_slot_cfg cfg;
  int wide;
  int tag;
  tb_symbol symbol;

  // Schur granules whose innermost block has a negative determinant, and their REs at the output
  tb_weights negative[int];
  int seen[int];
  int schur_outputs;

  function new(tb_env env, string name);
    super.new(env, name);
  endfunction

  // Zero the second column, copy the first into the second, zero the whole matrix, or above
  // P = 2 copy the first column into the last, so that only the Schur complement is singular
  function void degrade(tb_granule g);
    for (int k = 0; k < env.nant; k++) begin
      int e = k * env.nlayer;
      case (g.alloc)
        0: begin
          g.h[2*(e+1)]   = 0;
          g.h[2*(e+1)+1] = 0;
        end
        1: begin
          g.h[2*(e+1)]   = g.h[2*e];
          g.h[2*(e+1)+1] = g.h[2*e+1];
        end
        2: begin
          for (int l = 0; l < env.nlayer; l++) begin
            g.h[2*(e+l)]   = 0;
            g.h[2*(e+l)+1] = 0;
          end
        end
        SCHUR_ALLOC: begin
          g.h[2*(e+wide-1)]   = g.h[2*e];
          g.h[2*(e+wide-1)+1] = g.h[2*e+1];
        end
        default: ;
      endcase
    end
  endfunction

  // Read the block of the last INV2 that the model ran for a granule
  function void innermost(tb_granule g, output int a_last, output int d_last,
                          output longint block_det_last, output longint det_last,
                          output int flag_last);
    int a[4], d[4], flag[4];
    longint block_det[4], det[4];
    int layers = cfg.layers[g.alloc];
    int want = (layers > 4) ? 4 : ((layers > 2) ? 2 : 1);
    int count = dn_c_pivots(
        env.nant,
        env.nlayer,
        layers,
        cfg.ant_mask[g.alloc],
        cfg.noise_var[g.alloc],
        cfg.det_floor,
        g.h,
        a,
        d,
        block_det,
        det,
        flag
    );
    env.state.check(
        count == want, $sformatf(
        "model ran %0d INV2 for a granule of %0d layers, expected %0d", count, layers, want));
    a_last = a[want-1];
    d_last = d[want-1];
    block_det_last = block_det[want-1];
    det_last = det[want-1];
    flag_last = flag[want-1];
  endfunction

  // Draw new channels for a Schur granule until the innermost block has a negative pivot d, which
  // makes its determinant negative too
  function void search_negative(tb_granule g);
    int a, d, flag;
    longint block_det, det;
    int tries = 1;
    innermost(g, a, d, block_det, det, flag);
    while (d >= 0 && tries < SEARCH_LIMIT) begin
      stim.rayleigh(g, cfg.layers[g.alloc]);
      degrade(g);
      innermost(g, a, d, block_det, det, flag);
      tries++;
    end
    env.state.check(d < 0 && block_det < 0, $sformatf(
                    "allocation %0d granule %0d: none of %0d channels gives a negative Schur pivot (last a %0d, d %0d, determinant %0d)",
                    g.alloc,
                    g.gidx,
                    SEARCH_LIMIT,
                    a,
                    d,
                    block_det
                    ));
    $display("allocation %0d granule %0d: negative Schur pivot on channel draw %0d", g.alloc,
             g.gidx, tries);
  endfunction

  // Keep the model weights of every Schur granule whose innermost determinant is negative
  function void record_pivots(tb_granule list[$]);
    foreach (list[p]) begin
      int a, d, flag;
      longint block_det, det;
      int a24[128], inv_blk[128], inv_bexp[16];
      int sigma_m;
      tb_weights res;
      if (list[p].alloc != SCHUR_ALLOC) continue;
      innermost(list[p], a, d, block_det, det, flag);
      $display(
          "allocation %0d granule %0d: innermost INV2 block a %0d, d %0d, determinant %0d, %0d with floored pivots, flag %0d",
          SCHUR_ALLOC, list[p].gidx, a, d, block_det, det, flag);
      if (block_det >= 0) continue;

      // A negative determinant must reach the floor and flag the granule
      env.state.check(flag == 1, $sformatf(
                      "granule %0d: negative determinant %0d not floored in the model", p, block_det
                      ));
      res = new();
      dn_c_granule(env.nant, env.nlayer, cfg.layers[SCHUR_ALLOC], cfg.ant_mask[SCHUR_ALLOC],
                   cfg.noise_var[SCHUR_ALLOC], cfg.det_floor, list[p].h, res.hexp, a24, res.aexp,
                   sigma_m, inv_blk, inv_bexp, res.w, res.wexp, res.sinr, res.flags);
      env.state.check(res.flags[0] == 1'b1, $sformatf(
                      "granule %0d: negative Schur pivot but not near-singular in the model", p));
      negative[p] = res;
      seen[p] = 0;
    end
    env.state.check(negative.size() > 0, "no Schur granule reaches a negative pivot");
    $display("%0d of %0d Schur granules reach a negative pivot", negative.size(), cfg.gran_count(
             SCHUR_ALLOC));
  endfunction

  // Compare an output RE of a granule with a negative Schur pivot with the floored model weights
  function void check_schur_re();
    dn_out_user_t got = dn_out_user_t'(env.out_vif.tuser);
    logic [255:0] want_data = '0;
    int out[16];
    int index, pos, sc;
    tb_weights res;
    if (int'(got.alloc) != SCHUR_ALLOC || int'(got.slot) != tag) return;
    index = schur_outputs++;
    env.state.check(index < cfg.prb_count[SCHUR_ALLOC] * SC_PER_PRB, $sformatf(
                    "allocation %0d RE %0d at the output, beyond the allocation", SCHUR_ALLOC, index
                    ));
    pos = cfg.list_base(SCHUR_ALLOC) + index / (SC_PER_PRB * cfg.gran[SCHUR_ALLOC]);
    if (!negative.exists(pos)) return;
    sc  = cfg.prb_start[SCHUR_ALLOC] * SC_PER_PRB + index;
    res = negative[pos];
    dn_c_equalize(env.nant, wide, res.w, res.wexp, cfg.out_shift, symbol.re[sc].y, out);
    for (int l = 0; l < 8; l++) begin
      want_data[32*l+:16] = 16'(out[2*l]);
      want_data[32*l+16+:16] = 16'(out[2*l+1]);
    end

    // Flag, floored SINR and equalized data of the granule
    env.state.check(got.flags == FLAG_W'(1 << FLAG_NEAR_SINGULAR), $sformatf(
                    "subcarrier %0d of granule %0d: flags 0x%02h, expected NEAR_SINGULAR alone",
                    sc,
                    pos,
                    got.flags
                    ));
    for (int l = 0; l < NLAYER_LIMIT; l++) begin
      int want = (l < wide) ? res.sinr[l] : 0;
      env.state.check(int'(got.sinr[l]) == want, $sformatf(
                      "subcarrier %0d of granule %0d: SINR of layer %0d is 0x%04h, model 0x%04h",
                      sc,
                      pos,
                      l,
                      got.sinr[l],
                      want
                      ));
    end
    env.state.check(env.out_vif.tdata[255:0] == want_data, $sformatf(
                    "subcarrier %0d of granule %0d: data\n  got  %h\n  want %h",
                    sc,
                    pos,
                    env.out_vif.tdata[255:0],
                    want_data
                    ));
    seen[pos]++;
  endfunction

  task watch_schur();
    forever begin
      @(posedge env.ctl.clk);
      if (env.ctl.rst_n && env.out_vif.tvalid && env.out_vif.tready) check_schur_re();
    end
  endtask

  virtual task run();
    tb_granule list[$];
    tb_slot_rec rec;
    logic [31:0] value;
    longint covered = 0;
    int zero;
    bit schur;

    // P = 2 by default, every case at the requested count above two layers
    cfg   = base_cfg();
    wide  = (layers > 2) ? layers : 2;
    zero  = (layers > 2) ? layers : 1;
    schur = layers > 2;

    // Noise-free allocations, one per case, beside a regular one
    cfg.set_alloc(0, wide, 1, 0, 4, 0, all_antennas());
    cfg.set_alloc(1, wide, 1, 5, 4, 0, all_antennas());
    cfg.set_alloc(2, zero, 1, 10, 4, 0, all_antennas());
    cfg.set_alloc(3, wide, 2, 15, 6, stim.noise_for(snr_db), all_antennas());
    if (schur) cfg.set_alloc(SCHUR_ALLOC, wide, 1, 21, 4, 0, all_antennas());
    $display("singular cases at %0d layers, zero matrix at %0d", wide, zero);
    setup();
    env.axil.write_check(REG_IRQ_ENABLE, 32'(1 << IRQ_NEAR_SINGULAR));
    env.configure(cfg);
    env.strobe.start(first_slot, 20);
    env.wait_boundary();
    tag = env.sb.current().slot_num;
    stim.make_granules(cfg, tag, env.epoch, list);

    // Degrade every granule, and search the first Schur granule to a negative pivot
    foreach (list[p]) begin
      degrade(list[p]);
      if (list[p].alloc == SCHUR_ALLOC && list[p].gidx == 0) search_negative(list[p]);
    end
    if (schur) record_pivots(list);
    else $display("no Schur complement at P = 2");

    foreach (list[p]) env.est.send(list[p]);
    symbol = stim.make_symbol(cfg, list, tag, 0, env.epoch);
    if (schur) begin
      fork
        watch_schur();
      join_none
    end
    env.smp.send(symbol);
    env.drain();
    env.check_counters();

    // Every degenerate granule must have been flagged by the model and the design
    rec = env.sb.current();
    for (int p = 0; p < rec.nlist; p++) begin
      tb_weights res = rec.result[p];
      int a = rec.list_alloc[p];
      env.state.check(res != null, $sformatf("granule %0d not received", p));
      if (a < 3 || a == SCHUR_ALLOC) begin
        env.state.check(res.flags[0] == 1'b1, $sformatf(
                        "allocation %0d granule %0d not near-singular in the model", a, p));
      end
    end

    // Check that every RE left equalized, the degenerate ones with the floor
    for (int a = 0; a < NALLOC; a++) if (cfg.enable[a]) covered += cfg.prb_count[a] * SC_PER_PRB;
    env.state.check(env.sb.ctr[CTR_RE_EQUALIZED] == covered && env.sb.outputs == covered, $sformatf(
                    "%0d REs out and %0d equalized, expected %0d",
                    env.sb.outputs,
                    env.sb.ctr[CTR_RE_EQUALIZED],
                    covered
                    ));

    // Check the REs of each negative pivot, the counter and the interrupt
    if (schur) begin
      env.state.check(schur_outputs == cfg.prb_count[SCHUR_ALLOC] * SC_PER_PRB, $sformatf(
                      "%0d REs of allocation %0d at the output, expected %0d",
                      schur_outputs,
                      SCHUR_ALLOC,
                      cfg.prb_count[SCHUR_ALLOC] * SC_PER_PRB
                      ));
      foreach (negative[p]) begin
        env.state.check(seen[p] == SC_PER_PRB * cfg.gran[SCHUR_ALLOC], $sformatf(
                        "granule %0d: %0d REs compared at the output, expected %0d",
                        p,
                        seen[p],
                        SC_PER_PRB * cfg.gran[SCHUR_ALLOC]
                        ));
        $display("granule %0d: %0d REs out with NEAR_SINGULAR and the floored weights", p, seen[p]);
      end
    end
    env.axil.read_check(REG_CTR_BASE + 12'(4 * CTR_GRAN_SINGULAR), value);
    env.state.check(value == 32'(env.sb.ctr[CTR_GRAN_SINGULAR]), $sformatf(
                    "counter %0d is %0d, the model flags %0d granules",
                    CTR_GRAN_SINGULAR,
                    value,
                    env.sb.ctr[CTR_GRAN_SINGULAR]
                    ));
    env.axil.read_check(REG_IRQ_STATUS, value);
    env.state.check(value[IRQ_NEAR_SINGULAR] == 1'b1, $sformatf(
                    "interrupt status 0x%03h without NEAR_SINGULAR", value[IRQ_W-1:0]));
    env.state.wait_cycles(2);
    env.state.check(env.ctl.irq == 1'b1, "irq low with NEAR_SINGULAR set and enabled");
    $display("[%0d] counter %0d = %0d, interrupt status 0x%03h, irq high", env.state.cycle(),
             CTR_GRAN_SINGULAR, env.sb.ctr[CTR_GRAN_SINGULAR], value[IRQ_W-1:0]);
    report();
  endtask
endclass
