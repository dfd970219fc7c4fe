// Filter unit test, small build

`include "filt_bench.svh"

module tb_filt;
  filt_run #(
      .NAME("tb_filt"),
      .NANT(8),
      .NLAYER(2),
      .FILT_MACS(16),
      .EQ_ANT_PER_CYCLE(4),
      .SEED(11)
  ) u_run ();
endmodule
