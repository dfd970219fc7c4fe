// Channel estimate stream driver

class tb_est_driver;
  virtual tb_axis_if vif;
  tb_run_state state;
  int nant;
  int nlayer;
  int gap_pct;
  mailbox #(tb_granule) pending;
  int unsigned busy;

  // Cycle in which the last beat of the next granule is offered, where set
  longint last_at = -1;

  function new(virtual tb_axis_if vif, tb_run_state state, int nant, int nlayer);
    this.vif = vif;
    this.state = state;
    this.nant = nant;
    this.nlayer = nlayer;
    pending = new();
  endfunction

  function void idle();
    vif.tvalid <= 1'b0;
    vif.tlast  <= 1'b0;
    vif.tdata  <= '0;
    vif.tuser  <= '0;
  endfunction

  function void send(tb_granule granule);
    busy++;
    void'(pending.try_put(granule));
  endfunction

  function void flush();
    tb_granule granule;
    while (0 != pending.try_get(granule)) busy--;
  endfunction

  function logic [511:0] beat_data(tb_granule granule, int beat);
    logic [511:0] data = '0;
    if (granule.cov) begin
      for (int lane = 0; lane < BEAT_LANES; lane++) data[32*lane+:32] = granule.raw[16*beat+lane];
      return data;
    end
    for (int lane = 0; lane < BEAT_LANES; lane++) begin
      int entry = beat * BEAT_LANES + lane;
      if (entry < nant * nlayer) begin
        data[32*lane+:16]    = 16'(granule.h[2*entry]);
        data[32*lane+16+:16] = 16'(granule.h[2*entry+1]);
      end
    end
    return data;
  endfunction

  task run();
    tb_granule granule;
    int beats;
    forever begin
      pending.get(granule);
      beats = (granule.beats > 0) ? granule.beats :
          granule.cov ? cov_beats(nant) : est_beats(nant, nlayer);
      for (int b = 0; b < beats; b++) begin
        // End a gap at a reset, because a reset of one cycle can pass inside it
        while (gap_pct > 0 && !state.in_reset && $urandom_range(99) < gap_pct) @(posedge vif.clk);
        if (state.in_reset) break;

        // Hold the last beat back to its set cycle
        if (b == beats - 1 && last_at >= 0) begin
          while (state.cycle() + 1 < last_at) @(posedge vif.clk);
          last_at = -1;
        end
        vif.tvalid <= 1'b1;
        vif.tdata  <= beat_data(granule, b);
        vif.tlast  <= (b == beats - 1);
        vif.tuser  <= 160'(granule.user());
        do @(posedge vif.clk); while (!vif.tready && !state.in_reset);
        vif.tvalid <= 1'b0;
      end
      idle();
      busy--;
    end
  endtask
endclass
