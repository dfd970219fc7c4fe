// Filter unit test, layout-size build

`include "filt_bench.svh"

module tb_filt_layout;
  filt_run #(
      .NAME("tb_filt_layout"),
      .NANT(8),
      .NLAYER(4),
      .FILT_MACS(1),
      .EQ_ANT_PER_CYCLE(1),
      .SEED(17),
      .RATE_TARGET(240),
      .RATE_CHECK(1'b1)
  ) u_run ();
endmodule
