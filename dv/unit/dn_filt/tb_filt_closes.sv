// Filter unit test of close bursts behind a busy front end

`include "filt_bench.svh"

module tb_filt_closes;
  filt_run #(
      .NAME("tb_filt_closes"),
      .WATCHDOG(300000),
      .NANT(8),
      .NLAYER(4),
      .FILT_MACS(16),
      .EQ_ANT_PER_CYCLE(4),
      .SEED(20),
      .CLOSE_BURST(1'b1)
  ) u_run ();
endmodule
