// Inverter programs of every size against the model

`include "../dn_model_dpi.svh"

module dn_inv_psize_bench #(
    parameter int NLAYER = 8,
    parameter int INV_II = 1
);
  import dn_pkg::*;
  import dn_inv_pkg::*;

  localparam int WATCHDOG = 400000;
  localparam real TOLERANCE = 1.0e-5;
  localparam int SWITCH_BOUND = INV_II + 1;
  localparam int ALPHA = alpha_of(INV_II);
  localparam string NAME = $sformatf("dn_inv_psize NLAYER=%0d II=%0d", NLAYER, INV_II);
  localparam int NPROG = (NLAYER <= 2) ? 1 : ((NLAYER <= 4) ? 2 : 3);
  localparam int LAYERS_RESET = (NLAYER < 7) ? NLAYER : 7;

  typedef struct {
    int layers;
    bit singular;
    int a24[128];
    int inv_blk[128];
    int inv_bexp[16];
    int flags;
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
  int exact_blocks;
  int model_missing;
  bit slow_filter;
  gran_t expect_q[$];

  dn_aring_if aring ();
  dn_iring_if iring ();
  dn_close_if close_bus ();

  dn_inv #(
      .NLAYER(NLAYER),
      .INV_II(INV_II)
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
      $fatal(1, "%s: watchdog expired at cycle %0d", NAME, cycle);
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
        $display("FAIL %s: %s", NAME, what);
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
      $display("%s: P=8 block of %0d granules took %0d cycles, 10 steps of n II + alpha give %0d",
               NAME, n, took, 10 * (n * INV_II + ALPHA));
      check(took == 10 * (n * INV_II + ALPHA), "P=8 block time");
    end
  end

  // Gram side: every upper entry of the padded matrix, then the commit.
  // A and its inverse are taken from the model, which returns the whole granule.
  /* verilator lint_off UNUSEDSIGNAL */
  task automatic send(int slot, int gidx, int layers, bit block_last, bit singular);
    int h[512];
    int hexp, aexp, sigma_m;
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
                 32'(FLOOR_RESET), h, hexp, g.a24, aexp, sigma_m, g.inv_blk, g.inv_bexp, w, wexp,
                 sinr, g.flags);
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

  // Compare one block as read against the model's upper block (r, c)
  function automatic void compare_block(gran_t g, int p, int r, int c, logic [3:0][ENT_W-1:0] data,
                                        int exponent);
    int b;
    int want[8];
    int got[8];
    bit same;
    b = 4 * r + c;
    for (int e = 0; e < 8; e++) begin
      want[e] = g.inv_blk[8*b+e];
      got[e]  = (e % 2 == 0) ? int'($signed(data[e/2][MANT_W-1:0]))
                             : int'($signed(data[e/2][ENT_W-1:MANT_W]));
    end

    // The ring returns entry (1,0) of a diagonal block as the conjugate of entry (0,1)
    if (r == c) begin
      want[4] = want[2];
      want[5] = -want[3];
    end
    same = (exponent == g.inv_bexp[b]);
    for (int e = 0; e < 8; e++) begin
      same &= (got[e] == want[e]);
    end
    check(same, $sformatf(
          "P=%0d layers %0d slot %0d granule %0d block %0d%0d: exp %0d {%0d %0d %0d %0d %0d %0d %0d %0d}, model exp %0d {%0d %0d %0d %0d %0d %0d %0d %0d}",
          p, g.layers, g.hdr.slot, g.hdr.gidx, r, c, exponent, got[0], got[1], got[2], got[3], got[4],
          got[5], got[6], got[7], g.inv_bexp[b], want[0], want[1], want[2], want[3], want[4], want[5],
          want[6], want[7]));
    if (same) begin
      exact_blocks++;
    end
  endfunction

  // Filter side: read every block, compare the upper ones with the model and
  // form A x A^-1 - I in double precision
  task automatic receive();
    gran_t g;
    int p;
    real inv_re[8][8];
    real inv_im[8][8];
    real err;
    bit model_ok;
    while (!iring.avail) begin
      @(posedge clk);
    end
    if (slow_filter && $urandom % 3 == 0) begin
      repeat ($urandom % 50) @(posedge clk);
    end
    g = expect_q.pop_front();
    p = (g.layers <= 2) ? 2 : ((g.layers <= 4) ? 4 : 8);
    model_ok = (g.flags & 32'hC000_0000) == 0;
    if (!model_ok) begin
      model_missing++;
      check(1'b0, $sformatf("the model does not invert P=%0d (flags %h), blocks not compared", p,
                            g.flags));
    end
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
        if (model_ok && br <= bc) begin
          compare_block(g, p, br, bc, iring.rd_data, int'(iring.rd_exp));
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
    if (model_ok) begin
      check(iring.info.near_singular == g.flags[0], $sformatf(
            "P=%0d granule %0d near-singular flag %b, model %b", p, g.hdr.gidx,
            iring.info.near_singular, g.flags[0]));
    end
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

  // Block of one program, with block_last on its last granule
  task automatic send_block(int slot, int layers, int n);
    for (int g = 0; g < n; g++) begin
      send(slot, g, layers, g == n - 1, 1'b0);
    end
    formed.push_back(cycle);
  endtask

  // Result writes, tagged with the block of their granule. Writes leave in
  // issue order, so a queue of issue tags follows them.
  int issue_block;
  int issue_tag[$];
  int write_block;
  int write_last;
  int write_seen;
  int formed[$];
  bit ready_of[int];
  bit switch_phase;
  int switch_checked;
  int switch_waited;
  int switch_worst;
  bit [3:0][3:0] switch_pairs;
  int prog_of_block[$];

  function automatic int prog_index(logic [STEP_W-1:0] step);
    return (step == STEP_P2) ? 1 : ((step == STEP_P4) ? 2 : 3);
  endfunction

  function automatic void watch_writes();
    int blk;
    blk = issue_block;
    if (u_dut.step_start && (u_dut.step_id == STEP_P2 || u_dut.step_id == STEP_P4
                             || u_dut.step_id == STEP_P8)) begin
      blk = issue_block + 1;
      prog_of_block.push_back(prog_index(u_dut.step_id));
      if (switch_phase && formed.size() != 0) begin
        void'(formed.pop_front());
      end
    end
    issue_block = blk;

    // The next block is ready when its last granule was committed before
    // this block issues its last granule
    if (u_dut.issue.valid && u_dut.issue.step_last && STEP_LAST[u_dut.issue.step]) begin
      ready_of[blk+1] = switch_phase && formed.size() != 0 && formed[0] + 3 <= cycle;
    end
    if (u_dut.issue.valid) begin
      issue_tag.push_back(blk);
    end
    if (u_dut.done.valid) begin
      int tag;
      tag = issue_tag.pop_front();
      if (write_seen != 0 && tag != write_block) begin
        int gap;
        gap = cycle - write_last;
        if (ready_of.exists(tag) && ready_of[tag]) begin
          switch_checked++;
          switch_pairs[prog_of_block[0]][prog_of_block[1]] = 1'b1;
          switch_worst = (gap > switch_worst) ? gap : switch_worst;
          check(gap <= SWITCH_BOUND, $sformatf(
                "block change P%0d to P%0d: %0d cycles between result writes, bound %0d",
                2 << (prog_of_block[0] - 1), 2 << (prog_of_block[1] - 1), gap, SWITCH_BOUND));
        end else begin
          switch_waited++;
        end
        void'(prog_of_block.pop_front());
      end
      write_block = tag;
      write_last  = cycle;
      write_seen++;
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_watch();
    end else begin
      watch_writes();
    end
  end

  function automatic void reset_watch();
    issue_block = -1;
    issue_tag.delete();
    write_block = -1;
    write_seen = 0;
    prog_of_block.delete();
    ready_of.delete();
  endfunction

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
    exact_blocks = 0;
    model_missing = 0;
    slow_filter = 1'b1;
    switch_checked = 0;
    switch_waited = 0;
    switch_worst = 0;
    switch_pairs = '0;
    switch_phase = 1'b0;
    aring.wr_en = 1'b0;
    aring.commit = 1'b0;
    close_bus.valid = 1'b0;
    iring.rd_en = 1'b0;
    iring.rd_blk = '0;
    iring.rel = 1'b0;
    void'($urandom(32'd4488 + 32'(INV_II) + 32'(NLAYER == 8 ? 0 : NLAYER)));
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    for (int layers = 3; layers <= NLAYER; layers++) begin
      int n;
      n = (layers % 2 == 0) ? 5 : 1;
      $display("%s: %0d layers, block of %0d granules", NAME, layers, n);
      for (int g = 0; g < n; g++) begin
        send(1, g, layers, g == n - 1, 1'b0);
      end
      for (int g = 0; g < n; g++) begin
        receive();
      end
      $display("%s: worst residual so far %e, %0d blocks bit-exact", NAME, worst, exact_blocks);
    end

    // Program switches: a long block of the largest program, then short blocks
    // of every order committed while it runs, so each is formed before its turn
    $display("%s: program switches, 4 rounds of 9 blocks", NAME);
    slow_filter  = 1'b0;
    switch_phase = 1'b1;
    begin
      int layers_of[4][9];
      int size_of[4][9];
      int order[8];
      int total;
      order = '{2, 3, 1, 6, 4, 7, 8, 5};
      total = 0;
      for (int round = 0; round < 4; round++) begin
        layers_of[round][0] = NLAYER;
        size_of[round][0] = 4;
        for (int k = 1; k < 9; k++) begin
          layers_of[round][k] = 1 + (order[(k-1+3*round)%8] - 1) % NLAYER;
          size_of[round][k] = 1 + int'($urandom % 3);
        end
        for (int k = 0; k < 9; k++) begin
          total += size_of[round][k];
        end
      end
      fork
        begin
          for (int round = 0; round < 4; round++) begin
            for (int k = 0; k < 9; k++) begin
              send_block(5, layers_of[round][k], size_of[round][k]);
            end
          end
        end
        begin
          for (int g = 0; g < total; g++) begin
            receive();
          end
        end
      join
    end
    $display("%s: %0d block changes checked, worst %0d cycles between result writes, bound %0d",
             NAME, switch_checked, switch_worst, SWITCH_BOUND);
    for (int a = 1; a <= NPROG; a++) begin
      for (int b = 1; b <= NPROG; b++) begin
        check(a == b || switch_pairs[a][b], $sformatf("no checked change from P%0d to P%0d",
                                                      2 << (a - 1), 2 << (b - 1)));
      end
    end
    slow_filter  = 1'b1;
    switch_phase = 1'b0;
    check(formed.size() == 0, "every switch block started");

    // Mixed sizes back to back, blocks closed by size changes and at 32
    $display("%s: 120 granules of mixed sizes, some singular, one block_last at the end", NAME);
    fork
      begin
        int layers;
        layers = NLAYER;
        for (int g = 0; g < 120; g++) begin
          if ($urandom % 12 == 0) begin
            layers = 1 + int'($urandom % NLAYER);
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
    $display("%s: reset with a block of 12 granules in flight", NAME);
    for (int g = 0; g < 12; g++) begin
      send(3, g, NLAYER, g == 11, 1'b0);
    end
    repeat (300) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    check(!iring.avail, "no granule available during reset");
    expect_q.delete();
    formed.delete();
    commits  = 0;
    releases = 0;
    rst_n <= 1'b1;
    send(4, 0, 2, 1'b1, 1'b0);
    send(4, 1, LAYERS_RESET, 1'b1, 1'b0);
    receive();
    receive();
    repeat (10) @(posedge clk);
    check(!iring.avail && expect_q.size() == 0, "nothing left after the reset");

    $display("%s: worst residual %e against %e", NAME, worst, TOLERANCE);
    $display("%s: %0d blocks bit-exact against the model, %0d granules the model did not invert",
             NAME, exact_blocks, model_missing);
    $display("%s: %0d singular granules flagged and left out of the residual", NAME,
             singular_seen);
    $display("%s: %0d block changes checked against %0d cycles, %0d waited for their block",
             NAME, switch_checked, SWITCH_BOUND, switch_waited);
    check(singular_seen > 0, "singular granules were sent");
    check(switch_checked >= 30, "block changes were checked");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "%s failed", NAME);
    end
    $finish;
  end

endmodule
