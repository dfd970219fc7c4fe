// Equalizer test bench

`include "../dn_model_dpi.svh"

// Bookkeeping integers index small arrays, so their upper bits go unread
/* verilator lint_off UNUSEDSIGNAL */

module dn_eq_bench
  import dn_pkg::*;
#(
    parameter int NANT = 32,
    parameter int NLAYER = 8,
    parameter int E = 16
);

  localparam int BEATS = smp_beats(NANT);
  localparam int WORDS = NANT / E;
  // One antenna per cycle takes the layers of a weighted RE in two steps
  localparam int STEPS = (E == 1 && NLAYER % 2 == 0) ? 2 : 1;
  localparam int NGRAN = 24;
  localparam longint WATCHDOG = 200000;
  localparam logic [FLAG_W-1:0] ZERO_FLAGS = FLAG_W'((1 << FLAG_EST_MISSING)
      | (1 << FLAG_EPOCH_MISMATCH) | (1 << FLAG_LATE) | (1 << FLAG_UNKNOWN_SLOT)
      | (1 << FLAG_ABORTED) | (1 << FLAG_TRUNCATED) | (1 << FLAG_COV_MISSING));

  `include "../dn_bench_clock.svh"

  dn_re_if #(.NANT(NANT)) re_bus ();
  dn_eqo_if eqo_bus ();
  dn_abort_if abort_bus ();

  logic abort_start = 1'b0;
  assign abort_bus.start = abort_start;
  dn_bank_if #(
      .NANT(NANT),
      .NLAYER(NLAYER),
      .EQ_ANT_PER_CYCLE(E)
  ) bank_bus ();

  dn_eq #(
      .NANT(NANT),
      .NLAYER(NLAYER),
      .EQ_ANT_PER_CYCLE(E)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .re_bus(re_bus.eq),
      .bank_bus(bank_bus.eq),
      .eqo_bus(eqo_bus.eq),
      .abort_bus(abort_bus.eq)
  );

  `include "../dn_bench_watchdog.svh"

  // ---------------------------------------------------------------------------
  // Weight bank model

  `include "../dn_bank_model.svh"

  bit owned[2];
  int reads;
  int releases[2];
  int acquires[2];

  // Check ownership and apply the handshake
  initial begin
    reads = 0;
    forever begin
      @(posedge clk);
      if (rst_n && bank_bus.rd_en) begin
        reads++;
        if (!(owned[bank_bus.rd_bank] || (bank_bus.acq_gnt && bank_bus.acq_bank == bank_bus.rd_bank)))
          check(0, "weight read from a bank the equalizer does not hold");
        if (int'(bank_bus.rd_gidx) >= NGRAN)
          check(0, "weight read beyond the granules of the bank");
      end
      if (rst_n && bank_bus.rel) begin
        if (!owned[bank_bus.rel_bank]) check(0, "release of a bank that is not held");
        if (re_bus.valid && re_bus.slot == b_slot[bank_bus.rel_bank])
          check(0, "release of a bank while an RE of its slot waits");
        owned[bank_bus.rel_bank] = 0;
        b_state[bank_bus.rel_bank]   <= BANK_FREE;
        b_expired[bank_bus.rel_bank] <= 1'b0;
        releases[bank_bus.rel_bank]++;
      end
      if (rst_n && bank_bus.acq_gnt) begin
        owned[bank_bus.acq_bank] = 1;
        b_state[bank_bus.acq_bank] <= BANK_READ;
        acquires[bank_bus.acq_bank]++;
      end
    end
  end

  // Fail weights that return after their bank was released
  always @(posedge clk) begin
    if (rst_n && rd_v[RD_LAT-1] && !owned[rd_b[RD_LAT-1]]) begin
      check(0, "weights returned from a bank released before its read completed");
    end
  end

  // Fill one bank with random weights, drawing some at full scale
  task automatic fill_bank(input int b, input int wexp_lo, input int wexp_hi);
    for (int g = 0; g < NGRAN; g++) begin
      int mode;
      mode = $urandom_range(3);
      for (int l = 0; l < NLAYER; l++) begin
        for (int k = 0; k < NANT; k++) begin
          if (mode == 0) begin
            w_re[b][g][l][k] = ($urandom_range(1) != 0) ? 131071 : -131071;
            w_im[b][g][l][k] = ($urandom_range(1) != 0) ? 131071 : -131071;
          end else begin
            w_re[b][g][l][k] = $urandom_range(262142) - 131071;
            w_im[b][g][l][k] = $urandom_range(262142) - 131071;
          end
        end
        g_wexp[b][g][l] = $urandom_range(wexp_hi - wexp_lo) + wexp_lo;
        g_sinr[b][g][l] = $urandom_range(65535);
      end
      g_flags[b][g]   = '0;
      g_present[b][g] = 1'b1;
    end
  endtask

  // ---------------------------------------------------------------------------
  // RE driver and expected results

  typedef struct {
    logic [SLOT_W-1:0] slot;
    logic [EPOCH_W-1:0] epoch;
    logic [SYM_W-1:0] sym;
    logic [ALLOC_W-1:0] alloc;
    logic [GIDX_W-1:0] gidx;
    logic [LAYER_W-1:0] layers;
    logic [OSHIFT_W-1:0] out_shift;
    logic alloc_last;
    logic [FLAG_W-1:0] flags;
    logic bank;
    int y[64];
  } re_t;

  typedef struct {
    logic [AXIS_OUT_W-1:0] data;
    dn_out_user_t user;
    logic last;
  } beat_t;

  re_t send_q[$];
  beat_t expect_q[$];
  int valid_pct;
  int ready_pct;
  int sent;
  int received;
  int cov_missing_out;

  // Compute the expected beat from the bank model as it stands at enqueue time
  function automatic beat_t expected(input re_t re);
    beat_t beat;
    logic [FLAG_W-1:0] flags;
    bit zero;
    int b;
    int g;
    int w[512];
    int wexp[8];
    int out[16];

    beat.data = '0;
    beat.user = '0;
    beat.last = re.alloc_last;
    flags = re.flags;
    b = int'(re.bank);
    g = int'(re.gidx);
    zero = 1'b0;
    if (|(re.flags & ZERO_FLAGS)) begin
      zero = 1'b1;
    end else if (!((b_state[b] == BANK_READY || b_state[b] == BANK_READ) && !b_expired[b]
                   && b_slot[b] == re.slot)) begin
      zero = 1'b1;
      flags[FLAG_LATE] = 1'b1;
    end else if (b_epoch[b] != re.epoch) begin
      zero = 1'b1;
      flags[FLAG_EPOCH_MISMATCH] = 1'b1;
    end else if (!g_present[b][g]) begin
      zero = 1'b1;
      flags[FLAG_EST_MISSING] = 1'b1;
    end else begin
      flags = flags | g_flags[b][g];
      zero  = |(flags & ZERO_FLAGS);
    end

    if (!zero) begin
      for (int i = 0; i < 512; i++) w[i] = 0;
      for (int l = 0; l < NLAYER; l++) begin
        for (int k = 0; k < NANT; k++) begin
          w[2*(l*32+k)]   = w_re[b][g][l][k];
          w[2*(l*32+k)+1] = w_im[b][g][l][k];
        end
        wexp[l] = g_wexp[b][g][l];
      end
      dn_c_equalize(NANT, int'(re.layers), w, wexp, int'(re.out_shift), re.y, out);
      for (int l = 0; l < NLAYER; l++) begin
        beat.data[l*32+:16] = 16'(out[2*l]);
        beat.data[l*32+16+:16] = 16'(out[2*l+1]);
        if (l < re.layers) beat.user.sinr[l] = SINR_W'(g_sinr[b][g][l]);
      end
    end
    beat.user.layers = re.layers;
    beat.user.slot = re.slot;
    beat.user.sym = re.sym;
    beat.user.alloc = re.alloc;
    beat.user.flags = flags;
    beat.user.epoch = re.epoch;
    return beat;
  endfunction

  function automatic re_t random_re(input logic [SLOT_W-1:0] slot, input logic [EPOCH_W-1:0] epoch,
                                    input logic bank, input int style);
    re_t re;
    re.slot = slot;
    re.epoch = epoch;
    re.sym = SYM_W'($urandom_range(13));
    re.alloc = ALLOC_W'($urandom_range(15));
    re.gidx = GIDX_W'($urandom_range(NGRAN - 1));
    re.layers = LAYER_W'($urandom_range(NLAYER - 1) + 1);
    re.out_shift = OSHIFT_W'($urandom_range(31));
    re.alloc_last = 1'($urandom_range(1));
    re.flags = '0;
    re.bank = bank;
    for (int i = 0; i < 64; i++) begin
      if (style == 1) re.y[i] = ($urandom_range(1) != 0) ? 32767 : -32768;
      else if (style == 2) re.y[i] = $urandom_range(64) - 32;
      else re.y[i] = $urandom_range(65535) - 32768;
    end
    return re;
  endfunction

  task automatic send(input re_t re);
    send_q.push_back(re);
    expect_q.push_back(expected(re));
    sent++;
  endtask

  // Drive REs beat by beat, with gaps only between REs as the symbol buffer does
  re_t cur;
  bit  cur_active;
  int  cur_beat;

  initial begin
    re_bus.valid = 1'b0;
    cur_active = 0;
    cur_beat = 0;
    forever begin
      @(posedge clk);
      if (re_bus.valid && re_bus.ready) begin
        if (cur_beat == BEATS - 1) begin
          cur_active = 0;
          cur_beat   = 0;
        end else begin
          cur_beat++;
        end
      end
      #1;
      if (!cur_active && send_q.size() > 0 && rst_n && ($urandom_range(99) < valid_pct)) begin
        cur = send_q.pop_front();
        cur_active = 1;
        cur_beat = 0;
      end
      re_bus.valid = cur_active;
      re_bus.beat = 1'(cur_beat);
      re_bus.re_last = (cur_beat == BEATS - 1);
      re_bus.slot = cur.slot;
      re_bus.epoch = cur.epoch;
      re_bus.sym = cur.sym;
      re_bus.alloc = cur.alloc;
      re_bus.gidx = cur.gidx;
      re_bus.layers = cur.layers;
      re_bus.out_shift = cur.out_shift;
      re_bus.alloc_last = cur.alloc_last;
      re_bus.flags = cur.flags;
      re_bus.bank = cur.bank;
      re_bus.data = '0;
      for (int j = 0; j < BEAT_LANES; j++) begin
        int a;
        a = cur_beat * BEAT_LANES + j;
        if (a < NANT) re_bus.data[32*j+:32] = {16'(cur.y[2*a+1]), 16'(cur.y[2*a])};
      end
    end
  end

  // Record when each RE issued its first group. Later groups of an RE never wait, so that
  // is a fixed number of cycles before its first beat is taken.
  longint abort_cycle = -1;
  longint first_take_q[$];
  int held_at_abort;

  initial begin
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        first_take_q.delete();
      end else begin
        if (re_bus.valid && re_bus.ready && re_bus.beat == 0) begin
          first_take_q.push_back(cycle);
        end
        if (abort_start) begin
          abort_cycle   = cycle;
          held_at_abort = int'(abort_bus.eq_held);
        end
      end
    end
  end

  // Record the cycle of every output beat for the rate checks
  longint out_cycles[$];

  always @(posedge clk) begin
    if (rst_n && eqo_bus.valid && eqo_bus.ready) begin
      out_cycles.push_back(cycle);
    end
  end

  // Take output beats under random backpressure and compare
  initial begin
    eqo_bus.ready = 1'b0;
    forever begin
      @(posedge clk);
      if (rst_n && eqo_bus.valid && eqo_bus.ready) begin
        beat_t  want;
        longint first_take;
        received++;
        first_take = (first_take_q.size() > 0) ? first_take_q.pop_front() : -1;
        if (expect_q.size() == 0) begin
          check(0, "output beat with none expected");
        end else begin
          want = expect_q.pop_front();
          // An RE whose first beat was taken before the abort leaves zeroed, unless its slot
          // was unknown
          if (abort_cycle >= 0 && first_take < abort_cycle
              && !want.user.flags[FLAG_UNKNOWN_SLOT]) begin
            want.data = '0;
            want.user.sinr = '0;
            want.user.flags = want.user.flags & FLAG_W'(1 << FLAG_EPOCH_MISMATCH);
            want.user.flags[FLAG_ABORTED] = 1'b1;
          end
          check(eqo_bus.data == want.data, $sformatf(
                "RE %0d data %h, expected %h", received - 1, eqo_bus.data, want.data));
          check(eqo_bus.user == want.user, $sformatf(
                "RE %0d tuser %h, expected %h", received - 1, eqo_bus.user, want.user));
          check(eqo_bus.last == want.last, $sformatf("RE %0d last", received - 1));
          if (eqo_bus.user.flags[FLAG_COV_MISSING]) begin
            cov_missing_out++;
            check(eqo_bus.data == '0 && eqo_bus.user.sinr == '0, $sformatf(
                  "RE %0d with COV_MISSING not zeroed", received - 1));
          end
        end
      end
      #1;
      eqo_bus.ready = ($urandom_range(99) < ready_pct);
    end
  end

  task automatic drain(input string what);
    int guard;
    guard = 0;
    while ((expect_q.size() != 0 || send_q.size() != 0 || cur_active) && guard < 50000) begin
      @(posedge clk);
      guard++;
    end
    check(expect_q.size() == 0, {what, ": every RE came out"});
    $display("[%0d] %s: %0d REs out, %0d passed, %0d failed", cycle, what, received, passed,
             failed);
  endtask

  // Stream REs back to back with the output ready and measure the cycles between them
  task automatic measure_rate(input string what, input bit zeroed, input int bound);
    localparam int N = 60;
    localparam int SKIP = 4;
    re_t re;
    int  gaps;
    int  span;
    valid_pct = 100;
    ready_pct = 100;
    out_cycles.delete();
    for (int i = 0; i < N; i++) begin
      re = random_re(8'd5, 4'd3, 1'b0, 0);
      if (zeroed) re.flags[FLAG_LATE] = 1'b1;
      send(re);
    end
    drain(what);
    if (out_cycles.size() != N) begin
      check(0, $sformatf("%s: %0d REs out, expected %0d", what, out_cycles.size(), N));
    end else begin
      gaps = N - 1 - SKIP;
      span = int'(out_cycles[N-1] - out_cycles[SKIP]);
      $display("[%0d] %s: %0d REs in %0d cycles, %0.2f cycles per RE, bound %0d", cycle, what,
               gaps, span, real'(span) / real'(gaps), bound);
      check(span <= bound * gaps, $sformatf(
            "%s: %0d cycles for %0d REs, bound %0d each", what, span, gaps, bound));
    end
  endtask

  task automatic set_bank(input int b, input logic [1:0] state, input logic [SLOT_W-1:0] slot,
                          input logic [EPOCH_W-1:0] epoch);
    @(negedge clk);
    b_state[b] = state;
    b_slot[b] = slot;
    b_epoch[b] = epoch;
    b_expired[b] = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence

  initial begin
    int reads_before;
    int received_before;
    int acquires_before;
    re_t re;
    re_t pending[10];

    rst_n = 1'b0;
    passed = 0;
    failed = 0;
    sent = 0;
    received = 0;
    cov_missing_out = 0;
    valid_pct = 100;
    ready_pct = 100;
    b_state = '0;
    b_slot = '0;
    b_epoch = '0;
    b_expired = '0;
    owned[0] = 0;
    owned[1] = 0;
    releases[0] = 0;
    releases[1] = 0;
    acquires[0] = 0;
    acquires[1] = 0;
    $urandom(32'd12345);
    repeat (5) @(posedge clk);
    rst_n = 1'b1;

    // Lane arithmetic against the model, with exponents that round, saturate and shift left
    $display("[%0d] lane arithmetic", cycle);
    fill_bank(0, -48, -14);
    set_bank(0, BANK_READY, 8'd5, 4'd3);
    for (int phase = 0; phase < 4; phase++) begin
      valid_pct = (phase == 0) ? 100 : 30 + 20 * phase;
      ready_pct = (phase == 0) ? 100 : 15 + 25 * phase;
      for (int i = 0; i < 150; i++) send(random_re(8'd5, 4'd3, 1'b0, i % 3));
      drain($sformatf("arithmetic phase %0d", phase));
    end
    check(acquires[0] == 1 && owned[0], "bank 0 acquired once and held");

    // Rate with the output ready, equalized and zeroed
    $display("[%0d] rate", cycle);
    measure_rate("rate of equalized REs", 1'b0, WORDS * STEPS);
    measure_rate("rate of zeroed REs", 1'b1, WORDS);

    $display("[%0d] extreme exponents", cycle);
    for (int g = 0; g < NGRAN; g++) begin
      for (int l = 0; l < NLAYER; l++) begin
        g_wexp[0][g][l] = (g % 4 == 0) ? -128 : (g % 4 == 1) ? 127 : (g % 4 == 2) ? -31 : -60;
      end
    end
    ready_pct = 60;
    for (int i = 0; i < 120; i++) send(random_re(8'd5, 4'd3, 1'b0, i % 3));
    drain("extreme exponents");

    // Epoch mismatch, missing and near-singular granules
    $display("[%0d] granule and epoch conditions", cycle);
    fill_bank(0, -40, -20);
    g_present[0][3] = 1'b0;
    g_present[0][4] = 1'b0;
    g_flags[0][5] = FLAG_W'(1 << FLAG_NEAR_SINGULAR);
    g_flags[0][6] = FLAG_W'(1 << FLAG_EST_MISSING);
    g_flags[0][7] = FLAG_W'(1 << FLAG_COV_MISSING);
    reads_before = reads;
    for (int i = 0; i < 200; i++) begin
      re = random_re(8'd5, 4'd3, 1'b0, 0);
      re.gidx = GIDX_W'(i % 8);
      if (i % 5 == 0) re.epoch = 4'd4;
      send(re);
    end
    drain("epoch mismatch, missing granules and missing covariance");
    check(cov_missing_out == 20, $sformatf("%0d REs left with COV_MISSING, expected 20",
                                           cov_missing_out));
    check(reads - reads_before == 160 * WORDS * STEPS, $sformatf(
          "weights read only for REs of the bank epoch (%0d reads)", reads - reads_before));

    // Zeroing flags from the symbol buffer pass without a weight read
    $display("[%0d] flags from the symbol buffer", cycle);
    reads_before = reads;
    for (int i = 0; i < 80; i++) begin
      re = random_re(8'd5, 4'd3, 1'b0, 0);
      case (i % 4)
        0: re.flags[FLAG_LATE] = 1'b1;
        1: re.flags[FLAG_UNKNOWN_SLOT] = 1'b1;
        2: re.flags[FLAG_EPOCH_MISMATCH] = 1'b1;
        default: re.flags[FLAG_TRUNCATED] = 1'b1;
      endcase
      send(re);
    end
    drain("zeroed REs");
    check(reads == reads_before, "no weight read for REs zeroed by the symbol buffer");

    // Moving to the next slot acquires its bank and releases the old one
    $display("[%0d] slot change", cycle);
    valid_pct = 100;
    ready_pct = 100;
    fill_bank(1, -40, -20);
    set_bank(1, BANK_READY, 8'd6, 4'd3);
    for (int i = 0; i < 40; i++) send(random_re(8'd5, 4'd3, 1'b0, 0));
    for (int i = 0; i < 40; i++) send(random_re(8'd6, 4'd3, 1'b1, 0));
    drain("slot change");
    check(releases[0] == 1 && !owned[0], "bank of slot 5 released after its REs");
    check(acquires[1] == 1 && owned[1], "bank of slot 6 acquired");

    // A held bank that expires is released once no RE of its slot waits
    $display("[%0d] expired bank", cycle);
    @(negedge clk);
    b_expired[1] = 1'b1;
    repeat (6) @(posedge clk);
    check(releases[1] == 1 && !owned[1], "expired bank released with no RE waiting");

    // A bank freed before its RE arrives zeroes the RE as late
    reads_before = reads;
    for (int i = 0; i < 10; i++) send(random_re(8'd6, 4'd3, 1'b1, 0));
    drain("REs of a freed bank");
    check(reads == reads_before, "no weight read from a freed bank");

    // An expired bank still held is kept while REs of its slot wait, and never read for them
    set_bank(0, BANK_READY, 8'd7, 4'd3);
    fill_bank(0, -40, -20);
    for (int i = 0; i < 10; i++) send(random_re(8'd7, 4'd3, 1'b0, 0));
    drain("slot 7");
    check(owned[0], "bank of slot 7 held");
    reads_before = reads;
    valid_pct = 100;
    ready_pct = 100;
    // Expect the REs as of the expiry, then expire the bank once the first RE is offered
    b_expired[0] = 1'b1;
    for (int i = 0; i < 10; i++) begin
      pending[i] = random_re(8'd7, 4'd3, 1'b0, 0);
      expect_q.push_back(expected(pending[i]));
      sent++;
    end
    b_expired[0] = 1'b0;
    for (int i = 0; i < 10; i++) send_q.push_back(pending[i]);
    wait (re_bus.valid);
    @(negedge clk);
    b_expired[0] = 1'b1;
    drain("REs of slot 7 after expiry");
    check(reads == reads_before, "no weight read from an expired bank");
    repeat (6) @(posedge clk);
    check(!owned[0] && releases[0] == 2, "expired bank released after its waiting REs");

    // Two REs offered with a ready bank wait behind a stalled output while the bank expires
    // and a later slot with the same number and epoch makes it ready again. Both leave late.
    $display("[%0d] bank ready again for a later slot of its number", cycle);
    set_bank(0, BANK_READY, 8'd8, 4'd3);
    fill_bank(0, -40, -20);
    set_bank(1, BANK_READY, 8'd10, 4'd3);
    fill_bank(1, -40, -20);
    ready_pct = 0;
    valid_pct = 100;
    acquires_before = acquires[1];
    for (int i = 0; i < 32; i++) send(random_re(8'd8, 4'd3, 1'b0, 0));
    @(negedge clk);
    b_state[1] = BANK_FREE;
    for (int i = 0; i < 2; i++) begin
      pending[i] = random_re(8'd10, 4'd3, 1'b1, 0);
      expect_q.push_back(expected(pending[i]));
      sent++;
    end
    b_state[1] = BANK_READY;
    for (int i = 0; i < 2; i++) send_q.push_back(pending[i]);
    while (send_q.size() != 0) @(posedge clk);
    repeat (50) @(posedge clk);
    @(negedge clk);
    b_state[1] = BANK_FREE;
    repeat (3) @(negedge clk);
    fill_bank(1, -40, -20);
    b_state[1] = BANK_READY;
    repeat (20) @(negedge clk);
    ready_pct = 100;
    drain("REs of a bank taken again");
    check(acquires[1] == acquires_before, "bank of the later slot 10 not acquired");
    set_bank(1, BANK_FREE, 8'd0, 4'd0);

    // Reset in mid-traffic, then an RE in the first cycle after reset
    // Abort with REs held in the pipeline and the output FIFO behind a stalled output
    $display("[%0d] abort with REs in flight", cycle);
    set_bank(0, BANK_READY, 8'd9, 4'd1);
    fill_bank(0, -40, -20);
    ready_pct = 0;
    valid_pct = 100;
    received_before = received;
    for (int i = 0; i < 20; i++) begin
      re = random_re(8'd9, 4'd1, 1'b0, 0);
      if (i == 5) re.flags[FLAG_UNKNOWN_SLOT] = 1'b1;
      if (i == 6) re.flags[FLAG_EPOCH_MISMATCH] = 1'b1;
      if (i == 7) re.gidx = GIDX_W'(3);
      send(re);
    end
    g_present[0][3] = 1'b0;
    expect_q[7] = expected(send_q[7]);
    while (send_q.size() != 0 || cur_active) @(posedge clk);
    repeat (40) @(posedge clk);
    @(negedge clk);
    abort_start = 1'b1;
    @(negedge clk);
    abort_start = 1'b0;
    check(held_at_abort == 20 && received == received_before, $sformatf(
          "equalizer reports %0d REs held, expected 20", held_at_abort));
    for (int i = 0; i < 10; i++) send(random_re(8'd9, 4'd1, 1'b0, 0));
    ready_pct = 100;
    drain("abort with REs in flight");

    // Abort between the beats of one RE, with REs streaming
    $display("[%0d] abort in the middle of an RE", cycle);
    ready_pct = 70;
    for (int i = 0; i < 60; i++) send(random_re(8'd9, 4'd1, 1'b0, 0));
    repeat (30) @(posedge clk);
    @(negedge clk);
    while (!(cur_active && (BEATS == 1 || cur_beat == BEATS - 1))) @(negedge clk);
    abort_start = 1'b1;
    @(negedge clk);
    abort_start = 1'b0;
    drain("abort in the middle of an RE");
    abort_cycle = -1;

    $display("[%0d] reset under traffic", cycle);
    set_bank(0, BANK_READY, 8'd9, 4'd1);
    fill_bank(0, -40, -20);
    for (int i = 0; i < 30; i++) send(random_re(8'd9, 4'd1, 1'b0, 0));
    repeat (20) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    send_q.delete();
    expect_q.delete();
    cur_active = 0;
    re_bus.valid = 1'b0;
    owned[0] = 0;
    owned[1] = 0;
    b_state = '0;
    repeat (3) @(posedge clk);
    check(!eqo_bus.valid, "no output beat in reset");
    check(!re_bus.ready, "no RE taken in reset");
    set_bank(0, BANK_READY, 8'd9, 4'd1);
    rst_n = 1'b1;
    for (int i = 0; i < 20; i++) send(random_re(8'd9, 4'd1, 1'b0, 0));
    drain("after reset");

    $display("%0d REs sent, %0d received, %0d weight reads", sent, received, reads);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "dn_eq test failed");
    $finish;
  end

endmodule
