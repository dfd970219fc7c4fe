// Output stream monitor and backpressure

class tb_out_monitor;
  virtual tb_axis_if vif;
  tb_scoreboard sb;
  int ready_pct;
  longint beats;
  longint last_cycle;

  // Hold tready low once a number of beats has left, until a set cycle
  longint hold_after;
  longint release_at;

  function new(virtual tb_axis_if vif, tb_scoreboard sb);
    this.vif  = vif;
    this.sb   = sb;
    ready_pct = 100;
    hold_after = -1;
  endfunction

  function void hold(longint after, longint free_at);
    hold_after = after;
    release_at = free_at;
  endfunction

  function void idle();
    vif.tready <= 1'b0;
  endfunction

  // Drive tready for the next edge
  function void drive(bit in_reset);
    bit held = hold_after >= 0 && beats >= hold_after && sb.state.cycle() + 1 < release_at;
    vif.tready <= !in_reset && !held && ($urandom_range(99) < ready_pct);
  endfunction

  function void sample (longint cycle);
    if (!(vif.tvalid && vif.tready)) return;
    beats++;
    last_cycle = cycle;
    sb.check_out(vif.tdata[255:0], vif.tuser, vif.tlast, cycle);
  endfunction
endclass
