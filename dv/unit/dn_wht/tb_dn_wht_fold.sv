// Whitening unit test of empty closes with groups behind a waiting group

`timescale 1ns / 1ps

`include "../dn_bench_run.svh"
`include "../dn_model_dpi.svh"

module tb_dn_wht_fold;

  logic clk;
  logic [0:0] done;
  int passed[1];
  int failed[1];

  // A passing run ends within a few hundred cycles
  dn_bench_run #(
      .NBENCH(1),
      .WATCHDOG_CYCLES(50_000),
      .NAME("whitening folded-close test")
  ) u_run (
      .*
  );

  dn_wht_bench #(
      .NANT(8),
      .NLAYER(4),
      .WHT_MACS(8),
      .SLOTS(3),
      .SEED(32'h0127_0007),
      .STRIDE(7)
  ) u_bench (
      .clk(clk),
      .done(done[0]),
      .passed(passed[0]),
      .failed(failed[0])
  );

endmodule
