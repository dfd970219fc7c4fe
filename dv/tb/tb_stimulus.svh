// Channel and sample generation

class tb_stimulus;
  int  nant;
  int  nlayer;
  real amplitude;
  int  sat_count;

  function new(int nant, int nlayer);
    this.nant   = nant;
    this.nlayer = nlayer;
    amplitude   = 3000.0;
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

  // One granule per list position of the slot
  function void make_granules(tb_slot_cfg cfg, int slot_tag, int epoch, ref tb_granule list[$]);
    list.delete();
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
      real sigma = 0.0;
      int layers = 0;
      if (a >= 0) begin
        int pos = cfg.list_base(a) + (prb - cfg.prb_start[a]) / cfg.gran[a];
        if (pos < list.size()) g = list[pos];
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
        end
        re.y[2*k]   = (k < nant) ? clip16(yr) : 0;
        re.y[2*k+1] = (k < nant) ? clip16(yi) : 0;
      end
      symbol.re.push_back(re);
    end
    return symbol;
  endfunction
endclass
