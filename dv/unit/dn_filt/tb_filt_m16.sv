// Filter unit test, 8 antennas and 4 layers at FILT_MACS = 16

`include "filt_bench.svh"

module tb_filt_m16;
  filt_run #(
      .NAME("tb_filt_m16"),
      .NANT(8),
      .NLAYER(4),
      .FILT_MACS(16),
      .EQ_ANT_PER_CYCLE(4),
      .SEED(13)
  ) u_run ();
endmodule
