// Whitening unit test at the range sizes

`timescale 1ns / 1ps

`include "../dn_bench_run.svh"

module tb_dn_wht_range;

  typedef struct packed {
    int nant;
    int nlayer;
    int wht_macs;
    int slots;
    logic [31:0] seed;
  } build_t;

  localparam int NBENCH = 4;
  localparam build_t BUILDS[NBENCH] = '{
      '{nant: 8, nlayer: 2, wht_macs: 4, slots: 16, seed: 32'h0802_0004},
      '{nant: 16, nlayer: 3, wht_macs: 16, slots: 12, seed: 32'h1603_0016},
      '{nant: 16, nlayer: 4, wht_macs: 32, slots: 12, seed: 32'h1604_0032},
      '{nant: 24, nlayer: 6, wht_macs: 72, slots: 10, seed: 32'h2406_0072}
  };

  logic clk;
  logic [NBENCH-1:0] done;
  int passed[NBENCH];
  int failed[NBENCH];

  // A passing run ends near cycle 4,700, so stop a hang at about ten times that
  dn_bench_run #(
      .NBENCH(NBENCH),
      .WATCHDOG_CYCLES(50_000),
      .NAME("whitening range test")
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
