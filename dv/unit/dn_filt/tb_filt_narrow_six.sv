// Filter unit test, narrow six-layer build

`include "filt_bench.svh"

module tb_filt_narrow_six;
  filt_run #(
      .NAME("tb_filt_narrow_six"),
      .NANT(24),
      .NLAYER(6),
      .FILT_MACS(12),
      .EQ_ANT_PER_CYCLE(8),
      .SEED(19)
  ) u_run ();
endmodule
