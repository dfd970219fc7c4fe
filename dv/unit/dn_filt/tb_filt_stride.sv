// Filter unit test of lost slots whose numbers come round while their granules are due

`include "filt_bench.svh"

module tb_filt_stride;
  filt_run #(
      .NAME("tb_filt_stride"),
      .WATCHDOG(300000),
      .NANT(8),
      .NLAYER(4),
      .FILT_MACS(16),
      .EQ_ANT_PER_CYCLE(4),
      .SEED(141),
      .STRIDE(1'b1)
  ) u_run ();
endmodule
