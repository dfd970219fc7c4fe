// Cycle count and watchdog of a single-build bench

// Include this after dn_bench_clock.svh in a bench module with a WATCHDOG limit in cycles.

  // Stop a hung test
  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > WATCHDOG) begin
        $display("%0d passed, %0d failed", passed, failed + 1);
        $fatal(1, "watchdog expired at cycle %0d", cycle);
      end
    end
  end
