// Filter unit test of a close whose slot number has come round before its acquire

`include "filt_bench.svh"

module tb_filt_wrap;
  filt_run #(
      .NAME("tb_filt_wrap"),
      .WATCHDOG(20000),
      .NANT(8),
      .NLAYER(4),
      .FILT_MACS(16),
      .EQ_ANT_PER_CYCLE(4),
      .SEED(22),
      .WRAP_PROBE(1'b1)
  ) u_run ();
endmodule
