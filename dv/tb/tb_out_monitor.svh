// Output stream monitor and backpressure

class tb_out_monitor;
  virtual tb_axis_if vif;
  tb_scoreboard sb;
  int ready_pct;
  longint beats;

  function new(virtual tb_axis_if vif, tb_scoreboard sb);
    this.vif  = vif;
    this.sb   = sb;
    ready_pct = 100;
  endfunction

  function void idle();
    vif.tready <= 1'b0;
  endfunction

  // Drive tready for the next edge
  function void drive(bit in_reset);
    vif.tready <= !in_reset && ($urandom_range(99) < ready_pct);
  endfunction

  function void sample (longint cycle);
    if (!(vif.tvalid && vif.tready)) return;
    beats++;
    sb.check_out(vif.tdata[255:0], vif.tuser, vif.tlast, cycle);
  endfunction
endclass
