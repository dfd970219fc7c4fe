// Filter unit test, six-layer build

`include "filt_bench.svh"

module tb_filt_six;
  filt_run #(
      .NAME("tb_filt_six"),
      .NANT(24),
      .NLAYER(6),
      .FILT_MACS(64),
      .EQ_ANT_PER_CYCLE(8),
      .SEED(16)
  ) u_run ();
endmodule
