// Covariance inverter shell test

`timescale 1ns / 1ps

`include "../dn_bench_run.svh"
`include "../dn_model_dpi.svh"

module tb_dn_cinv_shell;

  typedef struct packed {
    int nant;
    int nrb_max;
    int cinv_macs;
    logic [31:0] seed;
  } build_t;

  // The full-size core takes about 1,500 cycles a group, so its store is cut to 18 slots
  localparam int NBENCH = 3;
  localparam build_t BUILDS[NBENCH] = '{
      '{nant: 8, nrb_max: 25, cinv_macs: 16, seed: 32'h5A5A_1234},
      '{nant: 16, nrb_max: 52, cinv_macs: 64, seed: 32'h0BAD_F00D},
      '{nant: 32, nrb_max: 25, cinv_macs: 128, seed: 32'h1357_2468}
  };

  logic clk;
  logic [NBENCH-1:0] done;
  int passed[NBENCH];
  int failed[NBENCH];

  dn_bench_run #(
      .NBENCH(NBENCH),
      .WATCHDOG_CYCLES(400_000),
      .NAME("covariance inverter shell test")
  ) u_run (
      .*
  );

  for (genvar b = 0; b < NBENCH; b++) begin : g_build
    tb_dn_cinv_shell_bench #(
        .NANT(BUILDS[b].nant),
        .NRB_MAX(BUILDS[b].nrb_max),
        .CINV_MACS(BUILDS[b].cinv_macs),
        .SEED(BUILDS[b].seed)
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
module tb_dn_cinv_shell_bench
  import dn_pkg::*;
#(
    parameter int NANT = 8,
    parameter int NRB_MAX = 25,
    parameter int CINV_MACS = 16,
    parameter logic [31:0] SEED = 1
) (
    input  logic clk,
    output logic done,
    output int   passed,
    output int   failed
);
  /* verilator lint_on DECLFILENAME */

  // Bench processes keep blocking temporaries and share queues with the stimulus
  /* verilator lint_off BLKSEQ */
  /* verilator lint_off MULTIDRIVEN */
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int DEPTH = cov_groups_max(NRB_MAX);
  localparam int BEATS = cov_beats(NANT);

  typedef logic [AXIS_IN_W-1:0] beat_t;

  // A group expected at the inverse ring, with Qm from the model
  typedef struct {
    dn_qring_hdr_t hdr;
    int q[2048];
  } expect_t;

  logic rst_n = 1'b0;

  dn_cov_if #(
      .NANT   (NANT),
      .NRB_MAX(NRB_MAX)
  ) cov_bus ();
  dn_qring_if #(.NANT(NANT)) qring_bus ();

  dn_cinv #(
      .NANT(NANT),
      .NRB_MAX(NRB_MAX),
      .CINV_MACS(CINV_MACS)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .cov_bus(cov_bus.cinv),
      .qring_bus(qring_bus.cinv)
  );

  `include "../dn_bench_random.svh"

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("[%0d ant] FAIL %s", NANT, what);
    end
  endfunction

  function automatic void note(string what);
    $display("[%0d ant] %s", NANT, what);
  endfunction

  function automatic int sext24(logic [23:0] value);
    return int'($signed(value));
  endfunction

  // ---------------------------------------------------------------------
  // Intake side: store slots in ring order, freed by the shell

  int store_held = 0;
  int store_next = 0;
  int store_max = 0;
  int pushes = 0;
  expect_t expect_q[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      store_held = 0;
    end else begin
      if (cov_bus.rel) begin
        store_held--;
        check(store_held >= 0, "store slot freed with none held");
      end
    end
  end

  initial begin
    cov_bus.wr_en = 1'b0;
    cov_bus.push = 1'b0;
    cov_bus.wr_slot = '0;
    cov_bus.wr_beat = '0;
    cov_bus.wr_data = '0;
    cov_bus.push_slot = '0;
    cov_bus.hdr = '0;
  end

  // Take a store slot, on the falling edge so the shell sees settled inputs
  bit slot_wait = 1'b0;

  task automatic take_slot(output int slot);
    while (store_held >= DEPTH) begin
      slot_wait = 1'b1;
      @(negedge clk);
    end
    slot_wait = 1'b0;
    slot = store_next;
    store_next = (store_next + 1) % DEPTH;
    store_held++;
    if (store_held > store_max) begin
      store_max = store_held;
    end
  endtask

  task automatic push(int slot, dn_cov_hdr_t hdr);
    cov_bus.push = 1'b1;
    cov_bus.push_slot = ($clog2(DEPTH))'(slot);
    cov_bus.hdr = hdr;
    pushes++;
    @(negedge clk);
    cov_bus.push = 1'b0;
  endtask

  // A diagonally dominant entry, sometimes with wide exponents or masked antennas
  task automatic draw_entry(output beat_t beats[BEATS], output logic [31:0] mask,
                            output logic [31:0] noise_var);
    int base;
    int entry;
    bit wide;
    base = rand_range(-10, 8);
    wide = (rand_range(0, 3) == 0);
    mask = (rand_range(0, 3) == 0) ? (rand32() | rand32()) : 32'hFFFF_FFFF;
    noise_var = (rand_range(0, 3) == 0) ? 32'd0 : rand32() >> rand_range(4, 31);
    for (int b = 0; b < BEATS; b++) begin
      beats[b] = {16{rand32()}};
    end
    for (int k = 0; k < NANT; k++) begin
      beats[0][16*k+:5] = 5'(wide ? rand_range(-16, 15) : base + rand_range(-1, 1));
    end
    entry = 0;
    for (int i = 0; i < NANT; i++) begin
      for (int j = i; j < NANT; j++) begin
        int lane;
        lane = CPLX_W * (entry % BEAT_LANES);
        if (i == j) begin
          beats[1+entry/BEAT_LANES][lane+:SMP_W] = 16'(rand_range(2000, 30000));
        end else begin
          beats[1+entry/BEAT_LANES][lane+:CPLX_W] = {
            16'(rand_range(-30, 30)), 16'(rand_range(-30, 30))
          };
        end
        entry++;
      end
    end
  endtask

  task automatic send_present(int slot_tag, int epoch, int pos, int gap_percent);
    dn_cov_hdr_t hdr;
    expect_t e;
    beat_t beats[BEATS];
    logic [31:0] mask;
    logic [31:0] noise_var;
    logic [31:0] det_floor;
    int raw[544];
    int csh;
    int qexp;
    int singular;
    int slot;

    draw_entry(beats, mask, noise_var);
    det_floor = (rand_range(0, 3) == 0) ? 32'(rand_range(1, 2 ** 20)) : 32'(FLOOR_RESET);
    raw = '{default: 0};
    for (int b = 0; b < BEATS; b++) begin
      for (int lane = 0; lane < BEAT_LANES; lane++) begin
        raw[16*b+lane] = int'(beats[b][CPLX_W*lane+:CPLX_W]);
      end
    end
    dn_c_cov_invert(NANT, mask, noise_var, det_floor, raw, csh, e.q, qexp, singular);

    @(negedge clk);
    take_slot(slot);
    for (int b = 0; b < BEATS; b++) begin
      while (rand_range(
          0, 99
      ) < gap_percent) begin
        cov_bus.wr_en = 1'b0;
        @(negedge clk);
      end
      cov_bus.wr_en   = 1'b1;
      cov_bus.wr_slot = ($clog2(DEPTH))'(slot);
      cov_bus.wr_beat = ($clog2(BEATS))'(b);
      cov_bus.wr_data = beats[b];
      @(negedge clk);
    end
    cov_bus.wr_en = 1'b0;

    hdr = '0;
    hdr.slot = SLOT_W'(slot_tag);
    hdr.epoch = EPOCH_W'(epoch);
    hdr.cov_pos = GIDX_W'(pos);
    hdr.run = GIDX_W'(1);
    hdr.csh = CSH_W'(csh);
    hdr.ant_mask = mask;
    hdr.noise_var = noise_var;
    hdr.det_floor = FLOOR_W'(det_floor);

    e.hdr = '0;
    e.hdr.slot = hdr.slot;
    e.hdr.epoch = hdr.epoch;
    e.hdr.cov_pos = hdr.cov_pos;
    e.hdr.qexp = QEXP_W'(qexp);
    e.hdr.singular = (singular != 0);
    expect_q.push_back(e);
    push(slot, hdr);
  endtask

  task automatic send_missing(int slot_tag, int epoch, int pos, int run);
    dn_cov_hdr_t hdr;
    expect_t e;
    int slot;
    @(negedge clk);
    take_slot(slot);
    hdr = '0;
    hdr.slot = SLOT_W'(slot_tag);
    hdr.epoch = EPOCH_W'(epoch);
    hdr.cov_pos = GIDX_W'(pos);
    hdr.missing = 1'b1;
    hdr.run = GIDX_W'(run);
    for (int g = 0; g < run; g++) begin
      e.hdr = '0;
      e.hdr.slot = hdr.slot;
      e.hdr.epoch = hdr.epoch;
      e.hdr.cov_pos = GIDX_W'(pos + g);
      e.hdr.missing = 1'b1;
      expect_q.push_back(e);
    end
    push(slot, hdr);
  endtask

  // One slot's list: each group present or missing, missing groups pushed in runs
  task automatic send_slot(int slot_tag, int epoch, int groups, int present_percent,
                           int gap_percent);
    int pos;
    pos = 0;
    while (pos < groups) begin
      if (rand_range(0, 99) < present_percent) begin
        send_present(slot_tag, epoch, pos, gap_percent);
        pos++;
      end else begin
        int run;
        run = rand_range(1, groups - pos);
        if (run > 6) begin
          run = rand_range(1, 6);
        end
        send_missing(slot_tag, epoch, pos, run);
        pos += run;
      end
    end
  endtask

  // ---------------------------------------------------------------------
  // Whitening side: columns, commits and in-order releases of the ring

  logic [NANT-1:0][2*MANT_W-1:0] ring_mem[QRING_DEPTH][NANT];
  logic [NANT-1:0] ring_cols[QRING_DEPTH];
  int ring_release[$];
  int ring_hold_until[$];
  int cycle = 0;
  int commits = 0;
  int commits_missing = 0;
  int ring_max = 0;
  int ring_held = 0;
  bit hold_ring = 1'b0;
  int hold_max = 40;

  initial begin
    qring_bus.rel = 1'b0;
  end

  always @(posedge clk) begin
    cycle++;
    qring_bus.rel <= 1'b0;
    if (!rst_n) begin
      ring_release.delete();
      ring_hold_until.delete();
      ring_held = 0;
      for (int r = 0; r < QRING_DEPTH; r++) begin
        ring_cols[r] = '0;
      end
    end else begin
      if (qring_bus.wr_en) begin
        ring_mem[qring_bus.wr_slot][qring_bus.wr_col]  = qring_bus.wr_data;
        ring_cols[qring_bus.wr_slot][qring_bus.wr_col] = 1'b1;
      end
      if (qring_bus.commit) begin
        expect_t e;
        commits++;
        if (expect_q.size() == 0) begin
          check(0, $sformatf("commit %p with none expected", qring_bus.hdr));
        end else begin
          e = expect_q.pop_front();
          check(qring_bus.hdr == e.hdr, $sformatf("commit %p, expected %p", qring_bus.hdr, e.hdr));
          if (e.hdr.missing) begin
            commits_missing++;
            check(ring_cols[qring_bus.wr_slot] == '0, $sformatf(
                  "missing group %0d of slot %0d has column writes", e.hdr.cov_pos, e.hdr.slot));
          end else begin
            bit same;
            same = (ring_cols[qring_bus.wr_slot] == '1);
            for (int j = 0; j < NANT; j++) begin
              for (int i = 0; i <= j; i++) begin
                same &= (sext24(ring_mem[qring_bus.wr_slot][j][i][23:0]) == e.q[2*(32*i+j)]) &&
                    (sext24(ring_mem[qring_bus.wr_slot][j][i][47:24]) == e.q[2*(32*i+j)+1]);
              end
            end
            check(same, $sformatf(
                  "group %0d of slot %0d: columns differ from the model inverse of its entry",
                  e.hdr.cov_pos,
                  e.hdr.slot
                  ));
          end
        end
        ring_cols[qring_bus.wr_slot] = '0;
        ring_release.push_back(int'(qring_bus.wr_slot));
        ring_hold_until.push_back(cycle + rand_range(0, hold_max));
        ring_held++;
        if (ring_held > ring_max) begin
          ring_max = ring_held;
        end
      end
      if (!hold_ring && ring_release.size() != 0 && cycle >= ring_hold_until[0]) begin
        void'(ring_release.pop_front());
        void'(ring_hold_until.pop_front());
        qring_bus.rel <= 1'b1;
        ring_held--;
      end
    end
  end

  task automatic drain(string what);
    int guard;
    guard = 0;
    while ((expect_q.size() != 0 || store_held != 0) && guard < 100000) begin
      @(posedge clk);
      guard++;
    end
    check(expect_q.size() == 0, $sformatf("%s: %0d groups never committed", what, expect_q.size()));
    check(store_held == 0, $sformatf("%s: %0d store slots never freed", what, store_held));
    check(u_dut.u_cinv_chk.groups.size() == 0, $sformatf(
          "%s: checker lists %0d groups not committed", what, u_dut.u_cinv_chk.groups.size()));
    expect_q.delete();
  endtask

  // ---------------------------------------------------------------------
  // Scenarios

  task automatic mixed_lists();
    int first;
    first = commits;
    for (int s = 0; s < 6; s++) begin
      send_slot(s, s % 16, rand_range(1, DEPTH), 60, 20);
    end
    drain("mixed lists");
    note($sformatf(
         "mixed lists: %0d groups committed in list order, %0d missing",
         commits - first,
         commits_missing
         ));
  endtask

  // A slow whitening unit fills the ring, then the store
  task automatic full_store();
    int stalled_at;
    hold_ring = 1'b1;
    fork
      begin
        for (int s = 10; s < 13; s++) begin
          send_slot(s, 3, DEPTH, 80, 0);
        end
      end
      begin
        // The core keeps reading groups until the held ring stops it
        wait (slot_wait && ring_held == QRING_DEPTH);
        stalled_at = pushes;
        repeat (200) @(posedge clk);
        check(pushes == stalled_at && slot_wait && store_held == DEPTH, $sformatf(
              "full store: %0d pushes while the ring and every store slot were held",
              pushes - stalled_at
              ));
        check(ring_held == QRING_DEPTH && int'(u_dut.ring_used) == QRING_DEPTH, $sformatf(
              "full store: %0d ring slots committed, expected all %0d", ring_held, QRING_DEPTH));
        note("store and ring full, intake waiting");
        hold_ring = 1'b0;
      end
    join
    drain("full store");
    check(store_max == DEPTH, $sformatf(
          "full store: at most %0d of %0d store slots held", store_max, DEPTH));
    note($sformatf("full store: store reused, at most %0d ring slots committed", ring_max));
  endtask

  // Groups behind a present one in the core keep their order
  task automatic missing_behind_present();
    hold_max = 0;
    for (int n = 0; n < 4; n++) begin
      send_present(20, 5, 3 * n, 0);
      send_missing(20, 5, 3 * n + 1, 2);
    end
    drain("missing behind present");
    hold_max = 40;
    note("missing runs behind present groups committed in order");
  endtask

  // A reset in mid-traffic empties the store and the ring
  task automatic reset_traffic();
    // Reset on a fixed cycle, even when a fast core has let the slot be sent by then
    fork
      send_slot(30, 7, DEPTH, 70, 10);
    join_none
    repeat (3 * BEATS + 20) @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    rst_n <= 1'b1;
    disable fork;
    cov_bus.wr_en = 1'b0;
    cov_bus.push  = 1'b0;
    expect_q.delete();
    store_next = 0;
    repeat (5) @(posedge clk);
    check(store_held == 0 && u_dut.u_cinv_chk.groups.size() == 0, "reset: store not empty");
    send_slot(31, 7, DEPTH, 70, 10);
    drain("after reset");
    note("reset: store and ring restarted from slot 0");
  endtask

  initial begin
    done   = 1'b0;
    passed = 0;
    failed = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    mixed_lists();
    full_store();
    missing_behind_present();
    reset_traffic();
    note($sformatf("finished, %0d commits, %0d pushes", commits, pushes));
    done = 1'b1;
  end

  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on MULTIDRIVEN */
  /* verilator lint_on BLKSEQ */

endmodule
