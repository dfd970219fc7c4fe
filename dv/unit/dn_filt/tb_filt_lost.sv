// Filter unit test of a bank lost after all its granules have started

`include "filt_bench.svh"

module tb_filt_lost;
  filt_run #(
      .NAME("tb_filt_lost"),
      .WATCHDOG(100000),
      .NANT(8),
      .NLAYER(4),
      .FILT_MACS(1),
      .EQ_ANT_PER_CYCLE(1),
      .SEED(23),
      .LOSS_PROBE(1'b1)
  ) u_run ();
endmodule
