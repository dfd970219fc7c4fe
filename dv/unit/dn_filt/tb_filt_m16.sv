// Filter unit test, 8 antennas and 4 layers at FILT_MACS = 16

`include "filt_bench.svh"

module tb_filt_m16;

  localparam int WATCHDOG = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic done;
  int   passed;
  int   failed;
  int   cycle = 0;

  always #5 clk = ~clk;

  filt_bench #(
      .NANT(8),
      .NLAYER(4),
      .FILT_MACS(16),
      .EQ_ANT_PER_CYCLE(4),
      .SEED(13)
  ) u_bench (
      .clk(clk),
      .rst_n(rst_n),
      .done(done),
      .passed(passed),
      .failed(failed)
  );

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $fatal(1, "watchdog expired at cycle %0d", cycle);
    end
  end

  initial begin
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    wait (done);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_filt_m16 failed");
    end
    $finish;
  end

endmodule
