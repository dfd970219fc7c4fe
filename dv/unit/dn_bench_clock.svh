// Clock and check counts of a single-build bench

// Include this inside the bench module, which clears passed and failed at its start and
// reports them at its end. There is no include guard, because every bench module that
// includes it takes its own copy.

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  int passed;
  int failed;
  longint cycle;

  // Count a check and show the first failures
  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 40) $display("FAIL at cycle %0d: %s", cycle, what);
    end
  endtask
