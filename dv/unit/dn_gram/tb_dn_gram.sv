// Gram unit test

`timescale 1ns / 1ps

`include "../dn_bench_run.svh"
`include "../dn_model_dpi.svh"

module tb_dn_gram;

  // Small build with two antenna chunks and a ring held full, a two-layer build, the full size,
  // and the layout size at one and two MACs
  typedef struct packed {
    int nant;
    int nlayer;
    int gram_macs;
    int granules;
    logic [31:0] seed;
    bit hold_ring;
  } build_t;

  localparam int NBENCH = 5;
  localparam build_t BUILDS[NBENCH] = '{
      '{
          nant: 8,
          nlayer: 4,
          gram_macs: 4,
          granules: 240,
          seed: 32'h1234_5678,
          hold_ring: 1'b1
      },
      '{nant: 8, nlayer: 2, gram_macs: 8, granules: 80, seed: 32'h5EED_0002, hold_ring: 1'b0},
      '{
          nant: 32,
          nlayer: 8,
          gram_macs: 32,
          granules: 24,
          seed: 32'h0BAD_F00D,
          hold_ring: 1'b0
      },
      '{
          nant: 8,
          nlayer: 4,
          gram_macs: 1,
          granules: 240,
          seed: 32'h1A70_0001,
          hold_ring: 1'b1
      },
      '{nant: 8, nlayer: 4, gram_macs: 2, granules: 120, seed: 32'h1A70_0002, hold_ring: 1'b0}
  };

  logic clk;
  logic [NBENCH-1:0] done;
  int passed[NBENCH];
  int failed[NBENCH];

  dn_bench_run #(
      .NBENCH(NBENCH),
      .WATCHDOG_CYCLES(200_000),
      .NAME("gram test")
  ) u_run (
      .*
  );

  for (genvar b = 0; b < NBENCH; b++) begin : g_build
    tb_dn_gram_bench #(
        .NANT(BUILDS[b].nant),
        .NLAYER(BUILDS[b].nlayer),
        .GRAM_MACS(BUILDS[b].gram_macs),
        .GRANULES(BUILDS[b].granules),
        .SEED(BUILDS[b].seed),
        .HOLD_RING(BUILDS[b].hold_ring)
    ) u_bench (
        .clk(clk),
        .done(done[b]),
        .passed(passed[b]),
        .failed(failed[b])
    );
  end

endmodule

// The bench sits in the same file so that one test runs every build size
/* verilator lint_off DECLFILENAME */
module tb_dn_gram_bench
  import dn_pkg::*;
#(
    parameter int NANT = 8,
    parameter int NLAYER = 4,
    parameter int GRAM_MACS = 4,
    parameter int GRANULES = 100,
    parameter logic [31:0] SEED = 1,
    parameter bit HOLD_RING = 0
) (
    input  logic clk,
    output logic done,
    output int   passed,
    output int   failed
);
  /* verilator lint_on DECLFILENAME */

  // The model returns more than this test reads
  /* verilator lint_off UNUSEDSIGNAL */
  // Bench processes keep blocking temporaries and share queues with the stimulus
  /* verilator lint_off BLKSEQ */
  /* verilator lint_off MULTIDRIVEN */

  logic rst_n = 1'b0;
  localparam int RING_DEPTH = 64;

  // One granule as sent and as expected back
  typedef struct {
    dn_gran_hdr_t hdr;
    int layers;
    int p;
    logic [NANT-1:0][NLAYER-1:0][CPLX_W-1:0] hn;
    logic [NANT-1:0][NLAYER-1:0][CPLX_W-1:0] hb;
    int a24[128];
    int aexp;
    int sigma_m;
    string name;
  } granule_t;

  dn_gstore_if #(
      .NANT  (NANT),
      .NLAYER(NLAYER)
  ) gstore_bus ();
  dn_aring_if aring_bus ();

  dn_gram #(
      .NANT(NANT),
      .NLAYER(NLAYER),
      .GRAM_MACS(GRAM_MACS)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .gstore_bus(gstore_bus.gram),
      .aring_bus(aring_bus.gram)
  );

  `include "../dn_bench_random.svh"
  `include "cov_draw.svh"

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("[%0dx%0d, %0d MACs] FAIL %s", NANT, NLAYER, GRAM_MACS, what);
    end
  endfunction

  // ---------------------------------------------------------------------
  // Build granules and their expected values from the C model

  granule_t sent[$];
  granule_t expect_q[$];

  task automatic make_granule(input int layers, input logic [31:0] mask,
                              input logic [31:0] noise_var, input int kind, input string name);
    int h[512];
    int hexp;
    int inv_blk[128];
    int inv_bexp[16];
    int w[512];
    int wexp[8];
    int sinr[8];
    int flags;
    int amplitude;
    granule_t g;

    amplitude = rand_range(0, 15);
    for (int ant = 0; ant < NANT; ant++) begin
      for (int layer = 0; layer < NLAYER; layer++) begin
        int e;
        e = ant * NLAYER + layer;
        h[2*e] = int'($signed(16'(rand32()))) >>> amplitude;
        h[2*e+1] = int'($signed(16'(rand32()))) >>> amplitude;
        case (kind)
          1: begin  // all zero
            h[2*e]   = 0;
            h[2*e+1] = 0;
          end
          2: begin  // second column zero
            if (layer == 1) begin
              h[2*e]   = 0;
              h[2*e+1] = 0;
            end
          end
          3: begin  // two equal columns
            if (layer == 1) begin
              h[2*e]   = h[2*(e-1)];
              h[2*e+1] = h[2*(e-1)+1];
            end
          end
          4: begin  // full-scale extremes
            h[2*e]   = (rand32() % 2 == 0) ? -32768 : 32767;
            h[2*e+1] = (rand32() % 2 == 0) ? -32768 : 32767;
          end
          default: ;
        endcase
      end
    end

    g.hdr = '0;
    g.hdr.slot = SLOT_W'(rand32());
    g.hdr.epoch = EPOCH_W'(rand32());
    g.hdr.alloc = ALLOC_W'(rand32());
    g.hdr.gidx = GIDX_W'(rand32());
    g.hdr.layers = LAYER_W'(layers);
    g.hdr.psize = psize_of(LAYER_W'(layers));
    g.hdr.block_last = rand32() % 2 == 0;
    g.hdr.noise_var = noise_var;
    g.hdr.det_floor = FLOOR_W'(rand_range(1, 1000));
    g.layers = layers;
    g.p = (layers <= 2) ? 2 : (layers <= 4) ? 4 : 8;
    g.name = name;

    dn_c_granule(NANT, NLAYER, layers, mask, noise_var, 32'(g.hdr.det_floor), h, hexp, g.a24,
                 g.aexp, g.sigma_m, inv_blk, inv_bexp, w, wexp, sinr, flags);
    g.hdr.hexp = HEXP_W'(hexp);

    // Mask and normalize as the ingress unit does
    for (int ant = 0; ant < NANT; ant++) begin
      for (int layer = 0; layer < NLAYER; layer++) begin
        int e;
        int re;
        int im;
        e  = ant * NLAYER + layer;
        re = (mask[ant] && layer < layers) ? h[2*e] : 0;
        im = (mask[ant] && layer < layers) ? h[2*e+1] : 0;
        re = re <<< hexp;
        im = im <<< hexp;
        if (re > 32767 || re < -32768 || im > 32767 || im < -32768) begin
          check(0, $sformatf("%s: model block exponent %0d overflows an entry", name, hexp));
        end
        g.hn[ant][layer] = {16'(im), 16'(re)};
      end
    end
    g.hb = g.hn;
    sent.push_back(g);
    expect_q.push_back(g);
  endtask

  // IRC granule: Hn on the first column read, the whitened Bm of the model on the second
  int irc_sent = 0;
  int irc_missing = 0;
  int irc_singular = 0;
  int irc_low_clamp = 0;
  int irc_high_clamp = 0;
  int irc_left_shift = 0;
  int irc_left_whitened = 0;

  task automatic make_irc_granule(input int layers, input logic [31:0] mask, input string kind,
                                  input string name);
    int h[512];
    int raw[544];
    int q[2048];
    int csh;
    int qexp;
    int singular;
    int missing;
    int hexp;
    int bm[512];
    int sb;
    int uexp;
    int inv_blk[128];
    int inv_bexp[16];
    int w[512];
    int wexp[8];
    int sinr[8];
    int flags;
    int amplitude;
    logic [31:0] noise_var;
    logic [23:0] det_floor;
    granule_t g;

    // Channel, tiny for the largest identity exponent
    case (kind)
      "huge covariance": amplitude = 14;
      "small diagonal": amplitude = 0;
      default: amplitude = rand_range(0, 15);
    endcase
    for (int e = 0; e < NANT * NLAYER; e++) begin
      h[2*e]   = int'($signed(16'(rand32()))) >>> amplitude;
      h[2*e+1] = int'($signed(16'(rand32()))) >>> amplitude;
    end

    // Covariance of the group, loaded and inverted by the model
    noise_var = rand32() % 4096;
    det_floor = 24'(rand_range(1, 1000));
    case (kind)
      "singular": begin
        noise_var = 0;
        det_floor = 24'd4096;
        draw_covariance(NANT, 1, 14, 0, 0, 0, raw);
      end
      "tiny covariance": begin
        noise_var = rand32() % 2;
        draw_covariance(NANT, rand_range(0, 3), rand_range(0, 4), 1, -16, -14, raw);
      end
      "huge covariance": begin
        noise_var = rand32();
        draw_covariance(NANT, rand_range(1, 4), 14, 30000, 13, 15, raw);
      end
      default: begin
        draw_covariance(NANT, rand_range(0, 4), rand_range(6, 14), rand_range(1, 20000), -3, 3,
                        raw);
      end
    endcase
    missing = (kind == "missing") ? 1 : 0;
    dn_c_cov_invert(NANT, mask, noise_var, 32'(det_floor), raw, csh, q, qexp, singular);

    // An inverse that keeps only antenna 0, where the channel is tiny, leaves every diagonal
    // of A far below 2^22, so the Gram shift is a left shift
    if (kind == "small diagonal") begin
      for (int i = 0; i < 2048; i++) begin
        q[i] = 0;
      end
      q[0] = 8388607;
      qexp = 40;
      singular = 0;
      for (int layer = 0; layer < NLAYER; layer++) begin
        h[2*layer]   = (rand32() % 2 == 0) ? 1 : -1;
        h[2*layer+1] = (rand32() % 2 == 0) ? 1 : -1;
      end
    end
    dn_c_granule_irc(NANT, NLAYER, layers, mask, 32'(det_floor), h, q, qexp, singular, missing,
                     hexp, bm, sb, uexp, g.a24, g.aexp, g.sigma_m, inv_blk, inv_bexp, w, wexp, sinr,
                     flags);
    check((flags & 32'hC000_0000) == 0, $sformatf("%s: model rejects the granule", name));
    check(missing == 0 || uexp == 0, $sformatf("%s: missing group with uexp %0d", name, uexp));

    g.hdr = '0;
    g.hdr.slot = SLOT_W'(rand32());
    g.hdr.epoch = EPOCH_W'(rand32());
    g.hdr.alloc = ALLOC_W'(rand32());
    g.hdr.gidx = GIDX_W'(rand32());
    g.hdr.layers = LAYER_W'(layers);
    g.hdr.psize = psize_of(LAYER_W'(layers));
    g.hdr.block_last = rand32() % 2 == 0;
    g.hdr.hexp = HEXP_W'(hexp);
    // The Gram unit must ignore the noise variance of an IRC granule
    g.hdr.noise_var = rand32();
    g.hdr.det_floor = det_floor;
    g.hdr.irc = 1'b1;
    g.hdr.cov_missing = missing != 0;
    g.hdr.cov_singular = singular != 0;
    g.hdr.uexp = UEXP_W'(uexp);
    g.hdr.cov_pos = GIDX_W'(rand32());
    g.layers = layers;
    g.p = (layers <= 2) ? 2 : (layers <= 4) ? 4 : 8;
    g.name = name;

    for (int ant = 0; ant < NANT; ant++) begin
      for (int layer = 0; layer < NLAYER; layer++) begin
        int e;
        int re;
        int im;
        e = ant * NLAYER + layer;
        re = (mask[ant] && layer < layers) ? h[2*e] <<< hexp : 0;
        im = (mask[ant] && layer < layers) ? h[2*e+1] <<< hexp : 0;
        g.hn[ant][layer] = {16'(im), 16'(re)};
        g.hb[ant][layer] = {16'(bm[2*e+1]), 16'(bm[2*e])};
        if (bm[2*e] > 32767 || bm[2*e] < -32768 || bm[2*e+1] > 32767 || bm[2*e+1] < -32768) begin
          check(0, $sformatf("%s: model Bm entry outside 16 bits", name));
        end
      end
    end

    irc_sent++;
    if (missing != 0) irc_missing++;
    if (singular != 0) irc_singular++;
    if (uexp < 0) irc_low_clamp++;
    if (uexp > 61) irc_high_clamp++;
    if (g.aexp < 0) irc_left_shift++;
    if (g.aexp < 0 && missing == 0) irc_left_whitened++;
    sent.push_back(g);
    expect_q.push_back(g);
  endtask

  // ---------------------------------------------------------------------
  // Granule store model: head granule, column reads one cycle later

  logic [7:0] present_gap;
  bit gaps_on = 1'b1;

  assign gstore_bus.valid = (sent.size() != 0) && (present_gap == 0);
  assign gstore_bus.hdr   = (sent.size() != 0) ? sent[0].hdr : '0;

  always_ff @(posedge clk) begin
    if (sent.size() != 0) begin
      for (int ant = 0; ant < NANT; ant++) begin
        gstore_bus.col_a[ant] <= sent[0].hn[ant][gstore_bus.col_a_idx];
        gstore_bus.col_b[ant] <= sent[0].hb[ant][gstore_bus.col_b_idx];
      end
    end
    if (!rst_n) begin
      present_gap <= '0;
    end else if (gstore_bus.take) begin
      void'(sent.pop_front());
      present_gap <= (gaps_on && rand32() % 4 == 0) ? 8'(rand_range(1, 40)) : 8'd0;
    end else if (present_gap != 0) begin
      present_gap <= present_gap - 1'b1;
    end
  end

  // ---------------------------------------------------------------------
  // Inverter ring model: collect entries, check at commit, release later

  logic [47:0] ring_data[RING_DEPTH][64];
  int ring_writes[RING_DEPTH][64];
  bit ring_busy[RING_DEPTH];
  int expect_slot = 0;
  int committed = 0;
  int release_queue[$];
  int release_wait = 0;
  bit hold_ring = HOLD_RING;
  int commit_cycles[$];
  int cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  function automatic int sext24(logic [23:0] value);
    return int'($signed(value));
  endfunction

  // Free every ring slot and forget its writes
  function automatic void clear_ring();
    for (int slot = 0; slot < RING_DEPTH; slot++) begin
      ring_busy[slot] = 1'b0;
      for (int entry = 0; entry < 64; entry++) begin
        ring_writes[slot][entry] = 0;
      end
    end
  endfunction

  task automatic check_commit();
    granule_t g;
    int slot;
    slot = int'(aring_bus.wr_slot);
    if (expect_q.size() == 0) begin
      check(0, "commit with no granule outstanding");
      return;
    end
    g = expect_q.pop_front();
    check(slot == expect_slot, $sformatf(
          "%s: ring slot %0d, expected %0d", g.name, slot, expect_slot));
    check(aring_bus.hdr == g.hdr, $sformatf("%s: header differs", g.name));
    check(int'($signed(aring_bus.info.aexp)) == g.aexp, $sformatf(
          "%s: aexp %0d, model %0d", g.name, $signed(aring_bus.info.aexp), g.aexp));
    check(int'(aring_bus.info.sigma_m) == g.sigma_m, $sformatf(
          "%s: sigma_m %0d, model %0d", g.name, aring_bus.info.sigma_m, g.sigma_m));
    check(!aring_bus.info.near_singular, $sformatf("%s: near_singular set", g.name));
    for (int i = 0; i < 8; i++) begin
      for (int j = 0; j < 8; j++) begin
        int entry;
        int expect_writes;
        entry = i * 8 + j;
        expect_writes = (i <= j && j < g.p) ? 1 : 0;
        if (ring_writes[slot][entry] != expect_writes) begin
          check(0, $sformatf(
                "%s: entry (%0d,%0d) written %0d times", g.name, i, j, ring_writes[slot][entry]));
        end else if (expect_writes == 1) begin
          int re;
          int im;
          re = sext24(ring_data[slot][entry][23:0]);
          im = sext24(ring_data[slot][entry][47:24]);
          if (re != g.a24[2*entry] || im != g.a24[2*entry+1]) begin
            check(0, $sformatf(
                  "%s: A(%0d,%0d) = (%0d, %0d), model (%0d, %0d)",
                  g.name,
                  i,
                  j,
                  re,
                  im,
                  g.a24[2*entry],
                  g.a24[2*entry+1]
                  ));
          end else begin
            passed++;
          end
          // Hermitian diagonal and identity padding
          if (i == j) begin
            check(im == 0, $sformatf("%s: diagonal (%0d,%0d) imaginary part %0d", g.name, i, j, im
                  ));
          end
          if (j >= g.layers) begin
            check(re == ((i == j) ? (1 << 22) : 0) && im == 0, $sformatf(
                  "%s: padding (%0d,%0d) = (%0d, %0d)", g.name, i, j, re, im));
          end
          // The model's lower triangle is the conjugate, so only the upper one is sent
          if (i != j) begin
            check(g.a24[2*(j*8+i)] == re && g.a24[2*(j*8+i)+1] == -im, $sformatf(
                  "%s: model A(%0d,%0d) is not the conjugate", g.name, j, i));
          end
        end
      end
    end
    for (int entry = 0; entry < 64; entry++) begin
      ring_writes[slot][entry] = 0;
    end
    ring_busy[slot] = 1'b1;
    release_queue.push_back(slot);
    commit_cycles.push_back(cycle);
    expect_slot = (expect_slot + 1) % RING_DEPTH;
    committed++;
  endtask

  always_ff @(posedge clk) begin
    aring_bus.rel <= 1'b0;
    if (rst_n) begin
      if (aring_bus.wr_en) begin
        int slot;
        slot = int'(aring_bus.wr_slot);
        if (ring_busy[slot]) begin
          check(0, $sformatf("write into ring slot %0d before its release", slot));
        end
        ring_data[slot][aring_bus.wr_entry] = aring_bus.wr_data;
        ring_writes[slot][aring_bus.wr_entry]++;
      end
      if (aring_bus.commit) begin
        check_commit();
      end

      // Release slots after a random delay, or hold them to fill the ring
      if (hold_ring && release_queue.size() == RING_DEPTH) begin
        hold_ring = 1'b0;
        release_wait = 200;
        $display("[%0dx%0d, %0d MACs] ring full after %0d commits, holding", NANT, NLAYER,
                 GRAM_MACS, committed);
      end
      if (!hold_ring && release_queue.size() != 0) begin
        if (release_wait > 0) begin
          release_wait--;
        end else begin
          ring_busy[release_queue.pop_front()] = 1'b0;
          aring_bus.rel <= 1'b1;
          release_wait = (rand32() % 8 == 0) ? rand_range(1, 6) : 0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // Stimulus

  initial begin
    done   = 1'b0;
    passed = 0;
    failed = 0;
    clear_ring();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Corner cases first
    make_granule(1, 32'hFFFF_FFFF, 0, 1, "all-zero H, 1 layer, sigma 0");
    make_granule(1, 32'hFFFF_FFFF, 32'd1000, 1, "all-zero H, 1 layer");
    make_granule(2, 32'hFFFF_FFFF, 0, 2, "zero column, 2 layers, sigma 0");
    make_granule(2, 32'hFFFF_FFFF, 0, 3, "equal columns, 2 layers, sigma 0");
    make_granule(2, 32'hFFFF_FFFF, 32'd50, 3, "equal columns, 2 layers");
    make_granule(NLAYER, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 0, "largest noise variance");
    make_granule(NLAYER, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 1, "largest noise variance, zero H");
    make_granule(NLAYER, 32'hFFFF_FFFF, 0, 4, "full-scale extremes");
    make_granule(NLAYER, 32'h0000_0001, 32'd3, 0, "one antenna");

    // IRC corner cases between MMSE granules
    make_irc_granule(NLAYER, 32'hFFFF_FFFF, "random", "IRC, all layers");
    make_irc_granule(1, 32'hFFFF_FFFF, "missing", "IRC missing group, 1 layer");
    make_granule(2, 32'hFFFF_FFFF, 32'd77, 0, "MMSE between IRC granules");
    make_irc_granule(NLAYER, 32'hFFFF_FFFF, "missing", "IRC missing group");
    make_irc_granule(NLAYER, 32'hFFFF_FFFF, "singular", "IRC singular group");
    make_irc_granule(rand_range(1, NLAYER), 32'hFFFF_FFFF, "tiny covariance",
                     "IRC tiny covariance");
    make_irc_granule(NLAYER, 32'hFFFF_FFFF, "huge covariance", "IRC huge covariance");
    make_irc_granule(NLAYER, 32'h0000_0003, "random", "IRC, two antennas");
    make_irc_granule(NLAYER, 32'hFFFF_FFFF, "small diagonal", "IRC small diagonal");
    make_irc_granule(1, 32'hFFFF_FFFF, "small diagonal", "IRC small diagonal, 1 layer");
    $display("[%0dx%0d] corner granules queued", NANT, NLAYER);

    // Random granules over every layer count
    for (int n = 0; n < GRANULES; n++) begin
      int layers;
      logic [31:0] mask;
      logic [31:0] noise_var;
      // Full-size granules only while the ring fills, to fill the entry FIFO too
      layers = (n % 3 == 0 || (n >= 50 && n < 90)) ? NLAYER : rand_range(1, NLAYER);
      mask   = (rand32() % 2 == 0) ? 32'hFFFF_FFFF : rand32();
      case (rand32() % 4)
        0: noise_var = 0;
        1: noise_var = rand32() % 64;
        2: noise_var = rand32() % 65536;
        default: noise_var = rand32();
      endcase
      if (rand32() % 3 == 0) begin
        string kind;
        case (rand32() % 8)
          0: kind = "missing";
          1: kind = "singular";
          2: kind = "tiny covariance";
          3: kind = "huge covariance";
          default: kind = "random";
        endcase
        make_irc_granule(layers, mask, kind, $sformatf("random IRC %0d (L=%0d, %s)", n, layers, kind
                         ));
      end else begin
        make_granule(layers, mask, noise_var, (rand32() % 16 == 0) ? 4 : 0, $sformatf(
                     "random %0d (L=%0d)", n, layers));
      end
    end
    $display("[%0dx%0d] %0d granules queued", NANT, NLAYER, expect_q.size());

    wait (expect_q.size() == 0);
    $display("[%0dx%0d] all granules committed", NANT, NLAYER);
    $display(
        "[%0dx%0d] IRC granules: %0d, missing %0d, singular %0d, w below 0 %0d, above 61 %0d, left shift %0d (%0d whitened)",
        NANT, NLAYER, irc_sent, irc_missing, irc_singular, irc_low_clamp, irc_high_clamp,
        irc_left_shift, irc_left_whitened);
    check(irc_missing > 0 && irc_singular > 0 && irc_left_shift > 0 && irc_left_whitened > 0,
          "IRC granules with a missing group, a singular group and a left Gram shift");
    check_rate(NLAYER);
    check_rate(1);
    if (HOLD_RING) begin
      reset_traffic();
    end
    done = 1'b1;
  end

  // Back-to-back full granules must commit every 36 cycles or faster
  // Back-to-back granules must take no more than the larger of their entry
  // cycles and their padded ring writes each (36 at full size and 8 layers)
  task automatic check_rate(int layers);
    int first;
    int start_count;
    int span;
    int padded;
    int bound;
    gaps_on = 1'b0;
    padded  = (layers <= 2) ? 2 : (layers <= 4) ? 4 : 8;
    bound   = layers * (layers + 1) / 2 * (NANT / GRAM_MACS);
    if (bound < padded * (padded + 1) / 2) begin
      bound = padded * (padded + 1) / 2;
    end
    for (int n = 0; n < 16; n++) begin
      make_granule(layers, 32'hFFFF_FFFF, rand32() % 1000, 0, $sformatf("rate L=%0d %0d", layers, n
                   ));
    end
    start_count = commit_cycles.size();
    wait (expect_q.size() == 0);
    first = commit_cycles[start_count+2];
    span  = commit_cycles[commit_cycles.size()-1] - first;
    $display(
        "[%0dx%0d, %0d MACs] 13 granules of %0d layers in %0d cycles, %0.1f cycles each, bound %0d",
        NANT, NLAYER, GRAM_MACS, layers, span, real'(span) / 13.0, bound);
    check(span <= 13 * bound, $sformatf(
          "rate: %0d cycles for 13 granules of %0d layers", span, layers));
    gaps_on = 1'b1;
  endtask

  // Reset with granules in flight, then restart from an empty ring
  task automatic reset_traffic();
    int start;
    for (int n = 0; n < 12; n++) begin
      make_granule(rand_range(1, NLAYER), 32'hFFFF_FFFF, rand32() % 5000, 0, $sformatf(
                   "before reset %0d", n));
    end
    start = committed;
    wait (committed == start + 4);
    repeat (3) @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    sent.delete();
    expect_q.delete();
    release_queue.delete();
    clear_ring();
    expect_slot = 0;
    repeat (4) begin
      @(negedge clk);
      check(!aring_bus.wr_en && !aring_bus.commit && !gstore_bus.take,
            "reset: ring write or take in reset");
    end
    @(posedge clk);

    // A granule is waiting in the first cycle after reset
    for (int n = 0; n < 10; n++) begin
      make_granule(rand_range(1, NLAYER), 32'hFFFF_FFFF, rand32() % 5000, 0, $sformatf(
                   "after reset %0d", n));
    end
    rst_n <= 1'b1;
    wait (expect_q.size() == 0);
    $display("[%0dx%0d] reset in traffic: restarted at ring slot 0", NANT, NLAYER);
  endtask

  /* verilator lint_on MULTIDRIVEN */
  /* verilator lint_on BLKSEQ */
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
