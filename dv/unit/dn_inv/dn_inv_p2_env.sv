// Inverter P = 2 environment, Gram and filter sides around one inverter

`include "../dn_model_dpi.svh"

module dn_inv_p2_env #(
    parameter int II = 1,
    parameter int NLAYER = 8,
    parameter bit STRIDE = 1'b0,
    parameter int CLOSE_CASE = 0
) (
    input  logic clk,
    input  logic rst_n,
    input  int   cycle,
    output int   passed,
    output int   failed,
    output bit   done
);
  import dn_pkg::*;
  import dn_inv_pkg::*;

  localparam int ALPHA = alpha_of(II);

  typedef struct {
    dn_gran_hdr_t hdr;
    dn_gram_info_t info;
    logic [3:0][ENT_W-1:0] inv;
    int inv_exp;
  } gran_t;


  dn_aring_if aring ();
  dn_iring_if iring ();
  dn_close_if close_bus ();

  dn_inv #(
      .NLAYER(NLAYER),
      .INV_II(II)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .aring_bus(aring.inv),
      .iring_bus(iring.filt),
      .close_bus(close_bus.user)
  );

  gran_t expect_q[$];
  int commits;
  int releases;
  int consumed;
  int total;
  int blocks_seen;
  int step_cycles_min;
  int step_cycles_max;
  int start_cycle[$];
  int start_count[$];
  int ring_max;
  int formed[$];
  int close_max;
  int late_seen;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) begin
        $display("FAIL NLAYER=%0d II=%0d: %s", NLAYER, II, what);
      end
    end
  endfunction

  // Gram side: write the three upper entries, then commit
  // The model returns the whole granule, and only A and its inverse are compared here
  /* verilator lint_off UNUSEDSIGNAL */
  task automatic send(int slot, int gidx, bit block_last, int nant, int layers, bit noiseless,
                      bit info_flag);
    int h[512];
    int hexp, aexp, sigma_m, flags;
    int a24[128];
    int inv_blk[128];
    int inv_bexp[16];
    int w[512];
    int wexp[8];
    int sinr[8];
    int unsigned noise;
    int unsigned mask;
    logic [FLOOR_W-1:0] det_floor;
    gran_t g;
    int rslot;

    // Random estimates, sometimes rank deficient
    for (int i = 0; i < 512; i++) begin
      h[i] = int'($urandom % 65536) - 32768;
      if ($urandom % 3 == 0) begin
        h[i] = h[i] / 64;
      end
    end
    if (noiseless && layers == 2) begin
      for (int k = 0; k < nant; k++) begin
        h[2*(k*2+1)]   = h[2*(k*2)];
        h[2*(k*2+1)+1] = h[2*(k*2)+1];
      end
    end
    mask = ($urandom % 4 == 0) ? $urandom | 32'h1 : 32'hFFFF_FFFF;
    noise = noiseless ? 0 : ($urandom % 8 == 0) ? $urandom : ($urandom % 65536);
    det_floor = ($urandom % 4 == 0) ? FLOOR_W'(1 + $urandom % 8388607) : FLOOR_RESET;
    dn_c_granule(nant, 2, layers, mask, noise, 32'(det_floor), h, hexp, a24, aexp, sigma_m, inv_blk,
                 inv_bexp, w, wexp, sinr, flags);

    g.hdr = '0;
    g.hdr.slot = SLOT_W'(slot);
    g.hdr.epoch = EPOCH_W'(slot);
    g.hdr.alloc = ALLOC_W'(gidx % 3);
    g.hdr.gidx = GIDX_W'(gidx);
    g.hdr.layers = LAYER_W'(layers);
    g.hdr.psize = PSIZE_2;
    g.hdr.block_last = block_last;
    g.hdr.hexp = HEXP_W'(hexp);
    g.hdr.noise_var = noise;
    g.hdr.det_floor = det_floor;
    g.info.aexp = AEXP_W'(aexp);
    g.info.sigma_m = MANT_W'(sigma_m);
    g.info.near_singular = info_flag;
    aring.info <= g.info;
    for (int e = 0; e < 4; e++) begin
      g.inv[e] = {MANT_W'(inv_blk[2*e+1]), MANT_W'(inv_blk[2*e])};
    end
    g.inv_exp = inv_bexp[0];

    // The granule flag also carries the filter's clamps, so take the inverter's own from INV2
    begin
      int oa, obr, obi, od, eo, flag;
      dn_c_inv2(a24[0], a24[2], a24[3], a24[18], 0, 32'(det_floor), oa, obr, obi, od, eo, flag);
      g.info.near_singular = (flag != 0);
    end

    // Wait for ring space
    while (commits - releases >= IRING_DEPTH) begin
      @(posedge clk);
    end
    rslot = commits % IRING_DEPTH;
    for (int e = 0; e < 3; e++) begin
      int i, j;
      i = (e == 2) ? 1 : 0;
      j = (e == 0) ? 0 : 1;
      aring.wr_en <= 1'b1;
      aring.wr_slot <= 6'(rslot);
      aring.wr_entry <= {3'(i), 3'(j)};
      aring.wr_data <= {MANT_W'(a24[2*(i*8+j)+1]), MANT_W'(a24[2*(i*8+j)])};
      @(posedge clk);
    end
    aring.wr_en <= 1'b0;
    aring.commit <= 1'b1;
    aring.wr_slot <= 6'(rslot);
    aring.hdr <= g.hdr;
    g.info.near_singular = g.info.near_singular || info_flag;
    expect_q.push_back(g);
    commits++;
    @(posedge clk);
    aring.commit <= 1'b0;
    repeat ($urandom % 3) @(posedge clk);
  endtask
  /* verilator lint_on UNUSEDSIGNAL */

  // Compare the sizes of the blocks formed since the last clear, as a list such as "4 2"
  function automatic void check_blocks(string expected, string what);
    string got;
    got = "";
    foreach (formed[i]) begin
      got = (i == 0) ? $sformatf("%0d", formed[i]) : $sformatf("%s %0d", got, formed[i]);
    end
    check(got == expected, $sformatf("blocks of %s: %s, expected %s", what, got, expected));
  endfunction

  // Closes go out from one process, one a cycle in the order asked. Verilator 5.052 lost the
  // valid of a close driven by a task that cleared it, when the task was called again in a
  // loop, so the task only queues the close and waits until it is on the bus.
  typedef struct {
    logic [SLOT_W-1:0] slot;
    logic [GIDX_W:0]   count;
  } close_req_t;

  close_req_t close_reqs[$];
  int close_asked = 0;
  int close_sent = 0;

  task automatic close(logic [SLOT_W-1:0] slot, logic [GIDX_W:0] count);
    int id;
    close_reqs.push_back('{slot: slot, count: count});
    close_asked++;
    id = close_asked;
    wait (close_sent >= id);
  endtask

  initial begin
    close_bus.valid = 1'b0;
    forever begin
      @(posedge clk);
      if (close_reqs.size() != 0) begin
        close_req_t req;
        req = close_reqs.pop_front();
        close_bus.valid <= 1'b1;
        close_bus.slot  <= req.slot;
        close_bus.epoch <= EPOCH_W'(req.slot);
        close_bus.count <= req.count;
        close_sent++;
      end else begin
        close_bus.valid <= 1'b0;
      end
    end
  end

  // Stimulus
  initial begin
    int nant;
    commits = 0;
    releases = 0;
    consumed = 0;
    total = 0;
    blocks_seen = 0;
    step_cycles_min = 1 << 30;
    step_cycles_max = 0;
    ring_max = 0;
    close_max = 0;
    late_seen = 0;
    passed = 0;
    failed = 0;
    done = 1'b0;
    aring.wr_en = 1'b0;
    aring.commit = 1'b0;
    void'($urandom(32'd7100 + 32'(II) + 32'(NLAYER)));
    @(posedge rst_n);
    repeat (3) @(posedge clk);

    if (CLOSE_CASE == 1) begin
      // Fifteen single-granule slots close one cycle apart before any of their granules
      // reaches the ring, as many as the weight path can hold. Each later close then follows
      // the commit that frees its place, so the queue stays at fifteen for 25 more slots.
      $display("tb_dn_inv_p2 NLAYER=%0d II=%0d: 40 single-granule closes ahead of their granules",
               NLAYER, II);
      for (int s = 1; s <= 15; s++) begin
        close(SLOT_W'(s), 10'd1);
      end
      for (int s = 1; s <= 40; s++) begin
        send(s, 0, 1'b0, 8, 2, 1'b0, 1'b0);
        total++;
        if (s + 15 <= 40) begin
          close(SLOT_W'(s + 15), 10'd1);
        end
      end
      for (int c = 0; c < 40000 && consumed < total; c++) begin
        @(posedge clk);
      end
      check(consumed == total, $sformatf("every slot closed at its count: %0d of %0d inverted",
                                         consumed, total));
      begin
        string expected;
        expected = "1";
        for (int s = 1; s < 40; s++) begin
          expected = {expected, " 1"};
        end
        check_blocks(expected, "40 single-granule slots");
      end
      check(close_max == 15, $sformatf("close queue reached %0d, expected 15", close_max));
    end else if (CLOSE_CASE == 2) begin
      // Slot numbers 0, 127 and 254 in turn, so each number comes round after three
      // boundaries. Two of every six slots have no granule, so an intake of slot 0 follows
      // another of slot 0 with no block_last between them. The first ten closes come one
      // cycle apart ahead of all their granules.
      int counts[24];
      string expected;
      $display("tb_dn_inv_p2 NLAYER=%0d II=%0d: slots 0, 127 and 254 over 24 closes", NLAYER, II);
      expected = "";
      for (int k = 0; k < 24; k++) begin
        counts[k] = (k % 6 == 1 || k % 6 == 2) ? 0 : 1 + (k % 2);
        if (counts[k] != 0) begin
          expected = (expected == "") ? $sformatf("%0d", counts[k])
              : $sformatf("%s %0d", expected, counts[k]);
        end
      end
      for (int k = 0; k < 10; k++) begin
        close(SLOT_W'(127 * (k % 3)), (GIDX_W + 1)'(counts[k]));
      end
      for (int k = 0; k < 24; k++) begin
        for (int g = 0; g < counts[k]; g++) begin
          send(127 * (k % 3), g, 1'b0, 8, 2, 1'b0, 1'b0);
          total++;
        end
        if (k + 10 < 24) begin
          close(SLOT_W'(127 * ((k + 10) % 3)), (GIDX_W + 1)'(counts[k+10]));
        end
      end
      for (int c = 0; c < 40000 && consumed < total; c++) begin
        @(posedge clk);
      end
      check(consumed == total, $sformatf(
            "every slot 0, 127 and 254 closed at its count: %0d of %0d inverted", consumed, total));
      check_blocks(expected, "slots 0, 127 and 254");
      check(close_max >= 6, $sformatf("close queue reached %0d, expected 6 or more", close_max));
    end else if (CLOSE_CASE == 3) begin
      // Ten closes wait ahead of their granules, the last of them for slot 119. Slots 246 and
      // 117 follow with no granule, and slot 119 comes round and is still open while its three
      // granules reach the ring behind the old slot's one. Its block must stay open until its
      // close comes.
      $display("tb_dn_inv_p2 NLAYER=%0d II=%0d: close after the last granule, behind 10 closes",
               NLAYER, II);
      for (int s = 0; s < 10; s++) begin
        close(SLOT_W'(127 * s), 10'd1);
      end
      close(8'd246, '0);
      close(8'd117, '0);
      for (int s = 0; s < 10; s++) begin
        send((127 * s) % 256, 0, 1'b0, 8, 2, 1'b0, 1'b0);
        total++;
      end
      for (int g = 0; g < 3; g++) begin
        send(119, g, 1'b0, 8, 2, 1'b0, 1'b0);
        total++;
      end
      repeat (200) @(posedge clk);
      check_blocks("1 1 1 1 1 1 1 1 1 1", "10 slots before the open one");
      close(8'd119, 10'd3);
      repeat (3) @(posedge clk);
      check_blocks("1 1 1 1 1 1 1 1 1 1 3", "10 slots and the late close");

      // A late close after a block_last, then a close ahead of granules, so the count of the
      // next slot starts after the late close
      $display("tb_dn_inv_p2 NLAYER=%0d II=%0d: late close after block_last, then one ahead",
               NLAYER, II);
      formed.delete();
      send(219, 0, 1'b0, 8, 2, 1'b0, 1'b0);
      send(219, 1, 1'b1, 8, 2, 1'b0, 1'b0);
      total += 2;
      repeat (20) @(posedge clk);
      close(8'd219, 10'd2);
      close(8'd90, '0);
      close(8'd217, '0);
      close(8'd219, 10'd2);
      send(219, 0, 1'b0, 8, 2, 1'b0, 1'b0);
      send(219, 1, 1'b0, 8, 2, 1'b0, 1'b0);
      total += 2;
      for (int c = 0; c < 40000 && consumed < total; c++) begin
        @(posedge clk);
      end
      check(consumed == total, $sformatf("every late and early close met: %0d of %0d inverted",
                                         consumed, total));
      check_blocks("2 2", "slots numbered 219");
      check(late_seen == 2, $sformatf("%0d closes met after their last granule, expected 2",
                                      late_seen));
    end else if (CLOSE_CASE == 4) begin
      // Random order of closes and commits within the rules of the weight path. A close comes
      // after the one before it and before any granule of a later intake, and the closed
      // intakes never wait for more than 15 granules. Closes run ahead while the granules of the
      // first and third twenty intakes are sent. In the others a close mostly waits for the
      // last granule of its intake.
      int counts[80];
      int sent[80];
      int slots[80];
      bit lasts[80][8];
      int closed;
      int next_intake;
      int next_gran;
      int waiting;
      string expected;
      $display("tb_dn_inv_p2 NLAYER=%0d II=%0d: 80 intakes with random close times", NLAYER, II);
      slots[0] = 5;
      for (int k = 0; k < 80; k++) begin
        counts[k] = int'($urandom % 5);
        counts[k] = (counts[k] < 2) ? counts[k] : ((counts[k] == 2) ? 1 : 2 + int'($urandom % 6));
        sent[k] = 0;
        if (k > 0) begin
          slots[k] = (slots[k-1] + (($urandom % 3 == 0) ? ((k % 3 == 2) ? 2 : 127)
                                                          : 1 + int'($urandom % 127))) % 256;
        end
        for (int g = 0; g < 8; g++) begin
          lasts[k][g] = (g < counts[k] - 1) && ($urandom % 6 == 0);
        end
      end

      // Expected blocks, split at block_last and at the end of each intake
      expected = "";
      for (int k = 0; k < 80; k++) begin
        int run;
        run = 0;
        for (int g = 0; g < counts[k]; g++) begin
          run++;
          if (lasts[k][g] || g == counts[k] - 1) begin
            expected = (expected == "") ? $sformatf("%0d", run)
                : $sformatf("%s %0d", expected, run);
            run = 0;
          end
        end
      end

      closed = 0;
      next_intake = 0;
      next_gran = 0;
      waiting = 0;
      while (closed < 80 || next_intake < 80) begin
        bit can_close;
        bit can_send;
        while (next_intake < 80 && next_gran == counts[next_intake]) begin
          next_intake++;
          next_gran = 0;
        end
        can_close = closed < 80 && waiting + counts[closed] - sent[closed] <= 15;
        can_send = next_intake < 80 && closed >= next_intake;
        if (can_close && (!can_send || (((next_intake / 20) % 2 == 0) ? $urandom % 4 != 0
                                        : closed == next_intake && $urandom % 8 == 0))) begin
          waiting += counts[closed] - sent[closed];
          close(SLOT_W'(slots[closed]), (GIDX_W + 1)'(counts[closed]));
          closed++;
        end else if (can_send) begin
          send(slots[next_intake], next_gran, lasts[next_intake][next_gran], 8, 2, 1'b0, 1'b0);
          total++;
          if (closed > next_intake) begin
            waiting--;
          end
          sent[next_intake]++;
          next_gran++;
        end else begin
          @(posedge clk);
        end
      end
      for (int c = 0; c < 40000 && consumed < total; c++) begin
        @(posedge clk);
      end
      check(consumed == total, $sformatf("every random close met: %0d of %0d inverted", consumed,
                                         total));
      check_blocks(expected, "80 random intakes");
      $display("tb_dn_inv_p2 NLAYER=%0d II=%0d: at most %0d closes waited, %0d after their last granule",
               NLAYER, II, close_max, late_seen);
      check(close_max >= 6 && late_seen >= 5, "closes both ahead of and after their granules");
    end else if (STRIDE) begin
      // Slot 9 announces its close with 4 granules after 3 have reached the ring. Empty slots
      // 136 and 7 follow, and slot 9 comes round again and announces 2 granules before the
      // last granule of the old slot 9 arrives. No granule carries block_last, so each block
      // ends only at its own slot's close.
      $display("tb_dn_inv_p2 NLAYER=%0d II=%0d: slot 9 again while its last granule is due",
               NLAYER, II);
      for (int g = 0; g < 3; g++) begin
        send(9, g, 1'b0, 8, 2, 1'b0, 1'b0);
        total++;
      end
      close(8'd9, 10'd4);
      close(8'd136, '0);
      close(8'd7, '0);
      close(8'd9, 10'd2);
      send(9, 3, 1'b0, 8, 2, 1'b0, 1'b0);
      total++;
      for (int g = 0; g < 2; g++) begin
        send(9, g, 1'b0, 8, 2, 1'b0, 1'b0);
        total++;
      end

      // Give both blocks a bound far above their steps
      for (int c = 0; c < 20000 && consumed < total; c++) begin
        @(posedge clk);
      end
      check(consumed == total, $sformatf(
            "both slots numbered 9 closed at their own counts: %0d of %0d granules inverted",
            consumed, total));
      check_blocks("4 2", "slots numbered 9");

      // Slot 30 waits for its fourth granule, and the new slot 30 announces 3 granules, as
      // many as the old slot already has in the ring
      $display("tb_dn_inv_p2 NLAYER=%0d II=%0d: slot 30 again with the old slot's count so far",
               NLAYER, II);
      formed.delete();
      for (int g = 0; g < 3; g++) begin
        send(30, g, 1'b0, 8, 2, 1'b0, 1'b0);
        total++;
      end
      close(8'd30, 10'd4);
      close(8'd157, '0);
      close(8'd28, '0);
      close(8'd30, 10'd3);
      for (int g = 3; g < 7; g++) begin
        send(30, g % 4, 1'b0, 8, 2, 1'b0, 1'b0);
        total++;
      end
      for (int c = 0; c < 20000 && consumed < total; c++) begin
        @(posedge clk);
      end
      check(consumed == total, $sformatf(
            "both slots numbered 30 closed at their own counts: %0d of %0d granules inverted",
            consumed, total));
      check_blocks("4 3", "slots numbered 30");

      // Four closes wait at once, the first and last of them for slots numbered 50
      $display("tb_dn_inv_p2 NLAYER=%0d II=%0d: slots 50, 177, 48 and 50 closed ahead", NLAYER,
               II);
      formed.delete();
      for (int g = 0; g < 2; g++) begin
        send(50, g, 1'b0, 8, 2, 1'b0, 1'b0);
        total++;
      end
      close(8'd50, 10'd3);
      close(8'd177, 10'd2);
      close(8'd48, 10'd1);
      close(8'd50, 10'd2);
      send(50, 2, 1'b0, 8, 2, 1'b0, 1'b0);
      send(177, 0, 1'b0, 8, 2, 1'b0, 1'b0);
      send(177, 1, 1'b0, 8, 2, 1'b0, 1'b0);
      send(48, 0, 1'b0, 8, 2, 1'b0, 1'b0);
      send(50, 0, 1'b0, 8, 2, 1'b0, 1'b0);
      send(50, 1, 1'b0, 8, 2, 1'b0, 1'b0);
      total += 6;
      for (int c = 0; c < 20000 && consumed < total; c++) begin
        @(posedge clk);
      end
      check(consumed == total, $sformatf(
            "four waiting closes each at its own count: %0d of %0d granules inverted", consumed,
            total));
      check_blocks("3 2 1 2", "slots 50, 177, 48 and 50");

      // Push any block left open with a granule of another slot, so the run can drain
      send(20, 0, 1'b1, 8, 2, 1'b0, 1'b0);
      total++;
    end else begin
      // Blocks of 1 to 32 granules
      $display("tb_dn_inv_p2 NLAYER=%0d II=%0d: blocks of 1 to 32 granules", NLAYER, II);
      for (int n = 1; n <= GRAN_BLOCK; n++) begin
        for (int g = 0; g < n; g++) begin
          nant = 4 + int'($urandom % 29);
          send((n <= 16) ? 1 : 12, total % 512, g == n - 1, nant, 1 + int'($urandom % 2),
               $urandom % 16 == 0, $urandom % 20 == 0);
          total++;
        end
        if (n == 16) begin
          close(8'd1, 10'd136);
        end
      end
      close(8'd12, 10'd392);

      // A run without block_last splits at 32
      $display("tb_dn_inv_p2 NLAYER=%0d II=%0d: 70 granules split at 32", NLAYER, II);
      for (int g = 0; g < 70; g++) begin
        send(2, g, g == 69, 32, 2, 1'b0, 1'b0);
        total++;
      end
      close(8'd2, 10'd70);

      // Two slots closed after their last granules, the second slot with a different size
      $display("tb_dn_inv_p2 NLAYER=%0d II=%0d: slot change and intake close", NLAYER, II);
      for (int g = 0; g < 5; g++) begin
        send(3, g, 1'b0, 16, 2, 1'b0, 1'b0);
        total++;
      end
      close(8'd3, 10'd5);
      for (int g = 0; g < 4; g++) begin
        send(4, g, 1'b0, 16, 1, 1'b0, 1'b0);
        total++;
      end
      repeat (20) @(posedge clk);
      close(8'd4, 10'd4);

      // A close announced before its last granules reach the ring
      $display("tb_dn_inv_p2 NLAYER=%0d II=%0d: intake close ahead of its granules", NLAYER, II);
      for (int g = 0; g < 3; g++) begin
        send(5, g, 1'b0, 8, 2, 1'b0, 1'b0);
        total++;
      end
      close(8'd5, 10'd6);
      for (int g = 3; g < 6; g++) begin
        send(5, g, 1'b0, 8, 2, 1'b0, 1'b0);
        total++;
      end

      // Near-singular granules from zero noise and equal columns
      $display("tb_dn_inv_p2 NLAYER=%0d II=%0d: near-singular granules", NLAYER, II);
      for (int g = 0; g < 8; g++) begin
        send(6, g, g == 7, 12, 2, 1'b1, 1'b0);
        total++;
      end
      close(8'd6, 10'd8);

      // A slot number that comes round after 255 slots with no granule, closed once after its
      // granules and once ahead of them, with no block_last in either slot
      $display("tb_dn_inv_p2 NLAYER=%0d II=%0d: slot 7 again after 255 empty slots", NLAYER, II);
      for (int g = 0; g < 3; g++) begin
        send(7, g, 1'b0, 8, 2, 1'b0, 1'b0);
        total++;
      end
      repeat (20) @(posedge clk);
      close(8'd7, 10'd3);
      for (int round = 0; round < 2; round++) begin
        for (int s = 8; s < 7 + 256; s++) begin
          close(SLOT_W'(s), '0);
        end
        if (round == 1) begin
          close(8'd7, 10'd2);
        end
        for (int g = 0; g < 2; g++) begin
          send(7, g, 1'b0, 8, 2, 1'b0, 1'b0);
          total++;
        end
        if (round == 0) begin
          repeat (20) @(posedge clk);
          close(8'd7, 10'd2);
        end

        // Give the block a bound far above its steps, then check that it was inverted
        for (int c = 0; c < 20000 && consumed < total; c++) begin
          @(posedge clk);
        end
        check(consumed == total, $sformatf(
              "slot 7 after the wrap, closed %s its granules: %0d of %0d granules inverted",
              (round == 0) ? string'("after") : string'("ahead of"), consumed, total));
      end

    end

    // Wait for the filter side to drain
    while (consumed < total) begin
      @(posedge clk);
    end
    repeat (10) @(posedge clk);
    check(iring.avail == 1'b0, "ring empty at the end");
    check(expect_q.size() == 0, "every granule consumed");
    $display(
        "tb_dn_inv_p2 NLAYER=%0d II=%0d: %0d granules, %0d steps, alpha %0d, step cycles from %0d to %0d",
        NLAYER, II, total, blocks_seen, ALPHA, step_cycles_min, step_cycles_max);
    $display("tb_dn_inv_p2 NLAYER=%0d II=%0d: most granules in the input ring %0d", NLAYER, II,
             ring_max);
    done = 1'b1;
  end

  // Record the size of each block as it is formed, and the deepest close queue
  always @(posedge clk) begin
    if (rst_n && u_dut.u_seq.push) begin
      formed.push_back(int'(u_dut.u_seq.push_desc.count));
    end
    if (rst_n && u_dut.u_seq.close_now_match) begin
      late_seen <= late_seen + 1;
    end
    if (rst_n && int'(u_dut.u_seq.close_used_q) > close_max) begin
      close_max <= int'(u_dut.u_seq.close_used_q);
    end
  end

  // Count input ring releases
  always @(posedge clk) begin
    if (rst_n && aring.rel) begin
      releases <= releases + 1;
    end
    if (commits - releases > ring_max) begin
      ring_max <= commits - releases;
    end
  end

  // Step time from the first issue slot to the last write, against n * INV_II + alpha
  function automatic void step_done();
    int s;
    int n;
    int took;
    s = start_cycle.pop_front();
    n = start_count.pop_front();
    took = cycle + 1 - s;
    check(took == n * II + ALPHA, $sformatf(
          "step of %0d granules took %0d cycles, expected %0d", n, took, n * II + ALPHA));
    if (n == GRAN_BLOCK || n == 1) begin
      $display("tb_dn_inv_p2 NLAYER=%0d II=%0d: step of %0d granules took %0d cycles", NLAYER, II,
               n, took);
    end
    blocks_seen++;
    step_cycles_min = (took < step_cycles_min) ? took : step_cycles_min;
    step_cycles_max = (took > step_cycles_max) ? took : step_cycles_max;
  endfunction

  always @(posedge clk) begin
    if (rst_n && u_dut.step_start) begin
      start_cycle.push_back(cycle);
      start_count.push_back(int'(u_dut.step_count));
    end
    if (rst_n && u_dut.step_end) begin
      step_done();
    end
  end

  // Filter side: random delay, read block 0, compare, release
  initial begin
    iring.rd_en = 1'b0;
    iring.rd_blk = '0;
    iring.rel = 1'b0;
    @(posedge rst_n);
    forever begin
      gran_t g;
      @(posedge clk);
      if (!iring.avail) begin
        continue;
      end
      if ($urandom % 4 == 0) begin
        repeat ($urandom % 60) @(posedge clk);
      end else begin
        repeat ($urandom % 4) @(posedge clk);
      end
      if (expect_q.size() == 0) begin
        check(1'b0, "granule out with none expected");
        continue;
      end
      g = expect_q.pop_front();
      check(iring.avail == 1'b1, "avail held until release");
      check(iring.hdr == g.hdr, $sformatf("header of slot %0d granule %0d", g.hdr.slot, g.hdr.gidx
            ));
      check(iring.info == g.info, $sformatf(
            "info of slot %0d granule %0d: got %h expected %h",
            g.hdr.slot,
            g.hdr.gidx,
            iring.info,
            g.info
            ));
      iring.rd_en  <= 1'b1;
      iring.rd_blk <= 4'b0000;
      @(posedge clk);
      iring.rd_en <= 1'b0;
      @(negedge clk);
      check(iring.rd_data == g.inv && int'(iring.rd_exp) == g.inv_exp, $sformatf(
            "inverse of slot %0d granule %0d: got %h exp %0d, expected %h exp %0d",
            g.hdr.slot,
            g.hdr.gidx,
            iring.rd_data,
            iring.rd_exp,
            g.inv,
            g.inv_exp
            ));
      @(posedge clk);
      iring.rel <= 1'b1;
      @(posedge clk);
      iring.rel <= 1'b0;
      consumed++;
      if (consumed % 100 == 0) begin
        $display("tb_dn_inv_p2 NLAYER=%0d II=%0d: %0d granules checked, %0d checks failed", NLAYER,
                 II, consumed, failed);
      end
    end
  end
endmodule
