// Inverter units at INV_II 1, 2, 4, 8 and 64

module tb_dn_inv_units;

  localparam int NBENCH = 5;
  localparam int II[NBENCH] = '{1, 2, 4, 8, 64};

  int passed[NBENCH];
  int failed[NBENCH];
  bit done[NBENCH];

  for (genvar m = 0; m < NBENCH; m++) begin : g_bench
    dn_inv_units_bench #(
        .INV_II(II[m])
    ) u_bench (
        .passed(passed[m]),
        .failed(failed[m]),
        .done  (done[m])
    );
  end

  // Finish once every bench has drained
  initial begin
    int p;
    int f;
    wait (done[0] && done[1] && done[2] && done[3] && done[4]);
    p = 0;
    f = 0;
    for (int m = 0; m < NBENCH; m++) begin
      p += passed[m];
      f += failed[m];
    end
    $display("%0d passed, %0d failed", p, f);
    if (f != 0) begin
      $fatal(1, "tb_dn_inv_units failed");
    end
    $finish;
  end

endmodule
