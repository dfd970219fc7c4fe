// Channel and sample generation

class tb_stimulus;
  int  nant;
  int  nlayer;
  real amplitude;
  int  sat_count;

  // Interference of IRC allocations: interference-to-noise ratio per antenna, and the spread of
  // the per-antenna gain error of the receive chain seen by the channel estimator
  real inr_db;
  real gain_error;

  function new(int nant, int nlayer);
    this.nant   = nant;
    this.nlayer = nlayer;
    amplitude   = 3000.0;
    inr_db      = 20.0;
    gain_error  = 0.0;
  endfunction

  static function real uniform();
    return ($itor($urandom) + 1.0) / 4294967297.0;
  endfunction

  static function real gauss();
    return $sqrt(-2.0 * $ln(uniform())) * $cos(6.283185307179586 * uniform());
  endfunction

  function int clip16(real x);
    int v = $rtoi(x >= 0.0 ? x + 0.5 : x - 0.5);
    if (v > 32767 || v < -32767) sat_count++;
    if (v > 32767) return 32767;
    if (v < -32767) return -32767;
    return v;
  endfunction

  // Rayleigh granule with unit-power layers scaled to the amplitude
  function void rayleigh(tb_granule g, int layers);
    for (int k = 0; k < nant; k++) begin
      for (int l = 0; l < nlayer; l++) begin
        int e = k * nlayer + l;
        if (l < layers) begin
          g.h[2*e]   = clip16(amplitude * gauss() / $sqrt(2.0));
          g.h[2*e+1] = clip16(amplitude * gauss() / $sqrt(2.0));
        end else begin
          g.h[2*e]   = int'($urandom_range(200)) - 100;
          g.h[2*e+1] = int'($urandom_range(200)) - 100;
        end
      end
    end
  endfunction

  // Noise variance in LSB squared for an input SNR per layer and antenna
  function int unsigned noise_for(real snr_db);
    return int'(amplitude * amplitude / (10.0 ** (snr_db / 10.0)));
  endfunction

  // Covariance entry of one group: an interferer on every antenna, and R estimated as the testbench
  // channel estimator does from the DMRS residuals y - H s, 12 per PRB of the group
  function tb_granule make_cov(tb_slot_cfg cfg, int a, int group, int slot_tag, int epoch);
    tb_granule entry = new(slot_tag, epoch, a, group);
    int prbs = cfg.prb_count[a] - group * cfg.cov_prbs[a];
    int samples;
    real sigma = $sqrt($itor(cfg.noise_var[a]) / 2.0);
    real gain[32];
    real r_re[32][32];
    real r_im[32][32];
    real res_re[32];
    real res_im[32];
    int dexp[32];

    // With NOISE_VAR = 0 the interferer is set against the noise of a 30 dB SNR, so that R has rank
    // one
    entry.cov = 1'b1;
    entry.interferer_power = (cfg.noise_var[a] > 0) ? $itor(cfg.noise_var[a]) :
        amplitude * amplitude / 1000.0;
    entry.interferer_power *= 10.0 ** (inr_db / 10.0);
    for (int k = 0; k < nant; k++) begin
      entry.interferer[2*k] = $sqrt(entry.interferer_power / 2.0) * gauss();
      entry.interferer[2*k+1] = $sqrt(entry.interferer_power / 2.0) * gauss();
      gain[k] = 1.0 + gain_error * gauss();
    end

    // Sample covariance of the residuals
    if (prbs > cfg.cov_prbs[a]) prbs = cfg.cov_prbs[a];
    samples = prbs * SC_PER_PRB;
    for (int i = 0; i < nant; i++) begin
      for (int j = 0; j < nant; j++) begin
        r_re[i][j] = 0.0;
        r_im[i][j] = 0.0;
      end
    end
    for (int n = 0; n < samples; n++) begin
      real q_re = ($urandom_range(1) != 0) ? 0.7071067811865476 : -0.7071067811865476;
      real q_im = ($urandom_range(1) != 0) ? 0.7071067811865476 : -0.7071067811865476;
      for (int k = 0; k < nant; k++) begin
        res_re[k] = gain[k] * (sigma * gauss() + entry.interferer[2*k] * q_re -
                               entry.interferer[2*k+1] * q_im);
        res_im[k] = gain[k] * (sigma * gauss() + entry.interferer[2*k] * q_im +
                               entry.interferer[2*k+1] * q_re);
      end
      for (int i = 0; i < nant; i++) begin
        for (int j = i; j < nant; j++) begin
          r_re[i][j] += (res_re[i] * res_re[j] + res_im[i] * res_im[j]) / samples;
          r_im[i][j] += (res_im[i] * res_re[j] - res_re[i] * res_im[j]) / samples;
        end
      end
    end

    // Exponents that bring each diagonal of M just under 2^14.5
    for (int k = 0; k < nant; k++) begin
      real bits = (r_re[k][k] > 1.0) ? $ln(r_re[k][k]) / $ln(2.0) : 0.0;
      int  d = $rtoi($ceil((bits - 14.5) / 2.0));
      dexp[k] = (d < -16) ? -16 : (d > 15) ? 15 : d;
      entry.raw[k/2] |= (dexp[k] & 32'h1F) << (16 * (k % 2));
    end
    for (int i = 0; i < nant; i++) begin
      for (int j = i; j < nant; j++) begin
        int  e = i * nant - i * (i - 1) / 2 + (j - i);
        real scale = 2.0 ** (-(dexp[i] + dexp[j]));
        int  m_re = clip16(r_re[i][j] * scale);
        int  m_im = (i == j) ? 0 : clip16(r_im[i][j] * scale);
        entry.raw[16+e] = (m_re & 32'hFFFF) | (m_im << 16);
      end
    end
    return entry;
  endfunction

  // Covariance entries of the IRC allocations in list order
  function void make_covs(tb_slot_cfg cfg, int slot_tag, int epoch, ref tb_granule list[$]);
    for (int a = 0; a < NALLOC; a++) begin
      for (int g = 0; g < cfg.cov_count(a); g++)
      list.push_back(make_cov(cfg, a, g, slot_tag, epoch));
    end
  endfunction

  // One entry per list position of the slot, covariance entries first
  function void make_granules(tb_slot_cfg cfg, int slot_tag, int epoch, ref tb_granule list[$]);
    list.delete();
    make_covs(cfg, slot_tag, epoch, list);
    for (int a = 0; a < NALLOC; a++) begin
      for (int g = 0; g < cfg.gran_count(a); g++) begin
        tb_granule granule = new(slot_tag, epoch, a, g);
        rayleigh(granule, cfg.layers[a]);
        list.push_back(granule);
      end
    end
  endfunction

  // QPSK layer symbols through the granule channel plus noise
  function tb_symbol make_symbol(tb_slot_cfg cfg, tb_granule list[$], int slot_tag, int sym,
                                 int epoch);
    tb_symbol symbol = new(slot_tag, sym, epoch);
    real s_re[8], s_im[8];
    for (int sc = 0; sc < cfg.nrb * SC_PER_PRB; sc++) begin
      tb_re re = new();
      int prb = sc / SC_PER_PRB;
      int a = cfg.alloc_of_prb(prb);
      tb_granule g = null;
      tb_granule cov = null;
      real sigma = 0.0;
      int layers = 0;
      real q_re = 0.0;
      real q_im = 0.0;
      if (a >= 0) begin
        int gidx = (prb - cfg.prb_start[a]) / cfg.gran[a];
        int pos = cfg.list_base(a) + gidx;
        if (pos < list.size()) g = list[pos];
        if (cfg.irc[a]) begin
          int cpos = cfg.cov_base(a) + cfg.cov_of_gran(a, gidx);
          if (cpos < list.size() && list[cpos].cov) cov = list[cpos];
        end

        // Draw the interfering symbol only for IRC allocations, so MMSE tables keep their draws
        if (cov != null) begin
          q_re = ($urandom_range(1) != 0) ? 0.7071067811865476 : -0.7071067811865476;
          q_im = ($urandom_range(1) != 0) ? 0.7071067811865476 : -0.7071067811865476;
        end
        layers = cfg.layers[a];
        sigma  = $sqrt($itor(cfg.noise_var[a]) / 2.0);
      end else begin
        sigma = amplitude;
      end
      for (int l = 0; l < layers; l++) begin
        s_re[l] = ($urandom_range(1) != 0) ? 0.7071067811865476 : -0.7071067811865476;
        s_im[l] = ($urandom_range(1) != 0) ? 0.7071067811865476 : -0.7071067811865476;
      end
      for (int k = 0; k < 32; k++) begin
        real yr = 0.0, yi = 0.0;
        if (k < nant) begin
          if (g != null) begin
            for (int l = 0; l < layers; l++) begin
              int e = k * nlayer + l;
              yr += $itor(g.h[2*e]) * s_re[l] - $itor(g.h[2*e+1]) * s_im[l];
              yi += $itor(g.h[2*e]) * s_im[l] + $itor(g.h[2*e+1]) * s_re[l];
            end
          end
          yr += sigma * gauss();
          yi += sigma * gauss();
          if (cov != null) begin
            yr += cov.interferer[2*k] * q_re - cov.interferer[2*k+1] * q_im;
            yi += cov.interferer[2*k] * q_im + cov.interferer[2*k+1] * q_re;
          end
        end
        re.y[2*k]   = (k < nant) ? clip16(yr) : 0;
        re.y[2*k+1] = (k < nant) ? clip16(yi) : 0;
      end
      symbol.re.push_back(re);
    end
    return symbol;
  endfunction
endclass
