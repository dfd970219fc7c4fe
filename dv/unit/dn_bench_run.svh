// Clock, watchdog and result of several bench builds

`ifndef DN_BENCH_RUN_SVH
`define DN_BENCH_RUN_SVH

/* verilator lint_off DECLFILENAME */
module dn_bench_run #(
    parameter int NBENCH = 1,
    parameter int WATCHDOG_CYCLES = 200_000,
    parameter string NAME = "unit test"
) (
    output logic clk,
    input logic [NBENCH-1:0] done,
    input int passed[NBENCH],
    input int failed[NBENCH]
);

  int cyc = 0;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > WATCHDOG_CYCLES) begin
      $display("watchdog expired at cycle %0d", cyc);
      $fatal(1, "watchdog");
    end
  end

  // Report once every build is done
  initial begin
    int passed_all;
    int failed_all;
    @(posedge clk);
    wait (&done);
    repeat (2) @(posedge clk);
    passed_all = 0;
    failed_all = 0;
    for (int b = 0; b < NBENCH; b++) begin
      passed_all += passed[b];
      failed_all += failed[b];
    end
    $display("%0d passed, %0d failed", passed_all, failed_all);
    if (failed_all != 0) begin
      $fatal(1, "%s failed", NAME);
    end
    $finish;
  end

endmodule
/* verilator lint_on DECLFILENAME */

`endif
