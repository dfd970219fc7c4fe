// Covariance inverter core at 24 antennas

`timescale 1ns / 1ps

`include "../dn_bench_run.svh"

module tb_dn_cinv_n24;

  logic clk;
  logic [0:0] done;
  int passed[1];
  int failed[1];

  dn_bench_run #(
      .NBENCH(1),
      .WATCHDOG_CYCLES(200_000),
      .NAME("dn_cinv NANT=24")
  ) u_run (
      .clk   (clk),
      .done  (done),
      .passed(passed),
      .failed(failed)
  );

  dn_cinv_bench #(
      .NANT(24),
      .CINV_MACS(24),
      .GROUPS(20),
      .SEED(32'h0C0F_0024)
  ) u_bench (
      .clk   (clk),
      .done  (done[0]),
      .passed(passed[0]),
      .failed(failed[0])
  );

endmodule
