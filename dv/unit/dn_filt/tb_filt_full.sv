// Filter unit test, full-size build

`include "filt_bench.svh"

module tb_filt_full;
  filt_run #(
      .NAME("tb_filt_full"),
      .NANT(32),
      .NLAYER(8),
      .FILT_MACS(64),
      .EQ_ANT_PER_CYCLE(16),
      .SEED(12)
  ) u_run ();
endmodule
