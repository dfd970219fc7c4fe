// Whitening unit test

`timescale 1ns / 1ps

`include "../dn_bench_run.svh"
`include "../dn_model_dpi.svh"

module tb_dn_wht;

  // Full size and layout size
  typedef struct packed {
    int nant;
    int nlayer;
    int wht_macs;
    int slots;
    logic [31:0] seed;
  } build_t;

  localparam int NBENCH = 2;
  localparam build_t BUILDS[NBENCH] = '{
      '{nant: 32, nlayer: 8, wht_macs: 256, slots: 10, seed: 32'h3C0F_F1CE},
      '{nant: 8, nlayer: 4, wht_macs: 8, slots: 24, seed: 32'h1A70_0008}
  };

  logic clk;
  logic [NBENCH-1:0] done;
  int passed[NBENCH];
  int failed[NBENCH];

  dn_bench_run #(
      .NBENCH(NBENCH),
      .WATCHDOG_CYCLES(400_000),
      .NAME("whitening test")
  ) u_run (
      .*
  );

  for (genvar b = 0; b < NBENCH; b++) begin : g_build
    dn_wht_bench #(
        .NANT(BUILDS[b].nant),
        .NLAYER(BUILDS[b].nlayer),
        .WHT_MACS(BUILDS[b].wht_macs),
        .SLOTS(BUILDS[b].slots),
        .SEED(BUILDS[b].seed)
    ) u_bench (
        .clk(clk),
        .done(done[b]),
        .passed(passed[b]),
        .failed(failed[b])
    );
  end

endmodule
