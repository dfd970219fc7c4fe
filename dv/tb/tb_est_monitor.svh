// Estimate stream monitor

class tb_est_monitor;
  virtual tb_axis_if vif;
  tb_scoreboard sb;
  int nant;
  int nlayer;
  int beat;
  longint beats;
  longint granules;
  tb_granule granule;

  function new(virtual tb_axis_if vif, tb_scoreboard sb, int nant, int nlayer);
    this.vif = vif;
    this.sb = sb;
    this.nant = nant;
    this.nlayer = nlayer;
    restart();
  endfunction

  function void restart();
    beat = 0;
  endfunction

  function void sample (longint cycle);
    if (!(vif.tvalid && vif.tready)) return;
    beats++;
    if (beat == 0) begin
      granule = new(
          int'(vif.tuser[7:0]),
          int'(vif.tuser[11:8]),
          int'(vif.tuser[15:12]),
          int'(vif.tuser[24:16])
      );
      granule.first_beat = cycle;
      granule.user_high = int'(vif.tuser[31:25]);
      granule.cov = sb.is_cov(granule);
    end
    if (granule.cov) begin
      if (beat < cov_beats(nant)) begin
        for (int lane = 0; lane < BEAT_LANES; lane++) begin
          granule.raw[16*beat+lane] = int'(vif.tdata[32*lane+:32]);
        end
      end
    end else begin
      for (int lane = 0; lane < BEAT_LANES; lane++) begin
        int entry = beat * BEAT_LANES + lane;
        if (entry < nant * nlayer) begin
          granule.h[2*entry]   = int'($signed(vif.tdata[32*lane+:16]));
          granule.h[2*entry+1] = int'($signed(vif.tdata[32*lane+16+:16]));
        end
      end
    end
    beat++;
    if (vif.tlast) begin
      granules++;
      sb.granule(granule, beat, cycle);
      beat = 0;
    end
  endfunction
endclass
