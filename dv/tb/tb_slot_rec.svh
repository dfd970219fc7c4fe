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
    result = new[nlist];
    missing = new[nlist];
    unplanned = new[nlist];
    either = new[nlist];
    taken = new[nlist];
    foreach (taken[p]) taken[p] = -1;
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

  // Mark every outstanding granule missing and return how many
  function int close_intake();
    int marked = 0;
    if (intake_closed) return 0;
    for (int p = 0; p < nlist; p++) begin
      if (result[p] == null && !missing[p]) begin
        missing[p] = 1'b1;
        marked++;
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
