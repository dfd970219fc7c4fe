// Inverter P = 4 and P = 8 programs, checked by the A x A^-1 residual

module tb_dn_inv_psize;
  import dn_pkg::*;
  import dn_inv_pkg::*;

  import "DPI-C" function void dn_c_granule(
    input int nant,
    input int nlayer,
    input int layers,
    input int unsigned mask,
    input int unsigned noise_var,
    input int unsigned det_floor,
    input int h[512],
    output int hexp,
    output int a24[128],
    output int aexp,
    output int sigma_m,
    output int inv_blk[128],
    output int inv_bexp[16],
    output int w[512],
    output int wexp[8],
    output int sinr[8],
    output int flags
  );

  localparam int WATCHDOG = 200000;
  localparam real TOLERANCE = 1.0e-5;

  typedef struct {
    int layers;
    bit singular;
    int a24[128];
    dn_gran_hdr_t hdr;
  } gran_t;

  logic clk;
  logic rst_n;
  int cycle;
  int passed;
  int failed;
  int commits;
  int releases;
  real worst;
  int singular_seen;
  gran_t expect_q[$];

  dn_aring_if aring ();
  dn_iring_if iring ();
  dn_close_if close_bus ();

  dn_inv #(
      .NLAYER(8),
      .INV_II(1)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .aring_bus(aring.inv),
      .iring_bus(iring.filt),
      .close_bus(close_bus.user)
  );

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $fatal(1, "tb_dn_inv_psize: watchdog expired at cycle %0d", cycle);
    end
    if (rst_n && aring.rel) begin
      releases <= releases + 1;
    end
  end

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) begin
        $display("FAIL %s", what);
      end
    end
  endfunction

  // Block time of the P = 8 program, first step start to last write
  int block_start[$];
  int block_count[$];
  always @(posedge clk) begin
    if (!rst_n) begin
      block_start.delete();
      block_count.delete();
    end
    if (rst_n && u_dut.step_start && u_dut.step_id == STEP_P8) begin
      block_start.push_back(cycle);
      block_count.push_back(int'(u_dut.step_count));
    end
    if (rst_n && u_dut.step_end && u_dut.done.step == STEP_P8 + 4'd9) begin
      int n;
      int took;
      n = block_count.pop_front();
      took = cycle + 1 - block_start.pop_front();
      $display(
          "tb_dn_inv_psize: P=8 block of %0d granules took %0d cycles, 10 steps of n + alpha give %0d",
          n, took, 10 * (n + ALPHA));
      check(took == 10 * (n + ALPHA), "P=8 block time");
    end
  end

  // Gram side: every upper entry of the padded matrix, then the commit.
  // Only A is taken from the model, which returns the whole granule.
  /* verilator lint_off UNUSEDSIGNAL */
  task automatic send(int slot, int gidx, int layers, bit block_last, bit singular);
    int h[512];
    int hexp, aexp, sigma_m, flags;
    int inv_blk[128];
    int inv_bexp[16];
    int w[512];
    int wexp[8];
    int sinr[8];
    int p;
    gran_t g;

    for (int i = 0; i < 512; i++) begin
      h[i] = int'($urandom % 65536) - 32768;
    end

    // Zero noise and the last layer equal to the first make A singular
    if (singular) begin
      for (int k = 0; k < 32; k++) begin
        h[2*(k*8+layers-1)]   = h[2*(k*8)];
        h[2*(k*8+layers-1)+1] = h[2*(k*8)+1];
      end
    end
    dn_c_granule(32, 8, layers, 32'hFFFF_FFFF, singular ? 0 : 1000 + $urandom % 100000,
                 32'(FLOOR_RESET), h, hexp, g.a24, aexp, sigma_m, inv_blk, inv_bexp, w, wexp, sinr,
                 flags);
    g.layers = layers;
    g.singular = singular;
    p = (layers <= 2) ? 2 : ((layers <= 4) ? 4 : 8);
    g.hdr = '0;
    g.hdr.slot = SLOT_W'(slot);
    g.hdr.gidx = GIDX_W'(gidx);
    g.hdr.layers = LAYER_W'(layers);
    g.hdr.psize = psize_of(LAYER_W'(layers));
    g.hdr.block_last = block_last;
    g.hdr.det_floor = FLOOR_RESET;

    while (commits - releases >= IRING_DEPTH) begin
      @(posedge clk);
    end
    for (int i = 0; i < p; i++) begin
      for (int j = i; j < p; j++) begin
        aring.wr_en <= 1'b1;
        aring.wr_slot <= 6'(commits % IRING_DEPTH);
        aring.wr_entry <= {3'(i), 3'(j)};
        aring.wr_data <= {MANT_W'(g.a24[2*(i*8+j)+1]), MANT_W'(g.a24[2*(i*8+j)])};
        @(posedge clk);
      end
    end
    aring.wr_en <= 1'b0;
    aring.commit <= 1'b1;
    aring.hdr <= g.hdr;
    aring.info <= '0;
    expect_q.push_back(g);
    commits++;
    @(posedge clk);
    aring.commit <= 1'b0;
  endtask
  /* verilator lint_on UNUSEDSIGNAL */

  // Filter side: read every block, form A x A^-1 - I in double precision
  task automatic receive();
    gran_t g;
    int p;
    real inv_re[8][8];
    real inv_im[8][8];
    real err;
    while (!iring.avail) begin
      @(posedge clk);
    end
    if ($urandom % 3 == 0) begin
      repeat ($urandom % 50) @(posedge clk);
    end
    g = expect_q.pop_front();
    p = (g.layers <= 2) ? 2 : ((g.layers <= 4) ? 4 : 8);
    check(iring.hdr == g.hdr, $sformatf("header of granule %0d", g.hdr.gidx));
    for (int br = 0; br < p / 2; br++) begin
      for (int bc = 0; bc < p / 2; bc++) begin
        iring.rd_en  <= 1'b1;
        iring.rd_blk <= {2'(br), 2'(bc)};
        @(posedge clk);
        iring.rd_en <= 1'b0;
        @(negedge clk);
        for (int e = 0; e < 4; e++) begin
          real scale;
          scale = $pow(2.0, real'(iring.rd_exp));
          inv_re[2*br+e/2][2*bc+e%2] = real'($signed(iring.rd_data[e][MANT_W-1:0])) * scale;
          inv_im[2*br+e/2][2*bc+e%2] = real'($signed(iring.rd_data[e][ENT_W-1:MANT_W])) * scale;
        end
        @(posedge clk);
      end
    end
    err = 0.0;
    for (int i = 0; i < p; i++) begin
      for (int j = 0; j < p; j++) begin
        real sr;
        real si;
        sr = (i == j) ? -1.0 : 0.0;
        si = 0.0;
        for (int k = 0; k < p; k++) begin
          real ar;
          real ai;
          ar = real'(g.a24[2*(i*8+k)]);
          ai = real'(g.a24[2*(i*8+k)+1]);
          sr += ar * inv_re[k][j] - ai * inv_im[k][j];
          si += ar * inv_im[k][j] + ai * inv_re[k][j];
        end
        err = (sr < 0 ? -sr : sr) > err ? (sr < 0 ? -sr : sr) : err;
        err = (si < 0 ? -si : si) > err ? (si < 0 ? -si : si) : err;
      end
    end
    check(iring.info.near_singular == g.singular, $sformatf(
          "P=%0d granule %0d near-singular flag %b", p, g.hdr.gidx, iring.info.near_singular));
    if (g.singular) begin
      singular_seen++;
    end else begin
      worst = (err > worst) ? err : worst;
      check(err < TOLERANCE, $sformatf("P=%0d granule %0d residual %e", p, g.hdr.gidx, err));
    end
    iring.rel <= 1'b1;
    @(posedge clk);
    iring.rel <= 1'b0;
    @(posedge clk);
  endtask

  initial begin
    clk = 1'b0;
    rst_n = 1'b0;
    cycle = 0;
    passed = 0;
    failed = 0;
    commits = 0;
    releases = 0;
    worst = 0.0;
    singular_seen = 0;
    aring.wr_en = 1'b0;
    aring.commit = 1'b0;
    close_bus.valid = 1'b0;
    iring.rd_en = 1'b0;
    iring.rd_blk = '0;
    iring.rel = 1'b0;
    void'($urandom(32'd4488));
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    for (int layers = 3; layers <= 8; layers++) begin
      int n;
      n = (layers % 2 == 0) ? 5 : 1;
      $display("tb_dn_inv_psize: %0d layers, block of %0d granules", layers, n);
      for (int g = 0; g < n; g++) begin
        send(1, g, layers, g == n - 1, 1'b0);
      end
      for (int g = 0; g < n; g++) begin
        receive();
      end
      $display("tb_dn_inv_psize: worst residual so far %e", worst);
    end

    // Mixed sizes back to back, blocks closed by size changes and at 32
    $display(
        "tb_dn_inv_psize: 120 granules of mixed sizes, some singular, one block_last at the end");
    fork
      begin
        int layers;
        layers = 8;
        for (int g = 0; g < 120; g++) begin
          if ($urandom % 12 == 0) begin
            layers = 1 + int'($urandom % 8);
          end
          send(2, g, layers, g == 119, layers >= 3 && $urandom % 8 == 0);
        end
      end
      begin
        for (int g = 0; g < 120; g++) begin
          receive();
        end
      end
    join
    // Reset in mid-traffic, then a granule written in the first cycle after it
    $display("tb_dn_inv_psize: reset with a block of 12 granules in flight");
    for (int g = 0; g < 12; g++) begin
      send(3, g, 8, g == 11, 1'b0);
    end
    repeat (300) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    check(!iring.avail, "no granule available during reset");
    expect_q.delete();
    commits  = 0;
    releases = 0;
    rst_n <= 1'b1;
    send(4, 0, 2, 1'b1, 1'b0);
    send(4, 1, 7, 1'b1, 1'b0);
    receive();
    receive();
    repeat (10) @(posedge clk);
    check(!iring.avail && expect_q.size() == 0, "nothing left after the reset");

    $display("tb_dn_inv_psize: worst residual %e against %e", worst, TOLERANCE);
    $display("tb_dn_inv_psize: %0d singular granules flagged and left out of the residual",
             singular_seen);
    check(singular_seen > 0, "singular granules were sent");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_dn_inv_psize failed");
    end
    $finish;
  end

endmodule
