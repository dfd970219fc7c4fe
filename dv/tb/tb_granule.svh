// Estimate granule

class tb_granule;
  int slot_tag;
  int epoch;
  int alloc;
  int gidx;
  int beats;
  longint first_beat;
  int h[512];

  function new(int slot_tag, int epoch, int alloc, int gidx);
    this.slot_tag = slot_tag;
    this.epoch = epoch;
    this.alloc = alloc;
    this.gidx = gidx;
    foreach (h[i]) h[i] = 0;
  endfunction

  function logic [31:0] user();
    return {7'd0, 9'(gidx), 4'(alloc), 4'(epoch), 8'(slot_tag)};
  endfunction
endclass
