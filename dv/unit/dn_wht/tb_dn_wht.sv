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
    bit rate;
  } build_t;

  // The third build runs IRC slots back to back with a Gram unit reading at full rate
  localparam int NBENCH = 3;
  localparam build_t BUILDS[NBENCH] = '{
      '{nant: 32, nlayer: 8, wht_macs: 256, slots: 24, seed: 32'h3C0F_F1CE, rate: 1'b0},
      '{nant: 8, nlayer: 4, wht_macs: 8, slots: 24, seed: 32'h1A70_0008, rate: 1'b0},
      '{nant: 32, nlayer: 8, wht_macs: 256, slots: 12, seed: 32'h5A7E_0032, rate: 1'b1}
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
        .SEED(BUILDS[b].seed),
        .RATE(BUILDS[b].rate)
    ) u_bench (
        .clk(clk),
        .done(done[b]),
        .passed(passed[b]),
        .failed(failed[b])
    );
  end

endmodule
