// Inverter test of a close after its last granule

module tb_dn_inv_late;

  logic clk;
  logic rst_n;
  int   cycle;
  int   passed;
  int   failed;
  bit   env_done;

  always #1 clk = ~clk;

  initial begin
    clk   = 1'b0;
    rst_n = 1'b0;
    cycle = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
  end

  // A passing run ends within a few thousand cycles
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 100000) begin
      $fatal(1, "tb_dn_inv_late: watchdog expired at cycle %0d", cycle);
    end
  end

  dn_inv_p2_env #(
      .II    (8),
      .NLAYER(4),
      .CLOSE_CASE(3)
  ) u_env (
      .clk   (clk),
      .rst_n (rst_n),
      .cycle (cycle),
      .passed(passed),
      .failed(failed),
      .done  (env_done)
  );

  initial begin
    @(posedge rst_n);
    while (!env_done) begin
      @(posedge clk);
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_dn_inv_late failed");
    end
    $finish;
  end

endmodule
