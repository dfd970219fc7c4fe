// Slot configuration as software writes it

class tb_slot_cfg;
  int nrb;
  int budget;
  int unsigned det_floor;
  int out_shift;
  bit enable[NALLOC];
  int layers[NALLOC];
  int gran[NALLOC];
  bit irc[NALLOC];
  int cov_prbs[NALLOC];
  int prb_start[NALLOC];
  int prb_count[NALLOC];
  int unsigned noise_var[NALLOC];
  int unsigned ant_mask[NALLOC];

  // Start from the reset values
  function new(int nrb_max);
    nrb = nrb_max;
    budget = int'(BUDGET_RESET);
    det_floor = FLOOR_RESET;
    out_shift = int'(OSHIFT_RESET);
    foreach (enable[a]) begin
      enable[a] = 1'b0;
      layers[a] = 0;
      gran[a] = 1;
      irc[a] = 1'b0;
      cov_prbs[a] = 4;
      prb_start[a] = 0;
      prb_count[a] = 0;
      noise_var[a] = 0;
      ant_mask[a] = 0;
    end
  endfunction

  function tb_slot_cfg copy();
    tb_slot_cfg other = new(nrb);
    other.budget = budget;
    other.det_floor = det_floor;
    other.out_shift = out_shift;
    other.enable = enable;
    other.layers = layers;
    other.gran = gran;
    other.irc = irc;
    other.cov_prbs = cov_prbs;
    other.prb_start = prb_start;
    other.prb_count = prb_count;
    other.noise_var = noise_var;
    other.ant_mask = ant_mask;
    return other;
  endfunction

  function void set_alloc(int a, int layer_count, int gran_prbs, int start, int count,
                          int unsigned noise, int unsigned mask);
    enable[a] = 1'b1;
    layers[a] = layer_count;
    gran[a] = gran_prbs;
    prb_start[a] = start;
    prb_count[a] = count;
    noise_var[a] = noise;
    ant_mask[a] = mask;
  endfunction

  // Make an allocation IRC with covariance groups of group_prbs PRBs
  function void set_irc(int a, int group_prbs);
    irc[a] = 1'b1;
    cov_prbs[a] = group_prbs;
  endfunction

  // Descriptor words as the register map packs them
  function logic [31:0] desc_word(int a, int w);
    logic [1:0] code;
    logic [1:0] group_code;
    code = (gran[a] == 4) ? 2'd2 : (gran[a] == 2) ? 2'd1 : 2'd0;
    group_code = (cov_prbs[a] == 32) ? 2'd3 : (cov_prbs[a] == 16) ? 2'd2 :
        (cov_prbs[a] == 8) ? 2'd1 : 2'd0;
    case (w)
      0:
      return {
        7'd0, 9'(prb_start[a]), 2'd0, group_code, 1'b0, irc[a], code, 4'(layers[a]), 3'd0, enable[a]
      };
      1: return {23'd0, 9'(prb_count[a])};
      2: return noise_var[a];
      default: return ant_mask[a];
    endcase
  endfunction

  function int gran_count(int a);
    if (!enable[a]) return 0;
    return (prb_count[a] + gran[a] - 1) / gran[a];
  endfunction

  // Covariance groups of an IRC allocation, which head the slot list
  function int cov_count(int a);
    if (!enable[a] || !irc[a]) return 0;
    return (prb_count[a] + cov_prbs[a] - 1) / cov_prbs[a];
  endfunction

  function int cov_base(int a);
    int base = 0;
    for (int i = 0; i < a; i++) base += cov_count(i);
    return base;
  endfunction

  function int cov_total();
    return cov_base(NALLOC);
  endfunction

  // Covariance group of granule gidx of an IRC allocation
  function int cov_of_gran(int a, int gidx);
    return gidx * gran[a] / cov_prbs[a];
  endfunction

  function int list_base(int a);
    int base = cov_total();
    for (int i = 0; i < a; i++) base += gran_count(i);
    return base;
  endfunction

  function int list_total();
    return list_base(NALLOC);
  endfunction

  function int alloc_of_prb(int prb);
    foreach (enable[a]) begin
      if (enable[a] && prb >= prb_start[a] && prb < prb_start[a] + prb_count[a]) return a;
    end
    return -1;
  endfunction

  function int last_sc(int a);
    return (prb_start[a] + prb_count[a]) * SC_PER_PRB - 1;
  endfunction
endclass
