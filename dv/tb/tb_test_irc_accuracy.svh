// IRC accuracy and interference rejection

import "DPI-C" function int unsigned dn_d_granule_irc(
  input int nant,
  input int nlayer,
  input int layers,
  input int unsigned ant_mask,
  input int unsigned noise_var,
  input int raw[544],
  input int h[512],
  output real w[512],
  output real beta[8],
  output real sinr[8]
);

class tb_test_irc_accuracy extends tb_test;
  localparam real EQ_ERROR_TARGET_DB = -40.0;
  localparam real SINR_TARGET_DB = 0.3;
  localparam real REJECTION_TARGET_DB = 10.0;
  localparam real HOT_TARGET_DB = 0.5;
  localparam real CONDITION_RANGE_DB = 30.0;

  string case_dir;
  string mode;
  int load_factor;
  string names[$];
  tb_channel_set sets[$];

  // Outputs of the running slot, in the order they left
  logic [255:0] out_data[$];
  logic [159:0] out_user[$];
  bit capturing;

  // Figures of the last run of each set
  real err_db[$];
  real sinr_err_db[$];
  int sinr_count[$];
  int outside_count[$];
  real measured_db[$][8];
  real reference_db[$][8];

  function new(tb_env env, string name);
    super.new(env, name);
    if (!$value$plusargs("cases=%s", case_dir)) case_dir = "dv/tests/cases/irc";
    if (!$value$plusargs("mode=%s", mode)) mode = "accuracy";
    if (!$value$plusargs("load=%d", load_factor)) load_factor = 1;
  endfunction

  // Sets of the build's antenna count that it can carry
  function void pick_sets();
    string a = $sformatf("a%0d", env.nant);
    int counts[4] = '{1, 2, 4, 8};
    int conds[4] = '{0, 10, 20, 30};
    int wide = (env.nant == 8) ? 2 : 4;
    case (mode)
      "reject": names.push_back({"irc_rej_rayleigh_", a, $sformatf("_l%0d_i1_s30", wide)});
      "hot": names.push_back({"irc_hot_rayleigh_", a, $sformatf("_l%0d_i1_s30", wide)});
      default: begin
        foreach (counts[i]) begin
          if (counts[i] > env.nlayer) continue;
          names.push_back({"irc_acc_rayleigh_", a, $sformatf("_l%0d_i%0d_s30", counts[i], i + 1)});
        end
        if (env.nant == 8 || env.nant == 32) begin
          for (int i = 1; i < 4; i++) begin
            if (counts[i] > env.nlayer) continue;
            foreach (conds[c]) begin
              names.push_back(
                  {"irc_acc_correlated_", a, $sformatf("_l%0d_c%0d_i2_s30", counts[i], conds[c])});
            end
          end
        end
      end
    endcase
  endfunction

  // Record every output beat while a slot runs
  task capture();
    forever begin
      @(posedge env.ctl.clk);
      if (capturing && env.out_vif.tvalid && env.out_vif.tready) begin
        out_data.push_back(env.out_vif.tdata[255:0]);
        out_user.push_back(env.out_vif.tuser[159:0]);
      end
    end
  endtask

  function string mode_name(bit irc_on);
    string text = irc_on ? "IRC" : "MMSE";
    return text;
  endfunction

  // Raw entry of each group of a set, from the set's residuals
  function void entries_of(tb_channel_set set, output int raw[$][544]);
    raw.delete();
    for (int grp = 0; grp < set.group_count(); grp++) begin
      real r[2048];
      real carried[2048];
      int entry[544];
      set.covariance(grp, r);
      tb_channel_set::encode_entry(set.nant, r, entry, carried);
      raw.push_back(entry);
    end
  endfunction

  // Run sets from first in one slot, in IRC mode or not, and return the next one
  task run_group(int first, bit irc_on, int unsigned masks[$], output int next);
    tb_slot_cfg cfg = base_cfg();
    tb_granule list[$];
    tb_symbol symbol;
    int prb = 0;
    int tag;
    int a = 0;

    // Place the sets side by side from PRB 0
    next = first;
    while (next < sets.size() && a < NALLOC && prb + sets[next].granules <= env.nrb_max) begin
      cfg.set_alloc(a, sets[next].layers, 1, prb, sets[next].granules,
                    sets[next].noise_var * load_factor, masks[next]);
      if (irc_on) cfg.set_irc(a, sets[next].group_prbs);
      prb += sets[next].granules;
      next++;
      a++;
    end
    env.state.check(next > first, "a channel set does not fit the carrier");
    env.configure(cfg);
    if (!env.strobe.running) env.strobe.start(first_slot, 20);
    env.wait_boundary();
    tag = env.sb.current().slot_num;
    $display("[%0d] slot %0d: sets %0d to %0d, %s mode", env.state.cycle(), tag, first, next - 1,
             mode_name(irc_on));
    out_data.delete();
    out_user.delete();
    capturing = 1'b1;

    // Covariance entries of every group first, then the granules
    for (int s = first; s < next && irc_on; s++) begin
      int raw[$][544];
      entries_of(sets[s], raw);
      foreach (raw[grp]) begin
        tb_granule entry = new(tag, env.epoch, s - first, grp);
        entry.cov = 1'b1;
        entry.raw = raw[grp];
        list.push_back(entry);
        env.est.send(entry);
      end
    end
    for (int s = first; s < next; s++) begin
      for (int g = 0; g < sets[s].granules; g++) begin
        tb_granule granule = new(tag, env.epoch, s - first, g);
        foreach (sets[s].h[g][e]) granule.h[e] = sets[s].h[g][e];
        list.push_back(granule);
        env.est.send(granule);
      end
    end

    // Stored REs first in every PRB, generated ones after them
    symbol = stim.make_symbol(cfg, list, tag, 0, env.epoch);
    for (int s = first; s < next; s++) begin
      int per = sets[s].res_per_granule;
      for (int g = 0; g < sets[s].granules; g++) begin
        for (int r = 0; r < per && r < SC_PER_PRB; r++) begin
          int sc = (cfg.prb_start[s-first] + g) * SC_PER_PRB + r;
          foreach (sets[s].y[g*per+r][k]) symbol.re[sc].y[k] = sets[s].y[g*per+r][k];
        end
      end
    end
    env.smp.send(symbol);
    env.drain();
    capturing = 1'b0;
    env.state.check(out_data.size() == prb * SC_PER_PRB, $sformatf(
                    "slot %0d: %0d REs left, expected %0d", tag, out_data.size(), prb * SC_PER_PRB
                    ));
    for (int s = first; s < next; s++) judge_set(s, cfg.prb_start[s-first] * SC_PER_PRB, masks[s]);
  endtask

  // Compare the stored REs of one set with the double MMSE-IRC and the symbols sent
  function void judge_set(int s, int first_re, int unsigned mask);
    tb_channel_set set = sets[s];
    real scale = 2.0 ** base_cfg().out_shift;
    real err_power = 0.0;
    real ref_power = 0.0;
    real sinr_worst = 0.0;
    int sinr_seen = 0;
    real signal[8];
    real error[8];
    real ref_error[8];
    real rl[2048];
    real carried[2048];
    int raw[$][544];
    entries_of(set, raw);
    outside_count[s] = 0;
    foreach (signal[l]) begin
      signal[l] = 0.0;
      error[l] = 0.0;
      ref_error[l] = 0.0;
    end

    for (int g = 0; g < set.granules; g++) begin
      int grp = g / set.group_prbs;
      real w[512];
      real beta[8];
      real dsinr[8];
      real uw[512];
      real cw[512];
      real cond_db;
      real unused_db;
      bit in_range;
      int entry[544];
      int h[512];
      foreach (h[i]) h[i] = set.h[g][i];
      void'(dn_d_granule_irc(
          env.nant,
          env.nlayer,
          set.layers,
          mask,
          set.noise_var * load_factor,
          raw[grp],
          h,
          w,
          beta,
          dsinr
      ));

      // Double MMSE-IRC on the unquantized R of the estimator, and the IRC Gram condition
      // number on the R that the entry carries
      set.covariance(grp, rl);
      double_irc(set, h, rl, mask, $itor(set.noise_var * load_factor), uw, unused_db);
      tb_channel_set::encode_entry(set.nant, rl, entry, carried);
      double_irc(set, h, carried, mask, $itor(set.noise_var * load_factor), cw, cond_db);
      in_range = cond_db <= CONDITION_RANGE_DB;
      if (!in_range) outside_count[s]++;

      for (int r = 0; r < set.res_per_granule && r < SC_PER_PRB; r++) begin
        int index = first_re + g * SC_PER_PRB + r;
        int y[64];
        real dout[16];
        real uout[16];
        dn_out_user_t user;
        if (index >= out_data.size()) return;
        user = dn_out_user_t'(out_user[index]);
        foreach (y[k]) y[k] = set.y[g*set.res_per_granule+r][k];
        dn_d_equalize(env.nant, set.layers, w, y, dout);
        apply(set, uw, y, uout);
        for (int l = 0; l < set.layers; l++) begin
          real got_re = $itor($signed(out_data[index][32*l+:16])) / scale;
          real got_im = $itor($signed(out_data[index][32*l+16+:16])) / scale;
          real s_re = set.s[g*set.res_per_granule+r][2*l];
          real s_im = set.s[g*set.res_per_granule+r][2*l+1];
          if (in_range) begin
            err_power += (got_re - dout[2*l]) ** 2 + (got_im - dout[2*l+1]) ** 2;
            ref_power += dout[2*l] ** 2 + dout[2*l+1] ** 2;
          end
          signal[l] += s_re ** 2 + s_im ** 2;
          error[l] += (got_re - s_re) ** 2 + (got_im - s_im) ** 2;
          ref_error[l] += (uout[2*l] - s_re) ** 2 + (uout[2*l+1] - s_im) ** 2;
          if (in_range && r == 0 && tb_scoreboard::sinr_has_target(dsinr[l])) begin
            real got_db = 10.0 * $log10(tb_scoreboard::sinr_value(user.sinr[l]));
            real want_db = 10.0 * $log10(dsinr[l]);
            real diff = (got_db > want_db) ? got_db - want_db : want_db - got_db;
            if (diff > sinr_worst) sinr_worst = diff;
            sinr_seen++;
          end
        end
      end
    end
    err_db[s] = (ref_power > 0.0) ? 10.0 * $log10(err_power / ref_power) : 0.0;
    sinr_err_db[s] = sinr_worst;
    sinr_count[s] = sinr_seen;
    for (int l = 0; l < 8; l++) begin
      measured_db[s][l]  = (l < set.layers) ? 10.0 * $log10(signal[l] / error[l]) : 0.0;
      reference_db[s][l] = (l < set.layers) ? 10.0 * $log10(signal[l] / ref_error[l]) : 0.0;
    end
  endfunction

  // Unbiased MMSE-IRC rows (H^H Rl^-1 H + I)^-1 H^H Rl^-1 in double precision, masked
  // antennas replaced by the identity in Rl, weights at [2 * (32 l + k)]
  function void double_irc(tb_channel_set set, int h[512], real r[2048], int unsigned mask,
                           real load, output real w[512], output real cond_db);
    int n = set.nant;
    int layers = set.layers;
    real m[] = new[2 * n * (n + layers)];
    real a[] = new[2 * layers * 2 * layers];
    real b[] = new[2 * n * layers];
    real gram[];
    foreach (w[i]) w[i] = 0.0;

    // Solve Rl B = H for B
    for (int i = 0; i < n; i++) begin
      for (int j = 0; j < n + layers; j++) begin
        int at = 2 * (i * (n + layers) + j);
        m[at]   = 0.0;
        m[at+1] = 0.0;
        if (j < n) begin
          if (mask[i] && mask[j]) begin
            m[at]   = r[2*(32*i+j)] + ((i == j) ? load : 0.0);
            m[at+1] = r[2*(32*i+j)+1];
          end else if (i == j) begin
            m[at] = 1.0;
          end
        end else if (mask[i]) begin
          m[at]   = $itor(h[2*(i*env.nlayer+j-n)]);
          m[at+1] = $itor(h[2*(i*env.nlayer+j-n)+1]);
        end
      end
    end
    gauss_jordan(n, n + layers, m);
    for (int i = 0; i < n; i++) begin
      for (int l = 0; l < layers; l++) begin
        b[2*(i*layers+l)]   = m[2*(i*(n+layers)+n+l)];
        b[2*(i*layers+l)+1] = m[2*(i*(n+layers)+n+l)+1];
      end
    end

    // Invert A = H^H B + I beside the identity
    for (int i = 0; i < layers; i++) begin
      for (int j = 0; j < 2 * layers; j++) begin
        int at = 2 * (i * 2 * layers + j);
        a[at]   = (j == i || j == i + layers) ? 1.0 : 0.0;
        a[at+1] = 0.0;
        if (j >= layers) continue;
        for (int k = 0; k < n; k++) begin
          real hr = mask[k] ? $itor(h[2*(k*env.nlayer+i)]) : 0.0;
          real hi = mask[k] ? -$itor(h[2*(k*env.nlayer+i)+1]) : 0.0;
          a[at] += hr * b[2*(k*layers+j)] - hi * b[2*(k*layers+j)+1];
          a[at+1] += hr * b[2*(k*layers+j)+1] + hi * b[2*(k*layers+j)];
        end
      end
    end
    gram = a;
    gauss_jordan(layers, 2 * layers, a);
    cond_db = 10.0 * $log10(
        largest_eigen(layers, 2 * layers, 0, gram) * largest_eigen(layers, 2 * layers, layers, a));

    // G = A^-1 B^H, each row divided by its gain 1 - [A^-1]_ll
    for (int l = 0; l < layers; l++) begin
      real gain = 1.0 - a[2*(l*2*layers+layers+l)];
      if (gain <= 0.0) continue;
      for (int k = 0; k < n; k++) begin
        real gr = 0.0, gi = 0.0;
        for (int j = 0; j < layers; j++) begin
          real ar = a[2*(l*2*layers+layers+j)];
          real ai = a[2*(l*2*layers+layers+j)+1];
          real br = b[2*(k*layers+j)];
          real bi = -b[2*(k*layers+j)+1];
          gr += ar * br - ai * bi;
          gi += ar * bi + ai * br;
        end
        w[2*(32*l+k)]   = gr / gain;
        w[2*(32*l+k)+1] = gi / gain;
      end
    end
  endfunction

  // Largest eigenvalue of the Hermitian positive definite block at column first of m, by
  // power iteration
  static function real largest_eigen(int rows, int cols, int first, real m[]);
    real v[16];
    real u[16];
    real norm = 0.0;
    foreach (v[i]) v[i] = (i < 2 * rows) ? 1.0 + 0.1 * i : 0.0;
    for (int step = 0; step < 200; step++) begin
      foreach (u[i]) u[i] = 0.0;
      for (int i = 0; i < rows; i++) begin
        for (int j = 0; j < rows; j++) begin
          real mr = m[2*(i*cols+first+j)];
          real mi = m[2*(i*cols+first+j)+1];
          u[2*i] += mr * v[2*j] - mi * v[2*j+1];
          u[2*i+1] += mr * v[2*j+1] + mi * v[2*j];
        end
      end
      norm = 0.0;
      foreach (u[i]) norm += u[i] * u[i];
      norm = $sqrt(norm);
      if (norm == 0.0) return 0.0;
      foreach (v[i]) v[i] = u[i] / norm;
    end
    return norm;
  endfunction

  // Reduce the left rows x rows block of m (rows x cols, complex) to the identity
  static function void gauss_jordan(int rows, int cols, ref real m[]);
    for (int c = 0; c < rows; c++) begin
      int  pivot = c;
      real best = 0.0;
      real pr, pi, mag;

      // Pick the largest pivot of the column
      for (int i = c; i < rows; i++) begin
        real v = m[2*(i*cols+c)] ** 2 + m[2*(i*cols+c)+1] ** 2;
        if (v > best) begin
          best  = v;
          pivot = i;
        end
      end
      if (best == 0.0) continue;
      for (int j = 0; j < cols && pivot != c; j++) begin
        real tr = m[2*(c*cols+j)];
        real ti = m[2*(c*cols+j)+1];
        m[2*(c*cols+j)] = m[2*(pivot*cols+j)];
        m[2*(c*cols+j)+1] = m[2*(pivot*cols+j)+1];
        m[2*(pivot*cols+j)] = tr;
        m[2*(pivot*cols+j)+1] = ti;
      end

      // Scale the pivot row to 1
      mag = m[2*(c*cols+c)] ** 2 + m[2*(c*cols+c)+1] ** 2;
      pr  = m[2*(c*cols+c)] / mag;
      pi  = -m[2*(c*cols+c)+1] / mag;
      for (int j = 0; j < cols; j++) begin
        real vr = m[2*(c*cols+j)];
        real vi = m[2*(c*cols+j)+1];
        m[2*(c*cols+j)]   = vr * pr - vi * pi;
        m[2*(c*cols+j)+1] = vr * pi + vi * pr;
      end

      // Clear the column in every other row
      for (int i = 0; i < rows; i++) begin
        real fr, fi;
        if (i == c) continue;
        fr = m[2*(i*cols+c)];
        fi = m[2*(i*cols+c)+1];
        for (int j = 0; j < cols; j++) begin
          m[2*(i*cols+j)] -= fr * m[2*(c*cols+j)] - fi * m[2*(c*cols+j)+1];
          m[2*(i*cols+j)+1] -= fr * m[2*(c*cols+j)+1] + fi * m[2*(c*cols+j)];
        end
      end
    end
  endfunction

  function void apply(tb_channel_set set, real w[512], int y[64], output real out[16]);
    foreach (out[i]) out[i] = 0.0;
    for (int l = 0; l < set.layers; l++) begin
      for (int k = 0; k < set.nant; k++) begin
        real wr = w[2*(32*l+k)];
        real wi = w[2*(32*l+k)+1];
        out[2*l] += wr * $itor(y[2*k]) - wi * $itor(y[2*k+1]);
        out[2*l+1] += wr * $itor(y[2*k+1]) + wi * $itor(y[2*k]);
      end
    end
  endfunction

  // Run every set once with the given masks and IRC setting
  task run_all(bit irc_on, int unsigned masks[$]);
    int next = 0;
    while (next < sets.size()) run_group(next, irc_on, masks, next);
  endtask

  function int unsigned hot_masked(tb_channel_set set);
    return set.ant_mask & ~(32'd1 << set.hot_antenna);
  endfunction

  virtual task run();
    int unsigned masks[$];
    real irc_db[$][8];

    // Load every set
    pick_sets();
    foreach (names[i]) begin
      tb_channel_set set = new({case_dir, "/", names[i], ".txt"});
      env.state.check(set.load(env.nlayer) && set.irc, {"cannot read interference set ", set.path});
      env.state.check(set.nant == env.nant, {"set for another antenna count: ", names[i]});
      sets.push_back(set);
      masks.push_back(set.ant_mask);
      err_db.push_back(0.0);
      sinr_err_db.push_back(0.0);
      sinr_count.push_back(0);
      outside_count.push_back(0);
      measured_db.push_back('{default: 0.0});
      reference_db.push_back('{default: 0.0});
    end
    $display("mode %s, NOISE_VAR %0d times the noise variance, %0d sets", mode, load_factor,
             sets.size());
    setup();
    fork
      capture();
    join_none

    case (mode)
      // IRC against MMSE on the same channel
      "reject": begin
        real   gains[$];
        string where[$];
        run_all(1'b1, masks);
        foreach (sets[i]) irc_db.push_back(measured_db[i]);
        run_all(1'b0, masks);
        foreach (sets[i]) begin
          for (int l = 0; l < sets[i].layers; l++) begin
            gains.push_back(irc_db[i][l] - measured_db[i][l]);
            where.push_back($sformatf("%s layer %0d", names[i], l));
            $display("%s: IRC %.2f dB, MMSE %.2f dB, %.2f dB above", where[$], irc_db[i][l],
                     measured_db[i][l], gains[$]);
          end
        end
        env.state.check(env.nant == 32, "the rejection target is given for 32 antennas");
        foreach (gains[i]) begin
          env.state.check(
              gains[i] >= REJECTION_TARGET_DB, $sformatf(
              "%s: IRC %.2f dB above MMSE, target %.1f dB", where[i], gains[i], REJECTION_TARGET_DB
              ));
        end
      end

      // The hot chain enabled, then masked
      "hot": begin
        real   diffs[$];
        string where[$];
        for (int pass = 0; pass < 2; pass++) begin
          string state = (pass != 0) ? "masked" : "enabled";
          if (pass == 1) foreach (sets[i]) masks[i] = hot_masked(sets[i]);
          run_all(1'b1, masks);
          foreach (sets[i]) begin
            for (int l = 0; l < sets[i].layers; l++) begin
              real diff = measured_db[i][l] - reference_db[i][l];
              diffs.push_back((diff < 0.0) ? -diff : diff);
              where.push_back(
                  $sformatf("%s chain %0d %s layer %0d", names[i], sets[i].hot_antenna, state, l));
              $display("%s: measured %.2f dB, double %.2f dB", where[$], measured_db[i][l],
                       reference_db[i][l]);
            end
          end
        end
        foreach (diffs[i]) begin
          env.state.check(
              diffs[i] <= HOT_TARGET_DB, $sformatf(
              "%s: %.3f dB from double MMSE-IRC, target %.1f dB", where[i], diffs[i], HOT_TARGET_DB
              ));
        end
      end

      // Accuracy against the double MMSE-IRC on the same Rl
      default: begin
        run_all(1'b1, masks);
        $display("%-40s %6s %8s %9s %14s %5s %8s", "set", "layers", "cond dB", "error dB",
                 "SINR error dB", "SINRs", "outside");
        foreach (sets[i]) begin
          $display("%-40s %6d %8d %9.1f %14.3f %5d %8d", names[i], sets[i].layers, sets[i].cond_db,
                   err_db[i], sinr_err_db[i], sinr_count[i], outside_count[i]);
        end

        // Granules whose IRC Gram matrix is above the condition range are not judged
        foreach (sets[i]) begin
          if (outside_count[i] == sets[i].granules) begin
            $display("%s: every granule above %.0f dB, not judged", names[i], CONDITION_RANGE_DB);
            continue;
          end
          env.state.check(
              err_db[i] <= EQ_ERROR_TARGET_DB, $sformatf(
              "%s: equalized error %.1f dB, target %.1f dB", names[i], err_db[i], EQ_ERROR_TARGET_DB
              ));
          env.state.check(
              sinr_err_db[i] <= SINR_TARGET_DB, $sformatf(
              "%s: SINR error %.3f dB, target %.1f dB", names[i], sinr_err_db[i], SINR_TARGET_DB));
        end
        env.state.check(sinr_count.sum() > 0, "no SINR at or below 30 dB compared in any set");
      end
    endcase
    report();
  endtask
endclass
