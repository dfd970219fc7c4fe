// Sample stream monitor

class tb_smp_monitor;
  virtual tb_axis_if vif;
  tb_scoreboard sb;
  int nant;
  int beats_per_re;
  int beat;
  int sc;
  int slot_tag;
  int sym;
  int src_epoch;
  longint sym_start;
  longint beats;
  tb_re re;

  // Beat cycles of the next RE at one subcarrier
  int watch_sc;
  longint re_first;
  longint watch_first;
  longint watch_last;

  function new(virtual tb_axis_if vif, tb_scoreboard sb, int nant);
    this.vif = vif;
    this.sb = sb;
    this.nant = nant;
    beats_per_re = smp_beats(nant);
    restart();
  endfunction

  function void watch(int index);
    watch_sc = index;
    watch_first = -1;
    watch_last = -1;
  endfunction

  function void restart();
    watch(-1);
    beat = 0;
    sc = 0;
    sym_start = -1;
  endfunction

  function void sample (longint cycle);
    if (!(vif.tvalid && vif.tready)) return;
    beats++;
    if (beat == 0) begin
      re = new();
      slot_tag = int'(vif.tuser[7:0]);
      sym = int'(vif.tuser[11:8]);
      src_epoch = int'(vif.tuser[15:12]);
      if (sc == 0) sym_start = cycle;
      re_first = cycle;
    end
    for (int lane = 0; lane < BEAT_LANES; lane++) begin
      int ant = beat * BEAT_LANES + lane;
      if (ant < nant) begin
        re.y[2*ant]   = int'($signed(vif.tdata[32*lane+:16]));
        re.y[2*ant+1] = int'($signed(vif.tdata[32*lane+16+:16]));
      end
    end
    beat++;

    // A tlast before the last beat truncates the RE and ends the symbol
    if (beat == beats_per_re || vif.tlast) begin
      sb.add_re(slot_tag, sym, src_epoch, sc, sym_start, re, beat < beats_per_re, vif.tlast);
      if (sc == watch_sc) begin
        watch_first = re_first;
        watch_last = cycle;
        watch_sc = -1;
      end
      beat = 0;
      sc   = vif.tlast ? 0 : sc + 1;
    end
  endfunction
endclass
