// Filter unit test, entries the filter never reads

`include "filt_bench.svh"

module tb_filt_unread;
  filt_run #(
      .NAME("tb_filt_unread"),
      .WATCHDOG(100000),
      .NANT(8),
      .NLAYER(4),
      .FILT_MACS(16),
      .EQ_ANT_PER_CYCLE(4),
      .SEED(14),
      .UNREAD_NOISE(1'b1)
  ) u_run ();
endmodule
