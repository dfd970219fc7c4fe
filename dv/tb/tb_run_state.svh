// Shared run state

class tb_run_state;
  bit in_reset;
  int unsigned errors;
  int unsigned checks;
  virtual tb_ctl_if ctl;

  function new(virtual tb_ctl_if ctl);
    this.ctl = ctl;
    in_reset = 1'b1;
  endfunction

  function longint cycle();
    return ctl.cycle;
  endfunction

  // Count one check and stop on the first failure
  function void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("[%0d] FAIL %s", ctl.cycle, what);
      $display("%0d passed, %0d failed", checks - errors, errors);
      $fatal(1, "check failed: %s", what);
    end
  endfunction

  task wait_cycles(int n);
    repeat (n) @(posedge ctl.clk);
  endtask

  task wait_until(longint target);
    while (ctl.cycle < target) @(posedge ctl.clk);
  endtask
endclass
