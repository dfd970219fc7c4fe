// Inverter P = 2 program through the rings, at INV_II 1, 2, 8 and 64

module tb_dn_inv_p2;

  localparam int NENV = 5;
  localparam int WATCHDOG = 400000;

  logic clk;
  logic rst_n;
  int   cycle;
  int   passed  [NENV];
  int   failed  [NENV];
  bit   env_done[NENV];

  always #1 clk = ~clk;

  initial begin
    clk   = 1'b0;
    rst_n = 1'b0;
    cycle = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $fatal(1, "tb_dn_inv_p2: watchdog expired at cycle %0d", cycle);
    end
  end

  for (genvar m = 0; m < NENV; m++) begin : g_env
    dn_inv_p2_env #(
        .II    ((m == 1) ? 2 : ((m == 3) ? 8 : ((m == 4) ? 64 : 1))),
        .NLAYER((m == 2) ? 2 : ((m >= 3) ? 4 : 8))
    ) u_env (
        .clk   (clk),
        .rst_n (rst_n),
        .cycle (cycle),
        .passed(passed[m]),
        .failed(failed[m]),
        .done  (env_done[m])
    );
  end

  // Finish once every build is drained
  initial begin
    int p;
    int f;
    @(posedge rst_n);
    while (!env_done.and()) begin
      @(posedge clk);
    end
    p = passed.sum();
    f = failed.sum();
    $display("%0d passed, %0d failed", p, f);
    if (f != 0) begin
      $fatal(1, "tb_dn_inv_p2 failed");
    end
    $finish;
  end

endmodule
