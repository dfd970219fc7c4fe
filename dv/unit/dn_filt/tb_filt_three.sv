// Filter unit test, three-layer build

`include "filt_bench.svh"

module tb_filt_three;
  filt_run #(
      .NAME("tb_filt_three"),
      .NANT(16),
      .NLAYER(3),
      .FILT_MACS(9),
      .EQ_ANT_PER_CYCLE(8),
      .SEED(18)
  ) u_run ();
endmodule
