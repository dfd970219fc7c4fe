// Sample stream driver

class tb_smp_driver;
  virtual tb_axis_if vif;
  tb_run_state state;
  int nant;
  int gap_pct;
  mailbox #(tb_symbol) pending;
  int unsigned busy;

  // Hold before one beat of one RE until it can be accepted in a set cycle
  int hold_re;
  int hold_beat;
  longint release_at;
  bit held;

  function new(virtual tb_axis_if vif, tb_run_state state, int nant);
    this.vif = vif;
    this.state = state;
    this.nant = nant;
    pending = new();
    hold_re = -1;
    release_at = -1;
  endfunction

  function void hold(int re_index, int beat);
    hold_re = re_index;
    hold_beat = beat;
    release_at = -1;
    held = 1'b0;
  endfunction

  function void idle();
    vif.tvalid <= 1'b0;
    vif.tlast  <= 1'b0;
    vif.tdata  <= '0;
    vif.tuser  <= '0;
  endfunction

  function void send(tb_symbol symbol);
    busy++;
    void'(pending.try_put(symbol));
  endfunction

  // Drop queued symbols after a reset
  function void flush();
    tb_symbol symbol;
    while (0 != pending.try_get(symbol)) busy--;
  endfunction

  function logic [511:0] beat_data(tb_re re, int beat);
    logic [511:0] data = '0;
    for (int lane = 0; lane < BEAT_LANES; lane++) begin
      int ant = beat * BEAT_LANES + lane;
      if (ant < nant) begin
        data[32*lane+:16]    = 16'(re.y[2*ant]);
        data[32*lane+16+:16] = 16'(re.y[2*ant+1]);
      end
    end
    return data;
  endfunction

  task run();
    tb_symbol symbol;
    int beats = smp_beats(nant);
    forever begin
      pending.get(symbol);
      foreach (symbol.re[r]) begin
        for (int b = 0; b < beats; b++) begin
          bit cut = (r == symbol.truncate_at && b == 0);
          bit ends = !symbol.open_end && (r == symbol.re.size() - 1) && (b == beats - 1);
          // End a gap at a reset, because a reset of one cycle can pass inside it
          while (gap_pct > 0 && !state.in_reset && $urandom_range(99) < gap_pct) @(posedge vif.clk);
          if (state.in_reset) break;
          if (r == hold_re && b == hold_beat) begin
            held = 1'b1;
            while (!state.in_reset && (release_at < 0 || state.cycle() + 1 < release_at)) begin
              @(posedge vif.clk);
            end
            held = 1'b0;
            hold_re = -1;
          end
          vif.tvalid <= 1'b1;
          vif.tdata  <= beat_data(symbol.re[r], b);
          vif.tlast  <= cut || ends;
          vif.tuser  <= 160'(symbol.user());
          do @(posedge vif.clk); while (!vif.tready && !state.in_reset);
          vif.tvalid <= 1'b0;
          if (cut) break;
        end
        if (state.in_reset || r == symbol.truncate_at) break;
      end
      idle();
      busy--;
    end
  endtask
endclass
