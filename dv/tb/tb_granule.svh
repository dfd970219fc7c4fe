// Estimate granule or covariance entry

class tb_granule;
  int slot_tag;
  int epoch;
  int alloc;
  int gidx;
  int beats;
  longint first_beat;
  int h[512];

  // Covariance entry: raw beat words, header first, and the interferer behind its R
  bit cov;
  int raw[544];
  int user_high;
  real interferer[64];
  real interferer_power;

  function new(int slot_tag, int epoch, int alloc, int gidx);
    this.slot_tag = slot_tag;
    this.epoch = epoch;
    this.alloc = alloc;
    this.gidx = gidx;
    foreach (h[i]) h[i] = 0;
    foreach (raw[i]) raw[i] = 0;
    foreach (interferer[i]) interferer[i] = 0.0;
    interferer_power = 0.0;
  endfunction

  // Bits 31:25 carry the entry kind and whatever a test sets in user_high
  function logic [31:0] user();
    logic [6:0] high = 7'(user_high) | 7'(cov);
    return {high, 9'(gidx), 4'(alloc), 4'(epoch), 8'(slot_tag)};
  endfunction

  function tb_granule copy();
    tb_granule other = new(slot_tag, epoch, alloc, gidx);
    other.beats = beats;
    other.h = h;
    other.cov = cov;
    other.raw = raw;
    other.user_high = user_high;
    other.interferer = interferer;
    other.interferer_power = interferer_power;
    return other;
  endfunction
endclass
