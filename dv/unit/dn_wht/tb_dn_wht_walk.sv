// Whitening unit test of slot numbers that skip and empty closes in bursts

`timescale 1ns / 1ps

`include "../dn_bench_run.svh"

module tb_dn_wht_walk;

  typedef struct packed {
    int nant;
    int nlayer;
    int wht_macs;
    int slots;
    logic [31:0] seed;
  } build_t;

  localparam int NBENCH = 3;
  localparam build_t BUILDS[NBENCH] = '{
      '{nant: 8, nlayer: 4, wht_macs: 8, slots: 40, seed: 32'hB057_0001},
      '{nant: 8, nlayer: 2, wht_macs: 4, slots: 40, seed: 32'hB057_0002},
      '{nant: 16, nlayer: 4, wht_macs: 32, slots: 30, seed: 32'hB057_0003}
  };

  logic clk;
  logic [NBENCH-1:0] done;
  int passed[NBENCH];
  int failed[NBENCH];

  // Stop a hang at about ten times a passing run
  dn_bench_run #(
      .NBENCH(NBENCH),
      .WATCHDOG_CYCLES(200_000),
      .NAME("whitening burst walk test")
  ) u_run (
      .*
  );

  for (genvar b = 0; b < NBENCH; b++) begin : g_build
    dn_wht_bench #(
        .NANT(BUILDS[b].nant),
        .NLAYER(BUILDS[b].nlayer),
        .WHT_MACS(BUILDS[b].wht_macs),
        .SLOTS(BUILDS[b].slots),
        .SEED(BUILDS[b].seed),
        .BURSTS(1'b1)
    ) u_bench (
        .clk(clk),
        .done(done[b]),
        .passed(passed[b]),
        .failed(failed[b])
    );
  end

endmodule
