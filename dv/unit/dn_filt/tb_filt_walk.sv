// Filter unit test of one granule a slot at the layout size, with boundaries close together

`include "filt_bench.svh"

module tb_filt_walk;
  filt_run #(
      .NAME("tb_filt_walk"),
      .WATCHDOG(300000),
      .NANT(8),
      .NLAYER(4),
      .FILT_MACS(1),
      .EQ_ANT_PER_CYCLE(1),
      .SEED(21),
      .GRANULE_WALK(1'b1)
  ) u_run ();
endmodule
