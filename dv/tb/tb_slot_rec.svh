// Expected state of one slot

class tb_slot_rec;
  longint index;
  int slot_num;
  int epoch;
  longint boundary;
  tb_slot_cfg cfg;
  int nlist;
  int list_alloc[];
  int list_gidx[];
  bit list_cov[];
  int ncov;
  tb_weights result[];
  bit missing[];
  bit unplanned[];
  bit late_sym[16];
  int last_pos;
  longint last_beat;
  bit intake_closed;
  longint expired;
  bit expiry_late;
  bit aborted;
  bit abort_closed;
  bit closed_at_abort;
  longint abort_cycle;
  longint equalized;

  // Oldest symbol with a waiting RE, and the timed close of the intake
  longint wait_c0;
  longint wait_from;
  longint timed_close;
  bit timer_close;
  bit timer_unsure;

  // Granules that may land on either side of a timed close, and the side the block took
  bit either[];
  int taken[];

  function new(longint index, int slot_num, int epoch, longint boundary, tb_slot_cfg cfg);
    int pos = 0;
    this.index = index;
    this.slot_num = slot_num;
    this.epoch = epoch;
    this.boundary = boundary;
    this.cfg = cfg;
    nlist = cfg.list_total();
    list_alloc = new[nlist];
    list_gidx = new[nlist];
    list_cov = new[nlist];
    ncov = cfg.cov_total();
    result = new[nlist];
    missing = new[nlist];
    unplanned = new[nlist];
    either = new[nlist];
    taken = new[nlist];
    foreach (taken[p]) taken[p] = -1;
    for (int a = 0; a < NALLOC; a++) begin
      for (int g = 0; g < cfg.cov_count(a); g++) begin
        list_alloc[pos] = a;
        list_gidx[pos]  = g;
        list_cov[pos]   = 1'b1;
        pos++;
      end
    end
    for (int a = 0; a < NALLOC; a++) begin
      for (int g = 0; g < cfg.gran_count(a); g++) begin
        list_alloc[pos] = a;
        list_gidx[pos]  = g;
        pos++;
      end
    end
    last_pos = -1;
    last_beat = -1;
    wait_c0 = -1;
    wait_from = -1;
    timed_close = -1;
    expired = -1;
    intake_closed = (nlist == 0);
  endfunction

  function int pos_of(int a, int gidx);
    return cfg.list_base(a) + gidx;
  endfunction

  function int cov_pos_of(int a, int group);
    return cfg.cov_base(a) + group;
  endfunction

  // Whether an entry names a list position: a granule or a group of an enabled allocation
  function bit valid_entry(tb_granule g);
    if (g.alloc >= NALLOC || !cfg.enable[g.alloc]) return 1'b0;
    return g.cov ? g.gidx < cfg.cov_count(g.alloc) : g.gidx < cfg.gran_count(g.alloc);
  endfunction

  function int entry_pos(tb_granule g);
    return g.cov ? cov_pos_of(g.alloc, g.gidx) : pos_of(g.alloc, g.gidx);
  endfunction

  // Mark every outstanding position missing. Returns the granules, with the groups in groups.
  function int close_intake(output int groups);
    int marked = 0;
    groups = 0;
    if (intake_closed) return 0;
    for (int p = 0; p < nlist; p++) begin
      if (result[p] == null && !missing[p]) begin
        missing[p] = 1'b1;
        if (list_cov[p]) groups++;
        else marked++;
      end
    end
    intake_closed = 1'b1;
    return marked;
  endfunction

  function int count_unresolved();
    int n = 0;
    if (intake_closed) return 0;
    for (int p = 0; p < nlist; p++) if (result[p] == null && !missing[p]) n++;
    return n;
  endfunction
endclass
