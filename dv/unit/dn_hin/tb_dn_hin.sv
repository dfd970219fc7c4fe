// Estimate ingress unit test

`timescale 1ns / 1ps

`include "../dn_bench_run.svh"
`include "../dn_model_dpi.svh"

module tb_dn_hin;

  // Two-beat granules run every scenario, the others a subset
  typedef struct packed {
    int nant;
    int nlayer;
    logic [31:0] seed;
    bit full_plan;
    bit shell;
  } build_t;

  // The last build frees the covariance store through dn_cinv and its core
  localparam int NBENCH = 4;
  localparam build_t BUILDS[NBENCH] = '{
      '{nant: 8, nlayer: 4, seed: 32'h2468_ACE1, full_plan: 1'b1, shell: 1'b0},
      '{nant: 8, nlayer: 2, seed: 32'h1357_9BDF, full_plan: 1'b0, shell: 1'b0},
      '{nant: 32, nlayer: 8, seed: 32'h0F0F_1234, full_plan: 1'b0, shell: 1'b0},
      '{nant: 8, nlayer: 4, seed: 32'h7531_8642, full_plan: 1'b0, shell: 1'b1}
  };

  logic clk;
  logic [NBENCH-1:0] done;
  int passed[NBENCH];
  int failed[NBENCH];

  dn_bench_run #(
      .NBENCH(NBENCH),
      .WATCHDOG_CYCLES(300_000),
      .NAME("ingress test")
  ) u_run (
      .*
  );

  for (genvar b = 0; b < NBENCH; b++) begin : g_build
    tb_dn_hin_bench #(
        .NANT(BUILDS[b].nant),
        .NLAYER(BUILDS[b].nlayer),
        .SEED(BUILDS[b].seed),
        .FULL_PLAN(BUILDS[b].full_plan),
        .SHELL(BUILDS[b].shell)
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
module tb_dn_hin_bench
  import dn_pkg::*;
#(
    parameter int NANT = 8,
    parameter int NLAYER = 4,
    parameter logic [31:0] SEED = 1,
    parameter bit FULL_PLAN = 1,
    parameter bit SHELL = 0
) (
    input  logic clk,
    output logic done,
    output int   passed,
    output int   failed
);
  /* verilator lint_on DECLFILENAME */

  // Helpers take whole ints and the model returns more than this test reads
  /* verilator lint_off UNUSEDSIGNAL */
  // Bench processes keep blocking temporaries and share queues with the stimulus
  /* verilator lint_off BLKSEQ */
  /* verilator lint_off MULTIDRIVEN */

  localparam int BEATS = NANT * NLAYER / BEAT_LANES;
  localparam int LIDX_W = $clog2(NLAYER);
  localparam int HS_DEPTH = 96;
  localparam int NRB_MAX = 273;

  typedef logic [AXIS_IN_W-1:0] beat_t;

  // A granule expected at the granule store
  typedef struct {
    dn_gran_hdr_t hdr;
    beat_t masked[BEATS];
    string name;
    int first_cycle;
  } expect_t;

  typedef struct {
    logic [SLOT_W-1:0] slot;
    logic [EPOCH_W-1:0] epoch;
    int count;
    int cov;
  } close_t;

  logic rst_n = 1'b0;
  logic s_axis_est_tvalid = 1'b0;
  logic s_axis_est_tready;
  beat_t s_axis_est_tdata = '0;
  logic s_axis_est_tlast = 1'b0;
  logic [EST_TUSER_W-1:0] s_axis_est_tuser = '0;

  dn_cfg_if cfg_bus ();
  dn_stat_if stat_bus ();
  dn_deadline_if deadline_bus ();
  dn_close_if close_bus ();
  dn_abort_if abort_bus ();

  logic abort_start = 1'b0;
  logic cur_aborted = 1'b0;
  logic prev_aborted = 1'b0;
  assign abort_bus.start = abort_start;
  assign abort_bus.cur_aborted = cur_aborted;
  assign abort_bus.prev_aborted = prev_aborted;
  dn_gstore_if #(
      .NANT  (NANT),
      .NLAYER(NLAYER)
  ) gstore_bus ();
  dn_hstore_if #(
      .NANT  (NANT),
      .NLAYER(NLAYER)
  ) hstore_bus ();
  dn_cov_if #(
      .NANT   (NANT),
      .NRB_MAX(NRB_MAX)
  ) cov_bus ();

  dn_hin #(
      .NANT(NANT),
      .NLAYER(NLAYER),
      .NRB_MAX(NRB_MAX)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_est_tvalid(s_axis_est_tvalid),
      .s_axis_est_tready(s_axis_est_tready),
      .s_axis_est_tdata(s_axis_est_tdata),
      .s_axis_est_tlast(s_axis_est_tlast),
      .s_axis_est_tuser(s_axis_est_tuser),
      .cfg_bus(cfg_bus.user),
      .gstore_bus(gstore_bus.hin),
      .hstore_bus(hstore_bus.hin),
      .close_bus(close_bus.hin),
      .deadline_bus(deadline_bus.hin),
      .stat_bus(stat_bus.hin),
      .abort_bus(abort_bus.hin),
      .cov_bus(cov_bus.hin)
  );

  `include "../dn_bench_random.svh"

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("[%0dx%0d] FAIL %s", NANT, NLAYER, what);
    end
  endfunction

  function automatic void note(string what);
    $display("[%0dx%0d] %s", NANT, NLAYER, what);
  endfunction

  // ---------------------------------------------------------------------
  // Slot contexts and tables, as the slot unit presents them

  dn_slot_cfg_t table_of[int];
  dn_slot_drv_t drv_of  [int];

  initial begin
    cfg_bus.active = '0;
    cfg_bus.previous = '0;
    cfg_bus.active_drv = '0;
    cfg_bus.previous_drv = '0;
    cfg_bus.intake_lead = LEAD_RESET;
    cfg_bus.cur = '0;
    cfg_bus.prev = '0;
    cfg_bus.boundary = 1'b0;
    deadline_bus.urgent = '0;
    deadline_bus.slot = '0;
  end

  // Derive granule counts, bases and sizes for a table
  function automatic dn_slot_drv_t derive(dn_slot_cfg_t tbl);
    dn_slot_drv_t drv;
    int base;
    int cov_base;
    drv = '0;
    base = 0;
    cov_base = 0;
    for (int a = 0; a < NALLOC; a++) begin
      drv.alloc[a].cov_base = GIDX_W'(cov_base);
      if (tbl.alloc[a].enable && tbl.alloc[a].irc) begin
        int groups;
        groups = (int'(tbl.alloc[a].prb_count) + int'(cov_prbs(tbl.alloc[a].cov_group)) - 1) /
            int'(cov_prbs(tbl.alloc[a].cov_group));
        drv.alloc[a].cov_count = GIDX_W'(groups);
        cov_base += groups;
      end
      if (tbl.alloc[a].enable) begin
        int size;
        int count;
        size = 1 << int'(tbl.alloc[a].gran);
        count = (int'(tbl.alloc[a].prb_count) + size - 1) / size;
        drv.alloc[a].gran_count = GIDX_W'(count);
        drv.alloc[a].gran_base = GIDX_W'(base);
        drv.alloc[a].psize = psize_of(tbl.alloc[a].layers);
        base += count;
      end
    end
    drv.gran_total = (GIDX_W + 1)'(base);
    drv.cov_total  = GIDX_W'(cov_base);
    for (int b = 0; b < NRB_LIMIT; b++) begin
      drv.block_last[b] = rand32() % 3 == 0;
    end
    return drv;
  endfunction

  // Group position that a granule's header carries
  function automatic int expect_cov_pos(int slot, int alloc, int gran);
    dn_slot_cfg_t tbl;
    dn_slot_drv_t drv;
    tbl = table_of[slot];
    drv = drv_of[slot];
    if (tbl.alloc[alloc].irc) begin
      return int'(drv.alloc[alloc].cov_base) + (gran << int'(tbl.alloc[alloc].gran))
          / int'(cov_prbs(tbl.alloc[alloc].cov_group));
    end
    for (int a = alloc + 1; a < NALLOC; a++) begin
      if (tbl.alloc[a].enable && tbl.alloc[a].irc) begin
        return int'(drv.alloc[a].cov_base);
      end
    end
    return int'(drv.cov_total);
  endfunction

  function automatic dn_alloc_t make_alloc(int layers, int gran, int prb_start, int prb_count,
                                           logic [31:0] mask);
    dn_alloc_t alloc;
    alloc.enable = 1'b1;
    alloc.layers = LAYER_W'(layers);
    alloc.gran = 2'(gran);
    alloc.prb_start = PRB_W'(prb_start);
    alloc.prb_count = PRB_W'(prb_count);
    alloc.noise_var = rand32();
    alloc.ant_mask = mask;
    alloc.irc = 1'b0;
    alloc.cov_group = COV_4PRB;
    return alloc;
  endfunction

  function automatic dn_slot_cfg_t empty_table(int budget);
    dn_slot_cfg_t tbl;
    tbl = '0;
    tbl.nrb = PRB_W'(NRB_MAX);
    tbl.budget = BUDGET_W'(budget);
    tbl.det_floor = FLOOR_W'(rand_range(1, 5000));
    tbl.out_shift = OSHIFT_RESET;
    return tbl;
  endfunction

  // Tables of a slot, known to the source ahead of its boundary
  function automatic void prepare(int slot, dn_slot_cfg_t tbl);
    table_of[slot] = tbl;
    drv_of[slot]   = derive(tbl);
  endfunction

  // Move the contexts and tables to slot s on the next edge, with boundary high after it
  task automatic move_to(int slot, int epoch, dn_slot_cfg_t tbl);
    @(posedge clk);
    if (!table_of.exists(slot)) begin
      prepare(slot, tbl);
    end
    cfg_bus.prev <= cfg_bus.cur;
    cfg_bus.cur <= '{valid: 1'b1, slot: SLOT_W'(slot), epoch: EPOCH_W'(epoch)};
    cfg_bus.previous <= cfg_bus.active;
    cfg_bus.previous_drv <= cfg_bus.active_drv;
    cfg_bus.active <= tbl;
    cfg_bus.active_drv <= drv_of[slot];
    cfg_bus.boundary <= 1'b1;
  endtask

  // Boundary of slot s: contexts and tables move on one edge, boundary follows
  task automatic boundary(int slot, int epoch, dn_slot_cfg_t tbl);
    move_to(slot, epoch, tbl);
    @(posedge clk);
    cfg_bus.boundary <= 1'b0;
  endtask

  // ---------------------------------------------------------------------
  // Event and close monitors

  int ev_accepted = 0;
  int ev_old = 0;
  int ev_order = 0;
  int ev_epoch = 0;
  int ev_missing = 0;
  int ev_aborted = 0;
  int ev_cov_accepted = 0;
  int ev_cov_dropped = 0;
  int ev_cov_missing = 0;
  int tready_low_run = 0;
  int tready_low_max = 0;
  int hs_writes = 0;
  close_t closes[$];
  int close_cycle[$];
  int cycle = 0;
  int last_accept_cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      ev_accepted <= ev_accepted + int'(stat_bus.ev_gran_accepted);
      ev_old <= ev_old + int'(stat_bus.ev_gran_old);
      ev_order <= ev_order + int'(stat_bus.ev_gran_order);
      ev_epoch <= ev_epoch + int'(stat_bus.ev_gran_epoch);
      ev_missing <= ev_missing + int'(stat_bus.ev_gran_missing);
      ev_aborted <= ev_aborted + int'(stat_bus.ev_gran_aborted);
      ev_cov_accepted <= ev_cov_accepted + int'(stat_bus.ev_cov_accepted);
      ev_cov_dropped <= ev_cov_dropped + int'(stat_bus.ev_cov_dropped);
      ev_cov_missing <= ev_cov_missing + int'(stat_bus.ev_cov_missing);
      hs_writes <= hs_writes + int'(hstore_bus.wr_en);
      if (s_axis_est_tvalid && !s_axis_est_tready) begin
        tready_low_run <= tready_low_run + 1;
        if (tready_low_run + 1 > tready_low_max) tready_low_max <= tready_low_run + 1;
      end else begin
        tready_low_run <= 0;
      end
      if (close_bus.valid) begin
        closes.push_back('{slot: close_bus.slot, epoch: close_bus.epoch,
                         count: int'(close_bus.count), cov: int'(close_bus.cov)});
        close_cycle.push_back(cycle);
      end
      if (s_axis_est_tvalid && s_axis_est_tready) begin
        last_accept_cycle <= cycle;
      end
    end
  end

  int mark_accepted;
  int mark_old;
  int mark_order;
  int mark_epoch;
  int mark_missing;
  int mark_cov_accepted;
  int mark_cov_dropped;
  int mark_cov_missing;

  task automatic mark();
    mark_cov_accepted = ev_cov_accepted;
    mark_cov_dropped = ev_cov_dropped;
    mark_cov_missing = ev_cov_missing;
    mark_accepted = ev_accepted;
    mark_old = ev_old;
    mark_order = ev_order;
    mark_epoch = ev_epoch;
    mark_missing = ev_missing;
  endtask

  task automatic expect_events(string what, int accepted, int old, int order, int epoch,
                               int missing, int cov_accepted = 0, int cov_dropped = 0,
                               int cov_missing = 0);
    repeat (4) @(posedge clk);
    check(ev_cov_accepted - mark_cov_accepted == cov_accepted, $sformatf(
          "%s: %0d covariance entries accepted, expected %0d",
          what,
          ev_cov_accepted - mark_cov_accepted,
          cov_accepted
          ));
    check(ev_cov_dropped - mark_cov_dropped == cov_dropped, $sformatf(
          "%s: %0d covariance entries dropped, expected %0d",
          what,
          ev_cov_dropped - mark_cov_dropped,
          cov_dropped
          ));
    check(ev_cov_missing - mark_cov_missing == cov_missing, $sformatf(
          "%s: %0d covariance groups missing, expected %0d",
          what,
          ev_cov_missing - mark_cov_missing,
          cov_missing
          ));
    check(ev_accepted - mark_accepted == accepted, $sformatf(
          "%s: %0d accepted, expected %0d", what, ev_accepted - mark_accepted, accepted));
    check(ev_old - mark_old == old, $sformatf(
          "%s: %0d old, expected %0d", what, ev_old - mark_old, old));
    check(ev_order - mark_order == order, $sformatf(
          "%s: %0d order errors, expected %0d", what, ev_order - mark_order, order));
    check(ev_epoch - mark_epoch == epoch, $sformatf(
          "%s: %0d epoch errors, expected %0d", what, ev_epoch - mark_epoch, epoch));
    check(ev_missing - mark_missing == missing, $sformatf(
          "%s: %0d missing, expected %0d", what, ev_missing - mark_missing, missing));
    mark();
  endtask

  task automatic expect_close(string what, int slot, int epoch, int count);
    close_t entry;
    if (closes.size() == 0) begin
      check(0, $sformatf("%s: no intake close", what));
      return;
    end
    entry = closes.pop_front();
    void'(close_cycle.pop_front());
    check(entry.slot == SLOT_W'(slot) && entry.epoch == EPOCH_W'(epoch) && entry.count == count,
          $sformatf(
          "%s: close slot %0d epoch %0d count %0d, expected %0d %0d %0d",
          what,
          entry.slot,
          entry.epoch,
          entry.count,
          slot,
          epoch,
          count
          ));
  endtask

  task automatic expect_no_close(string what);
    check(closes.size() == 0, $sformatf(
          "%s: unexpected intake close of slot %0d",
          what,
          (closes.size() != 0) ? int'(closes[0].slot) : -1
          ));
  endtask

  // ---------------------------------------------------------------------
  // Granule store reader, as the Gram unit reads it

  expect_t expect_q[$];
  int consumed = 0;
  int hs_seq = 0;
  beat_t hs_mem[HS_DEPTH][BEATS];
  int hs_write_cycle[HS_DEPTH];
  int hs_release[$];
  bit hs_hold = 1'b0;
  bit reader_stop = 1'b0;

  logic [LIDX_W-1:0] rd_layer;
  logic rd_active;
  logic [LIDX_W:0] rd_pipe;
  logic rd_pipe_valid;
  expect_t rd_expect;
  bit rd_ok;

  function automatic logic [CPLX_W-1:0] expect_entry(expect_t e, int ant, int layer);
    int index;
    logic [CPLX_W-1:0] raw;
    index = ant * NLAYER + layer;
    raw   = e.masked[index/BEAT_LANES][CPLX_W*(index%BEAT_LANES)+:CPLX_W];
    return {raw[CPLX_W-1:SMP_W] << e.hdr.hexp, raw[SMP_W-1:0] << e.hdr.hexp};
  endfunction

  always_ff @(posedge clk) begin
    gstore_bus.take <= 1'b0;
    rd_pipe_valid   <= 1'b0;
    if (!rst_n) begin
      rd_active <= 1'b0;
      rd_pipe_valid <= 1'b0;
    end else begin
      // Issue one column pair per cycle
      if (!rd_active && gstore_bus.valid && !gstore_bus.take && !reader_stop) begin
        rd_active <= 1'b1;
        rd_layer  <= '0;
        rd_ok = 1'b1;
        if (expect_q.size() == 0) begin
          check(0, "granule at the store with none expected");
          rd_expect.name = "unexpected";
          rd_expect.hdr  = gstore_bus.hdr;
        end else begin
          rd_expect = expect_q.pop_front();
          check(gstore_bus.hdr == rd_expect.hdr, $sformatf(
                "%s: header %p, expected %p", rd_expect.name, gstore_bus.hdr, rd_expect.hdr));
        end
      end
      if (rd_active) begin
        rd_pipe_valid <= 1'b1;
        rd_pipe <= (LIDX_W + 1)'(rd_layer);
        rd_layer <= rd_layer + 1'b1;
        if (int'(rd_layer) == NLAYER - 1) begin
          rd_active <= 1'b0;
          gstore_bus.take <= 1'b1;
        end
      end

      // Compare the columns that return
      if (rd_pipe_valid) begin
        int layer;
        layer = int'(rd_pipe);
        for (int ant = 0; ant < NANT; ant++) begin
          if (gstore_bus.col_a[ant] != expect_entry(
                  rd_expect, ant, layer
              ) || gstore_bus.col_b[ant] != expect_entry(
                  rd_expect, ant, NLAYER - 1 - layer
              )) begin
            rd_ok = 1'b0;
          end
        end
        if (layer == NLAYER - 1) begin
          check(rd_ok, $sformatf("%s: normalized columns differ", rd_expect.name));
          if (rd_expect.hdr.irc) begin
            // Beats of a granule dropped just before may reach the slot, never its own beats
            check(hs_write_cycle[hs_seq%HS_DEPTH] < rd_expect.first_cycle + 3, $sformatf(
                  "%s: IRC granule written to H store slot %0d", rd_expect.name, hs_seq % HS_DEPTH
                  ));
          end else begin
            for (int b = 0; b < BEATS; b++) begin
              if (hs_mem[hs_seq%HS_DEPTH][b] != rd_expect.masked[b]) begin
                rd_ok = 1'b0;
              end
            end
            check(rd_ok, $sformatf("%s: H store slot %0d differs", rd_expect.name, hs_seq % HS_DEPTH
                  ));
          end
          hs_release.push_back(hs_seq);
          hs_seq++;
          consumed++;
        end
      end
    end
  end

  assign gstore_bus.col_a_idx = rd_layer;
  assign gstore_bus.col_b_idx = LIDX_W'(NLAYER - 1) - rd_layer;

  // H store: capture writes, free slots after a delay
  int hs_wait = 0;

  always_ff @(posedge clk) begin
    hstore_bus.rel <= 1'b0;
    if (rst_n) begin
      if (hstore_bus.wr_en) begin
        hs_mem[hstore_bus.wr_slot][hstore_bus.wr_beat] <= hstore_bus.wr_data;
        hs_write_cycle[hstore_bus.wr_slot] <= cycle;
      end
      if (!hs_hold && hs_release.size() != 0) begin
        if (hs_wait > 0) begin
          hs_wait--;
        end else begin
          void'(hs_release.pop_front());
          hstore_bus.rel <= 1'b1;
          hs_wait = (rand32() % 4 == 0) ? rand_range(1, 8) : 0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // Covariance store, as the covariance inverter frees it

  localparam int CBEATS = cov_beats(NANT);
  localparam int COV_DEPTH = cov_groups_max(NRB_MAX);

  typedef struct {
    dn_cov_hdr_t hdr;
    beat_t beats[CBEATS];
    string name;
  } cov_expect_t;

  cov_expect_t cov_expect_q[$];
  beat_t cov_mem[COV_DEPTH][CBEATS];
  int cov_next_slot = 0;
  int cov_release_q[$];
  bit cov_hold = 1'b0;
  int cov_wait = 0;
  int cov_pushes = 0;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (cov_bus.wr_en) begin
        cov_mem[cov_bus.wr_slot][cov_bus.wr_beat] <= cov_bus.wr_data;
      end
      if (cov_bus.push) begin
        cov_expect_t e;
        bit same;
        cov_pushes++;
        check(int'(cov_bus.push_slot) == cov_next_slot, $sformatf(
              "covariance push into store slot %0d, expected %0d", cov_bus.push_slot, cov_next_slot
              ));
        cov_next_slot = (cov_next_slot + 1) % COV_DEPTH;
        cov_release_q.push_back(int'(cov_bus.push_slot));
        if (cov_expect_q.size() == 0) begin
          check(0, $sformatf("covariance push %p with none expected", cov_bus.hdr));
        end else begin
          e = cov_expect_q.pop_front();
          check(cov_bus.hdr == e.hdr, $sformatf(
                "%s: covariance header %p, expected %p", e.name, cov_bus.hdr, e.hdr));
          if (!e.hdr.missing) begin
            same = 1'b1;
            for (int b = 0; b < CBEATS; b++) begin
              same &= (cov_mem[cov_bus.push_slot][b] == e.beats[b]);
            end
            check(same, $sformatf("%s: covariance store slot %0d differs", e.name, cov_bus.push_slot
                  ));
          end
        end
      end
    end
  end

  // Compare the cov field of each close with the groups pushed for its slot
  int groups_pushed[int];
  close_t cov_checks[$];
  int cov_checked = 0;
  int groups_total = 0;
  bit cov_idle;

  function automatic int slot_key(logic [SLOT_W-1:0] slot, logic [EPOCH_W-1:0] epoch);
    return int'(epoch) * 256 + int'(slot);
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (cov_bus.push) begin
        int key;
        key = slot_key(cov_bus.hdr.slot, cov_bus.hdr.epoch);
        if (!groups_pushed.exists(key)) begin
          groups_pushed[key] = 0;
        end
        groups_pushed[key] += int'(cov_bus.hdr.run);
        groups_total += int'(cov_bus.hdr.run);
      end
      if (close_bus.valid) begin
        cov_checks.push_back('{slot: close_bus.slot, epoch: close_bus.epoch,
                             count: int'(close_bus.count), cov: int'(close_bus.cov)});
      end

      // A close has pushed every group once no entry or run of the intake waits for its push
      cov_idle = (u_dut.u_cov.runq_count == '0) && !u_dut.u_cov.entry_pend
          && !u_dut.u_cov.run_direct && (u_dut.u_cov.done_pipe == '0) && !cov_bus.push;
      if (cov_idle) begin
        while (cov_checks.size() != 0) begin
          close_t c;
          int key;
          int pushed;
          c = cov_checks.pop_front();
          key = slot_key(c.slot, c.epoch);
          pushed = groups_pushed.exists(key) ? groups_pushed[key] : 0;
          check(c.cov == pushed, $sformatf(
                "close of slot %0d epoch %0d gives cov %0d, %0d groups pushed", c.slot, c.epoch,
                c.cov, pushed));
          groups_pushed.delete(key);
          cov_checked++;
        end
      end
    end
  end

  // Forget the pushes of an aborted intake, which closes silently
  task automatic forget_pushes(int slot, int epoch);
    groups_pushed.delete(slot_key(SLOT_W'(slot), EPOCH_W'(epoch)));
  endtask

  // Free store slots as the covariance inverter would, or through it. The inverter is cleared
  // with the intake by an abort, so nothing is freed in the abort cycle.
  int ring_held = 0;
  int ring_commits = 0;
  int shell_listed = 0;

  if (!SHELL) begin : g_release
    always_ff @(posedge clk) begin
      cov_bus.rel <= 1'b0;
      if (rst_n && !abort_start && !cov_hold && cov_release_q.size() != 0) begin
        if (cov_wait > 0) begin
          cov_wait--;
        end else begin
          void'(cov_release_q.pop_front());
          cov_bus.rel <= 1'b1;
          cov_wait = (rand32() % 4 == 0) ? rand_range(1, 20) : 0;
        end
      end
    end
  end else begin : g_shell
    dn_qring_if #(.NANT(NANT)) qring_bus ();

    dn_cinv #(
        .NANT(NANT),
        .NRB_MAX(NRB_MAX),
        .CINV_MACS(16)
    ) u_shell (
        .clk(clk),
        .rst_n(rst_n && !abort_start),
        .cov_bus(cov_bus.cinv),
        .qring_bus(qring_bus.cinv)
    );

    // Release committed ring slots in order after a short whitening time
    int ring_wait = 0;

    always @(posedge clk) begin
      shell_listed = u_shell.u_cinv_chk.groups.size();
    end

    always_ff @(posedge clk) begin
      qring_bus.rel <= 1'b0;
      if (!rst_n || abort_start) begin
        ring_held = 0;
      end else begin
        if (qring_bus.commit) begin
          ring_held++;
          ring_commits++;
        end
        if (ring_held != 0) begin
          if (ring_wait > 0) begin
            ring_wait--;
          end else begin
            qring_bus.rel <= 1'b1;
            ring_held--;
            ring_wait = rand_range(0, 30);
          end
        end
      end
    end
  end

  // Shift c of a covariance entry, from the interface rules
  function automatic int expect_csh(beat_t beats[CBEATS], logic [31:0] mask, logic [31:0] noise);
    int um;
    bit seen;
    int u;
    seen = 1'b0;
    um   = 0;
    for (int i = 0; i < NANT; i++) begin
      if (mask[i]) begin
        int d;
        int e;
        int re;
        int value;
        d = int'($signed(beats[0][16*i+:5]));
        e = i * NANT - i * (i - 1) / 2;
        re = int'($signed(beats[1+e/BEAT_LANES][CPLX_W*(e%BEAT_LANES)+:SMP_W]));
        value = 2 * d + ((re > 0) ? int'(bit_length(64'(re))) : 0);
        if (!seen || value > um) begin
          um = value;
        end
        seen = 1'b1;
      end
    end
    u = int'(bit_length(64'(noise)));
    if (seen && um > u) begin
      u = um;
    end
    return u + 1 - 22;
  endfunction

  // Missing run expected at the covariance store
  task automatic expect_run(int slot, int epoch, int cov_pos, int run, string name);
    cov_expect_t e;
    e.hdr = '0;
    e.hdr.slot = SLOT_W'(slot);
    e.hdr.epoch = EPOCH_W'(epoch);
    e.hdr.cov_pos = GIDX_W'(cov_pos);
    e.hdr.missing = 1'b1;
    e.hdr.run = GIDX_W'(run);
    e.name = name;
    cov_expect_q.push_back(e);
  endtask

  // ---------------------------------------------------------------------
  // Estimate source

  int gap_percent = 0;

  // Drive on the falling edge, so the rising edge sees settled inputs
  task automatic drive_beat(beat_t data, bit last, logic [EST_TUSER_W-1:0] user);
    while (gap_percent != 0 && rand_range(
        0, 99
    ) < gap_percent) begin
      s_axis_est_tvalid = 1'b0;
      @(negedge clk);
    end
    s_axis_est_tvalid = 1'b1;
    s_axis_est_tdata  = data;
    s_axis_est_tlast  = last;
    s_axis_est_tuser  = user;
    // tready depends on tuser, so let it settle before sampling
    #1;
    while (!s_axis_est_tready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
  endtask

  // Framing: 0 normal, 1 early TLAST, 2 TLAST one beat late
  task automatic send(int slot, int epoch, int alloc, int gran, int framing, bit accept,
                      string name, int kind = 0, int pause = 0, bit cov_bit = 1'b0);
    int h[512];
    beat_t beats[BEATS+1];
    dn_est_user_t user;
    int nbeats;
    int amplitude;

    amplitude = rand_range(0, 15);
    for (int e = 0; e < NANT * NLAYER; e++) begin
      h[2*e]   = int'($signed(16'(rand32()))) >>> amplitude;
      h[2*e+1] = int'($signed(16'(rand32()))) >>> amplitude;
      if (kind == 1) begin
        h[2*e]   = 0;
        h[2*e+1] = 0;
      end else if (kind == 2) begin
        h[2*e]   = (rand32() % 2 == 0) ? -32768 : 32767;
        h[2*e+1] = -1;
      end
      beats[e/BEAT_LANES][CPLX_W*(e%BEAT_LANES)+:CPLX_W] = {16'(h[2*e+1]), 16'(h[2*e])};
    end
    beats[BEATS] = beats[0];

    // Expected content from the slot's own table
    if (accept) begin
      expect_t e;
      dn_alloc_t a;
      dn_alloc_drv_t d;
      int hexp;
      int a24[128];
      int aexp;
      int sigma_m;
      int inv_blk[128];
      int inv_bexp[16];
      int w[512];
      int wexp[8];
      int sinr[8];
      int flags;
      int gidx;
      a = table_of[slot].alloc[alloc];
      d = drv_of[slot].alloc[alloc];
      gidx = int'(d.gran_base) + gran;
      dn_c_granule(NANT, NLAYER, int'(a.layers), a.ant_mask, a.noise_var,
                   32'(table_of[slot].det_floor), h, hexp, a24, aexp, sigma_m, inv_blk, inv_bexp, w,
                   wexp, sinr, flags);
      e.name = name;
      e.hdr.slot = SLOT_W'(slot);
      e.hdr.epoch = EPOCH_W'(epoch);
      e.hdr.alloc = ALLOC_W'(alloc);
      e.hdr.gidx = GIDX_W'(gidx);
      e.hdr.layers = a.layers;
      e.hdr.psize = d.psize;
      e.hdr.block_last = drv_of[slot].block_last[gidx];
      e.hdr.hexp = HEXP_W'(hexp);
      e.hdr.noise_var = a.noise_var;
      e.hdr.det_floor = table_of[slot].det_floor;
      e.hdr.irc = a.irc;
      e.hdr.cov_missing = 1'b0;
      e.hdr.cov_singular = 1'b0;
      e.hdr.uexp = '0;
      e.hdr.cov_pos = GIDX_W'(expect_cov_pos(slot, alloc, gran));
      for (int b = 0; b < BEATS; b++) begin
        for (int lane = 0; lane < BEAT_LANES; lane++) begin
          int index;
          bit keep;
          index = b * BEAT_LANES + lane;
          keep = a.ant_mask[index/NLAYER] && (index % NLAYER < int'(a.layers));
          e.masked[b][CPLX_W*lane+:CPLX_W] = keep ? beats[b][CPLX_W*lane+:CPLX_W] : '0;
        end
      end
      expect_q.push_back(e);
    end

    user = '0;
    user.slot = SLOT_W'(slot);
    user.epoch = EPOCH_W'(epoch);
    user.alloc = ALLOC_W'(alloc);
    user.gran = GIDX_W'(gran);
    user.cov = cov_bit;
    user.reserved = cov_bit ? 6'h3F : 6'h00;
    nbeats = (framing == 1) ? 1 : (framing == 2) ? BEATS + 1 : BEATS;
    if (clk) begin
      @(negedge clk);
    end
    for (int b = 0; b < nbeats; b++) begin
      drive_beat(beats[b], b == nbeats - 1, user);
      if (b == 0 && accept) begin
        expect_q[expect_q.size()-1].first_cycle = cycle - 1;
      end
      if (b == 0 && pause != 0) begin
        s_axis_est_tvalid = 1'b0;
        repeat (pause) @(negedge clk);
      end
    end
    s_axis_est_tvalid = 1'b0;
  endtask

  // Covariance entry. Framing: 0 normal, 1 early TLAST, 2 TLAST one beat late.
  task automatic send_cov(int slot, int epoch, int alloc, int group, int framing, bit accept,
                          string name, int pause = 0);
    beat_t beats[CBEATS+1];
    dn_est_user_t user;
    int nbeats;
    int amplitude;

    for (int b = 0; b <= CBEATS; b++) begin
      beats[b] = {16{rand32()}};
    end
    amplitude = rand_range(0, 15);
    for (int k = 0; k < NANT; k++) begin
      beats[0][16*k+:5] = 5'(rand_range(-16, 15));
    end
    for (int e = 0; e < cov_entries(NANT); e++) begin
      beats[1+e/BEAT_LANES][CPLX_W*(e%BEAT_LANES)+:CPLX_W] = {
        16'(int'($signed(16'(rand32()))) >>> amplitude),
        16'(int'($signed(16'(rand32()))) >>> amplitude)
      };
    end

    if (accept) begin
      cov_expect_t e;
      dn_alloc_t   a;
      a = table_of[slot].alloc[alloc];
      e.name = name;
      e.hdr = '0;
      e.hdr.slot = SLOT_W'(slot);
      e.hdr.epoch = EPOCH_W'(epoch);
      e.hdr.cov_pos = GIDX_W'(int'(drv_of[slot].alloc[alloc].cov_base) + group);
      e.hdr.run = GIDX_W'(1);
      e.hdr.csh = CSH_W'(expect_csh(beats[0:CBEATS-1], a.ant_mask, a.noise_var));

      // The model takes c from the same rule
      begin
        int raw[544];
        int q[2048];
        int csh;
        int qexp;
        int singular;
        raw = '{default: 0};
        for (int b = 0; b < CBEATS; b++) begin
          for (int lane = 0; lane < BEAT_LANES; lane++) begin
            raw[16*b+lane] = int'(beats[b][CPLX_W*lane+:CPLX_W]);
          end
        end
        dn_c_cov_invert(NANT, a.ant_mask, a.noise_var, 32'(table_of[slot].det_floor), raw, csh, q,
                        qexp, singular);
        check(csh == int'(e.hdr.csh), $sformatf(
              "%s: model shift %0d, bench rule %0d", name, csh, int'(e.hdr.csh)));
      end
      e.hdr.ant_mask  = a.ant_mask;
      e.hdr.noise_var = a.noise_var;
      e.hdr.det_floor = table_of[slot].det_floor;
      for (int b = 0; b < CBEATS; b++) begin
        e.beats[b] = beats[b];
      end
      cov_expect_q.push_back(e);
    end

    user = '0;
    user.slot = SLOT_W'(slot);
    user.epoch = EPOCH_W'(epoch);
    user.alloc = ALLOC_W'(alloc);
    user.gran = GIDX_W'(group);
    user.cov = 1'b1;
    nbeats = (framing == 1) ? CBEATS - 1 : (framing == 2) ? CBEATS + 1 : CBEATS;
    if (clk) begin
      @(negedge clk);
    end
    for (int b = 0; b < nbeats; b++) begin
      drive_beat(beats[b], b == nbeats - 1, user);
      if (b == 0 && pause != 0) begin
        s_axis_est_tvalid = 1'b0;
        repeat (pause) @(negedge clk);
      end
    end
    s_axis_est_tvalid = 1'b0;
  endtask

  task automatic wait_consumed();
    int guard;
    guard = 0;
    while (expect_q.size() != 0 || rd_active || rd_pipe_valid) begin
      @(posedge clk);
      guard++;
      if (guard > 20000) begin
        check(0, $sformatf("%0d expected granules never reached the store", expect_q.size()));
        expect_q.delete();
        break;
      end
    end
    repeat (4) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------
  // Scenarios

  // Send the five granules of allocations 2 and 3 of the basic table
  task automatic send_later_allocs(int slot, int epoch, string prefix);
    for (int g = 0; g < 3; g++) begin
      send(slot, epoch, 2, g, 0, 1'b1, $sformatf("%s a2 g%0d", prefix, g));
    end
    send(slot, epoch, 3, 0, 0, 1'b1, {prefix, " a3 g0"});
    send(slot, epoch, 3, 1, 0, 1'b1, {prefix, " a3 g1"});
  endtask

  dn_slot_cfg_t tbl_basic;
  dn_slot_cfg_t tbl_long;
  dn_slot_cfg_t tbl_short;

  task automatic basic_slot();
    tbl_basic = empty_table(3000);
    tbl_basic.alloc[0] = make_alloc(2, 1, 0, 10, 32'hFFFF_FF5B);
    tbl_basic.alloc[2] = make_alloc(NLAYER, 0, 10, 3, 32'hFFFF_FFFF);
    tbl_basic.alloc[3] = make_alloc(1, 2, 13, 5, 32'h0000_0006);
    tbl_basic.alloc[4] = make_alloc(2, 0, 30, 2, 32'hFFFF_FFFF);
    tbl_basic.alloc[4].enable = 1'b0;
    boundary(10, 1, tbl_basic);
    mark();
    gap_percent = 30;
    for (int g = 0; g < 5; g++) begin
      send(10, 1, 0, g, 0, 1'b1, $sformatf("basic a0 g%0d", g), (g == 1) ? 1 : (g == 2) ? 2 : 0);
    end
    send_later_allocs(10, 1, "basic");
    gap_percent = 0;
    wait_consumed();
    expect_events("basic slot", 10, 0, 0, 0, 0);
    expect_close("basic slot, last listed granule", 10, 1, 10);
    note("basic slot: 10 granules placed, masked and normalized");
  endtask

  task automatic rate_check();
    int start;
    int span;
    boundary(11, 1, tbl_basic);
    mark();
    start = -1;
    fork
      begin
        for (int g = 0; g < 5; g++) begin
          send(11, 1, 0, g, 0, 1'b1, $sformatf("rate a0 g%0d", g));
        end
      end
      begin
        do begin
          @(negedge clk);
          #2;
        end while (!(s_axis_est_tvalid && s_axis_est_tready));
        start = cycle;
      end
    join
    span = last_accept_cycle - start + 1;
    note($sformatf("rate: 5 granules of %0d beats accepted in %0d cycles", BEATS, span));

    // Only the full-size reader keeps up with one beat per cycle
    if (BEATS >= NLAYER + 4) begin
      check(span <= 5 * BEATS, $sformatf("rate: %0d cycles for %0d beats", span, 5 * BEATS));
    end
    send_later_allocs(11, 1, "rate");
    wait_consumed();
    expect_events("rate", 10, 0, 0, 0, 0);
    expect_close("rate slot", 11, 1, 10);
  endtask

  task automatic placement();
    tbl_long = empty_table(11880);
    tbl_long.alloc[1] = make_alloc(NLAYER, 1, 0, 273, 32'hFFFF_FFFF);
    boundary(12, 2, tbl_long);
    mark();

    // Granule 60 lost, granule 30 repeated, H store held until it fills
    hs_hold = 1'b1;
    gap_percent = 15;
    fork
      begin
        for (int g = 0; g < 137; g++) begin
          if (g != 60) begin
            send(12, 2, 1, g, 0, 1'b1, $sformatf("long g%0d", g));
          end
          if (g == 30) begin
            send(12, 2, 1, 30, 0, 1'b0, "long g30 repeated");
          end
        end
      end
      begin
        int moved;
        wait (hs_release.size() == HS_DEPTH);
        repeat (100) @(posedge clk);
        moved = 0;
        repeat (200) begin
          @(negedge clk);
          #2;
          moved += int'(s_axis_est_tvalid && s_axis_est_tready);
        end
        check(moved == 0 && s_axis_est_tvalid, $sformatf(
              "H store full: source moved %0d beats", moved));
        note("H store full, source stalled");
        hs_hold = 1'b0;
      end
    join
    gap_percent = 0;
    wait_consumed();
    expect_events("granule 60 lost, 30 repeated", 136, 0, 1, 0, 1);
    expect_close("long slot", 12, 2, 136);

    // Last granule lost: the slot closes one budget after its last beat
    tbl_short = tbl_long;
    tbl_short.budget = 16'd400;
    boundary(13, 2, tbl_short);
    mark();
    for (int g = 0; g < 136; g++) begin
      send(13, 2, 1, g, 0, 1'b1, $sformatf("short g%0d", g));
    end
    wait_consumed();
    repeat (450) @(posedge clk);
    expect_events("last granule lost", 136, 0, 0, 0, 1);
    if (close_cycle.size() != 0) begin
      int delay;
      delay = close_cycle[0] - last_accept_cycle;
      check(delay >= 400 && delay <= 406, $sformatf(
            "budget close %0d cycles after the last beat", delay));
    end
    expect_close("budget timeout", 13, 2, 136);
    note("placement: lost, repeated and last granules handled");
  endtask

  task automatic errors();
    // Epoch mismatch leaves the granule outstanding
    boundary(14, 3, tbl_basic);
    mark();
    send(14, 2, 0, 0, 0, 1'b0, "epoch mismatch g0");
    send(14, 3, 0, 1, 0, 1'b1, "after epoch mismatch g1");
    wait_consumed();
    expect_events("epoch mismatch", 1, 0, 0, 1, 1);

    // Disabled allocation, index beyond the allocation, backwards index
    send(14, 3, 4, 0, 0, 1'b0, "disabled allocation");
    send(14, 3, 0, 5, 0, 1'b0, "index beyond allocation");
    send(14, 3, 0, 0, 0, 1'b0, "backwards index");
    expect_events("placement errors", 0, 0, 3, 0, 0);

    // Framing errors, then resynchronize
    if (BEATS > 1) begin
      send(14, 3, 0, 2, 1, 1'b0, "early tlast");
    end
    send(14, 3, 0, 2, 2, 1'b0, "late tlast");
    send(14, 3, 0, 2, 0, 1'b1, "after framing errors g2");
    wait_consumed();
    expect_events("framing", 1, 0, (BEATS > 1) ? 2 : 1, 0, 0);

    // Deadlines of other slots do nothing, its own slot closes through the second entry
    deadline_bus.slot   <= {8'd98, 8'd99};
    deadline_bus.urgent <= 2'b11;
    repeat (20) @(posedge clk);
    expect_no_close("urgent for another slot");
    if (BEATS > 1) begin
      // The granule in flight when the intake closes is dropped
      fork
        send(14, 3, 0, 3, 0, 1'b0, "in flight at close", 0, 40);
        begin
          repeat (20) @(posedge clk);
          deadline_bus.slot[1] <= 8'd14;
        end
      join
      deadline_bus.urgent <= '0;
      expect_events("deadline close in flight", 0, 1, 0, 0, 7);
    end else begin
      deadline_bus.slot[1] <= 8'd14;
      repeat (5) @(posedge clk);
      deadline_bus.urgent <= '0;
      expect_events("deadline close", 0, 0, 0, 0, 7);
    end
    expect_close("deadline", 14, 3, 2);
    note("errors: epoch, placement, framing and deadline handled");
  endtask

  task automatic slot_gate();
    bit stalled;
    // Intake of slot 15 open, an estimate of slot 16 waits for its boundary
    boundary(15, 3, tbl_basic);
    mark();
    send(15, 3, 0, 0, 0, 1'b1, "gate s15 g0");
    wait_consumed();
    stalled = 1'b1;
    prepare(16, tbl_basic);
    fork
      send(16, 4, 0, 0, 0, 1'b1, "gate s16 g0");
      begin
        repeat (200) begin
          @(negedge clk);
          #2;
          if (s_axis_est_tready) begin
            stalled = 1'b0;
          end
        end
        check(stalled, "later slot: tready high before its boundary");
        check(consumed == hs_seq && expect_q.size() == 1,
              "later slot: granule accepted before its boundary");
        expect_no_close("later slot waiting");
        boundary(16, 4, tbl_basic);
      end
    join
    wait_consumed();
    expect_close("current-slot estimate closes the previous intake", 15, 3, 1);
    expect_events("later slot", 2, 0, 0, 0, 9);

    // Earlier slot and unknown tags are dropped
    send(15, 3, 0, 1, 0, 1'b0, "earlier slot");
    send(200, 4, 0, 1, 0, 1'b0, "unknown slot");
    send(16, 4, 0, 1, 0, 1'b1, "gate s16 g1");
    wait_consumed();
    expect_events("earlier slot", 1, 2, 0, 0, 0);

    // A slot with no allocation waits for the intake before it, then closes at once
    boundary(17, 5, empty_table(1000));
    repeat (100) @(posedge clk);
    expect_no_close("slot 16 within its budget");
    for (int n = 0; n < 4000 && closes.size() < 2; n++) begin
      @(posedge clk);
    end
    expect_close("budget close of slot 16", 16, 4, 2);
    expect_close("empty slot", 17, 5, 0);
    expect_events("empty slot", 0, 0, 0, 0, 8);
    note("slot gate: later slot held, earlier slot dropped, empty slot closed");
  endtask

  task automatic expiry();
    dn_slot_cfg_t tbl_slow;
    tbl_slow = tbl_basic;
    tbl_slow.budget = 16'd11880;

    // Intake of slot 18 stays open through the boundary of 19, closes at 20
    boundary(18, 5, tbl_slow);
    mark();
    for (int g = 0; g < 3; g++) begin
      send(18, 5, 0, g, 0, 1'b1, $sformatf("expiry g%0d", g));
    end
    wait_consumed();
    boundary(19, 5, empty_table(1000));
    repeat (50) @(posedge clk);
    expect_no_close("slot 18 across the boundary of 19");
    boundary(22, 5, empty_table(1000));
    repeat (10) @(posedge clk);
    // Slot 19 expires at the same boundary before its intake opens, so it takes no bank and
    // reports no close
    expect_close("slot 18 at the boundary of slot s+2", 18, 5, 3);
    expect_close("slot 22", 22, 5, 0);
    expect_events("expiry", 3, 0, 0, 0, 7);
    note("expiry: open intake closed at the second boundary");
  endtask

  task automatic reset_traffic();
    boundary(20, 6, tbl_basic);
    mark();
    send(20, 6, 2, 0, 0, 1'b1, "reset g0");
    wait_consumed();

    // Reset right after the first beat of a granule, with the rest waiting
    fork
      send(20, 6, 2, 1, 0, 1'b0, "reset g1");
      begin
        do begin
          @(negedge clk);
          #2;
        end while (!(s_axis_est_tvalid && s_axis_est_tready));
        @(negedge clk);
        rst_n = 1'b0;
      end
    join_any
    repeat (4) begin
      @(negedge clk);
      #2;
      check(!s_axis_est_tready, "reset: tready high while in reset");
    end
    disable fork;
    // The slot unit resets its contexts too
    cfg_bus.cur  <= '0;
    cfg_bus.prev <= '0;
    expect_q.delete();
    hs_release.delete();
    hs_seq   = 0;
    consumed = 0;
    closes.delete();
    close_cycle.delete();
    s_axis_est_tvalid = 1'b0;
    @(posedge clk);
    rst_n <= 1'b1;

    // A beat in the first cycle after reset waits for its boundary
    prepare(21, tbl_basic);
    fork
      send(21, 6, 0, 0, 0, 1'b1, "after reset g0");
      begin
        bit moved;
        moved = 1'b0;
        repeat (20) begin
          @(negedge clk);
          #2;
          moved |= s_axis_est_tvalid && s_axis_est_tready;
        end
        check(!moved && expect_q.size() == 1, "after reset: beat taken before any boundary");
        boundary(21, 6, tbl_basic);
      end
    join
    wait_consumed();
    mark();
    note("reset: traffic resumed after a reset in mid-granule");
  endtask

  // Abort with granules in the stores and one granule paused after its first beat
  task automatic abort_intake();
    int aborted_before;
    int writes_before;
    // Close any intake left open by earlier scenarios, then start from slot 40
    boundary(39, 7, empty_table(1000));
    boundary(40, 7, tbl_basic);
    repeat (10) @(posedge clk);
    closes.delete();
    close_cycle.delete();
    mark();
    reader_stop = 1'b1;
    send(40, 7, 0, 0, 0, 1'b0, "abort g0");
    aborted_before = ev_aborted;
    fork
      send(40, 7, 0, 1, 0, 1'b0, "abort g1", 0, 30);
      begin
        repeat (8) @(negedge clk);
        // A one-beat granule is whole before the pause, so only longer ones are cut
        check(s_axis_est_tvalid == 1'b0 && (u_dut.in_granule == (BEATS > 1)),
              "abort: source paused after the first beat");
        abort_start  = 1'b1;
        cur_aborted  = 1'b1;
        prev_aborted = 1'b1;
        @(negedge clk);
        abort_start = 1'b0;
        hs_seq = 0;
        hs_release.delete();
        #2;
        check(!gstore_bus.valid, "abort: granule store emptied");
        writes_before = hs_writes;
      end
    join
    tready_low_max = 0;
    send(40, 7, 2, 0, 0, 1'b0, "abort, later granule of the aborted slot");
    send(40, 7, 3, 1, 0, 1'b0, "abort, second later granule");
    repeat (10) @(posedge clk);
    check(ev_aborted - aborted_before == 2 + int'(BEATS > 1), $sformatf(
          "abort: %0d granules counted as aborted, expected %0d",
          ev_aborted - aborted_before,
          2 + int'(BEATS > 1)
          ));
    check(hs_writes == writes_before, "abort: H store written after the abort");
    check(!gstore_bus.valid, "abort: no granule reaches the store after the abort");
    check(tready_low_max <= 64, $sformatf(
          "abort: tready low for %0d cycles in a row", tready_low_max));
    expect_no_close("abort closes the intake silently");
    expect_events("abort", 1 + int'(BEATS == 1), 0, 0, 0, 0);

    // The next slot runs normally from empty stores
    reader_stop = 1'b0;
    boundary(41, 7, tbl_basic);
    cur_aborted = 1'b0;
    send(40, 7, 0, 3, 0, 1'b0, "granule of the aborted previous slot");
    for (int g = 0; g < 5; g++) begin
      send(41, 7, 0, g, 0, 1'b1, $sformatf("after abort a0 g%0d", g));
    end
    send_later_allocs(41, 7, "after abort");
    wait_consumed();
    expect_events("after abort", 10, 0, 0, 0, 0);
    expect_close("slot after the abort, last listed granule", 41, 7, 10);
    check(ev_aborted - aborted_before == 3 + int'(BEATS > 1),
          "abort: granule of the aborted previous slot counted");
    prev_aborted = 1'b0;
    note("abort: stores emptied, aborted granules consumed and counted, next slot normal");
  endtask


  // ---------------------------------------------------------------------
  // Interference-rejection combining

  dn_slot_cfg_t tbl_irc;
  dn_slot_cfg_t tbl_big;
  dn_slot_cfg_t tbl_full;

  // Groups 0 to 2 of allocation 0 and 3 to 4 of allocation 2, then 20 granules
  task automatic make_irc_tables();
    int layers;
    layers = (NLAYER < 2) ? NLAYER : 2;
    tbl_irc = empty_table(3000);
    tbl_irc.alloc[0] = make_alloc(layers, 0, 0, 12, 32'hFFFF_FF7D);
    tbl_irc.alloc[0].irc = 1'b1;
    tbl_irc.alloc[0].cov_group = COV_4PRB;
    tbl_irc.alloc[1] = make_alloc(1, 1, 12, 6, 32'hFFFF_FFFF);
    tbl_irc.alloc[1].cov_group = COV_32PRB;
    tbl_irc.alloc[2] = make_alloc(layers, 1, 20, 10, 32'hFFFF_FFF6);
    tbl_irc.alloc[2].irc = 1'b1;
    tbl_irc.alloc[2].cov_group = COV_8PRB;
    tbl_irc.alloc[2].noise_var = 32'h0000_0003;
    tbl_irc.alloc[3] = make_alloc(1, 0, 40, 4, 32'hFFFF_FFFF);
    tbl_irc.alloc[3].irc = 1'b1;
    tbl_irc.alloc[3].enable = 1'b0;

    // 69 groups of 4 PRBs and 69 granules of 4 PRBs
    tbl_big = empty_table(11880);
    tbl_big.alloc[0] = make_alloc(1, 2, 0, 273, 32'hFFFF_FFFF);
    tbl_big.alloc[0].irc = 1'b1;
    tbl_big.alloc[0].cov_group = COV_4PRB;

    // Exactly a full store: 69 and 11 groups of 4 PRBs
    tbl_full = tbl_big;
    tbl_full.alloc[1] = make_alloc(1, 2, 0, 44, 32'hFFFF_FFFF);
    tbl_full.alloc[1].irc = 1'b1;
    tbl_full.alloc[1].cov_group = COV_4PRB;
  endtask

  // Every granule of the IRC table, from granule first of allocation 0
  task automatic send_irc_granules(int slot, int epoch, int first, string prefix);
    for (int g = first; g < 12; g++) begin
      send(slot, epoch, 0, g, 0, 1'b1, $sformatf("%s a0 g%0d", prefix, g));
    end
    for (int g = 0; g < 3; g++) begin
      send(slot, epoch, 1, g, 0, 1'b1, $sformatf("%s a1 g%0d tuser[25] set", prefix, g), 0, 0,
           1'b1);
    end
    for (int g = 0; g < 5; g++) begin
      send(slot, epoch, 2, g, 0, 1'b1, $sformatf("%s a2 g%0d", prefix, g));
    end
  endtask

  task automatic wait_cov_pushed();
    int guard;
    guard = 0;
    while (cov_expect_q.size() != 0 && guard < 20000) begin
      @(posedge clk);
      guard++;
    end
    check(cov_expect_q.size() == 0, $sformatf(
          "%0d expected covariance pushes never came", cov_expect_q.size()));
    cov_expect_q.delete();
  endtask

  task automatic irc_in_order();
    boundary(50, 8, tbl_irc);
    mark();
    gap_percent = 20;
    for (int g = 0; g < 3; g++) begin
      send_cov(50, 8, 0, g, 0, 1'b1, $sformatf("irc a0 c%0d", g));
    end
    for (int g = 0; g < 2; g++) begin
      send_cov(50, 8, 2, g, 0, 1'b1, $sformatf("irc a2 c%0d", g));
    end
    send_irc_granules(50, 8, 0, "irc");
    gap_percent = 0;
    wait_consumed();
    wait_cov_pushed();
    expect_events("irc in order", 20, 0, 0, 0, 0, 5, 0, 0);
    expect_close("irc slot, last listed granule", 50, 8, 20);
    note("irc: covariance entries pushed, granules placed after them");
  endtask

  task automatic irc_errors();
    boundary(51, 8, tbl_irc);
    mark();

    // Skip group 0, then repeat, go back, pass the end and name a disabled allocation
    expect_run(51, 8, 0, 1, "irc group 0 skipped");
    send_cov(51, 8, 0, 1, 0, 1'b1, "irc a0 c1 skipping c0");
    send_cov(51, 8, 0, 1, 0, 1'b0, "irc a0 c1 repeated");
    send_cov(51, 8, 0, 0, 0, 1'b0, "irc a0 c0 out of order");
    send_cov(51, 8, 0, 3, 0, 1'b0, "irc a0 c3 beyond the groups");
    send_cov(51, 8, 3, 0, 0, 1'b0, "irc a3 c0 disabled allocation");
    wait_cov_pushed();
    expect_events("irc placement", 0, 0, 0, 0, 0, 1, 4, 1);

    // Framing and epoch errors leave group 2 open
    send_cov(51, 8, 0, 2, 1, 1'b0, "irc a0 c2 early tlast");
    send_cov(51, 8, 0, 2, 2, 1'b0, "irc a0 c2 late tlast");
    send_cov(51, 7, 0, 2, 0, 1'b0, "irc a0 c2 wrong epoch");
    send_cov(51, 8, 0, 2, 0, 1'b1, "irc a0 c2");
    wait_cov_pushed();
    expect_events("irc framing and epoch", 0, 0, 0, 0, 0, 1, 3, 0);

    // A granule ahead of groups 3 and 4 marks them missing, a late copy is dropped
    expect_run(51, 8, 3, 2, "irc groups 3 and 4 skipped");
    send(51, 8, 0, 0, 0, 1'b1, "irc errors a0 g0");
    send_cov(51, 8, 2, 0, 0, 1'b0, "irc a2 c0 after its granule");
    send_irc_granules(51, 8, 1, "irc errors");
    wait_consumed();
    wait_cov_pushed();
    expect_events("irc late entry", 20, 0, 0, 0, 0, 0, 1, 2);
    expect_close("irc errors slot", 51, 8, 20);
    note("irc: skipped, repeated, late and badly framed covariance entries handled");
  endtask

  task automatic irc_close();
    boundary(52, 8, tbl_irc);
    mark();
    send_cov(52, 8, 0, 0, 0, 1'b1, "irc close a0 c0");
    wait_cov_pushed();
    deadline_bus.slot <= {8'd52, 8'd99};
    fork
      send_cov(52, 8, 0, 1, 0, 1'b0, "irc a0 c1 in flight at close", 40);
      begin
        repeat (20) @(posedge clk);
        deadline_bus.urgent <= 2'b10;
      end
    join
    deadline_bus.urgent <= '0;
    wait_cov_pushed();
    expect_events("irc close in mid-entry", 0, 0, 0, 0, 20, 1, 1, 4);
    expect_close("irc deadline close", 52, 8, 0);
    note("irc: entry in flight at the close dropped, open groups counted missing");
  endtask

  // Hold every store slot, then check that the next entry waits for a release
  task automatic irc_full_store();
    int moved;
    boundary(53, 8, tbl_big);
    mark();
    cov_hold = 1'b1;
    for (int g = 0; g < 69; g++) begin
      send_cov(53, 8, 0, g, 0, 1'b1, $sformatf("big s53 c%0d", g));
    end
    for (int g = 0; g < 69; g++) begin
      send(53, 8, 0, g, 0, 1'b1, $sformatf("big s53 g%0d", g));
    end
    wait_consumed();
    wait_cov_pushed();
    expect_events("big slot 53", 69, 0, 0, 0, 0, 69, 0, 0);
    expect_close("big slot 53", 53, 8, 69);

    boundary(54, 8, tbl_big);
    for (int g = 0; g < COV_DEPTH - 69; g++) begin
      send_cov(54, 8, 0, g, 0, 1'b1, $sformatf("big s54 c%0d", g));
    end
    wait_cov_pushed();
    fork
      send_cov(54, 8, 0, COV_DEPTH - 69, 0, 1'b1, "big s54 entry at a full store");
      begin
        moved = 0;
        repeat (300) begin
          @(negedge clk);
          #2;
          moved += int'(s_axis_est_tvalid && s_axis_est_tready);
        end
        // The header beat waits in the input register for its judgment
        check(moved == 1 && s_axis_est_tvalid, $sformatf(
              "full covariance store: source moved %0d beats, expected the header beat only", moved
              ));
        note("covariance store full, source stalled");
        cov_hold = 1'b0;
      end
    join
    for (int g = COV_DEPTH - 68; g < 69; g++) begin
      send_cov(54, 8, 0, g, 0, 1'b1, $sformatf("big s54 c%0d", g));
    end
    for (int g = 0; g < 69; g++) begin
      send(54, 8, 0, g, 0, 1'b1, $sformatf("big s54 g%0d", g));
    end
    wait_consumed();
    wait_cov_pushed();
    expect_events("big slot 54", 69, 0, 0, 0, 0, 69, 0, 0);
    expect_close("big slot 54", 54, 8, 69);
    note("irc: full covariance store held the next entry until a release");
  endtask

  // A missing run waits for a store slot, and a later entry waits behind it
  task automatic irc_queued_run();
    int pushes_before;
    int moved;
    wait (cov_release_q.size() == 0);
    boundary(57, 8, tbl_full);
    mark();
    cov_hold = 1'b1;
    for (int a = 0; a < 2; a++) begin
      for (int g = 0; g < ((a == 0) ? 69 : 11); g++) begin
        send_cov(57, 8, a, g, 0, 1'b1, $sformatf("full s57 a%0d c%0d", a, g));
      end
    end
    for (int a = 0; a < 2; a++) begin
      for (int g = 0; g < ((a == 0) ? 69 : 11); g++) begin
        send(57, 8, a, g, 0, 1'b1, $sformatf("full s57 a%0d g%0d", a, g));
      end
    end
    wait_consumed();
    wait_cov_pushed();
    expect_events("full slot 57", 80, 0, 0, 0, 0, 80, 0, 0);
    expect_close("full slot 57", 57, 8, 80);

    // A granule ahead of every group is accepted while its run waits
    boundary(58, 8, tbl_irc);
    pushes_before = cov_pushes;
    expect_run(58, 8, 0, 5, "s58 groups skipped at a full store");
    send(58, 8, 0, 0, 0, 1'b1, "s58 a0 g0 at a full store");
    wait_consumed();
    repeat (50) @(posedge clk);
    check(cov_pushes == pushes_before, "queued run pushed into a full store");
    send_irc_granules(58, 8, 1, "s58");
    wait_consumed();
    expect_events("slot 58 behind a full store", 20, 0, 0, 0, 0, 0, 0, 5);
    expect_close("slot 58", 58, 8, 20);

    // The next entry waits behind the queued run
    boundary(59, 8, tbl_irc);
    fork
      send_cov(59, 8, 0, 0, 0, 1'b1, "s59 a0 c0 behind a queued run");
      begin
        moved = 0;
        repeat (200) begin
          @(negedge clk);
          #2;
          moved += int'(s_axis_est_tvalid && s_axis_est_tready);
        end
        check(moved == 1 && cov_pushes == pushes_before, $sformatf(
              "entry behind a queued run: %0d beats moved, %0d pushes",
              moved,
              cov_pushes - pushes_before
              ));
        cov_hold = 1'b0;
      end
    join
    for (int g = 1; g < 3; g++) begin
      send_cov(59, 8, 0, g, 0, 1'b1, $sformatf("s59 a0 c%0d", g));
    end
    for (int g = 0; g < 2; g++) begin
      send_cov(59, 8, 2, g, 0, 1'b1, $sformatf("s59 a2 c%0d", g));
    end
    send_irc_granules(59, 8, 0, "s59");
    wait_consumed();
    wait_cov_pushed();
    expect_events("slot 59", 20, 0, 0, 0, 0, 5, 0, 0);
    expect_close("slot 59", 59, 8, 20);
    note("irc: missing run queued at a full store, later entry held behind it");
  endtask

  // IRC slots with no estimates close one after another behind a full covariance store. The
  // boundaries come one to four cycles apart and the slot number comes round. No group of
  // these slots can be used, so nothing is pushed for them and every close gives cov 0.
  localparam int TRAIN_SLOTS = 24;
  localparam int TRAIN_SLOT[TRAIN_SLOTS] = '{
      141, 142, 143, 145, 146, 246, 247, 248, 0, 1, 2, 4, 5, 6, 7, 9, 10, 11, 30, 31, 32, 33, 35, 36
  };
  localparam int TRAIN_GAP[TRAIN_SLOTS] = '{
      2, 2, 2, 2, 3, 2, 1, 1, 2, 4, 2, 1, 2, 3, 2, 2, 1, 2, 2, 2, 3, 1, 2, 2
  };

  task automatic irc_close_train();
    int pushes_before;
    int train_closes;
    bit in_train;
    wait (cov_release_q.size() == 0);
    prepare(140, tbl_full);
    boundary(140, 8, tbl_full);
    mark();
    cov_hold = 1'b1;
    for (int a = 0; a < 2; a++) begin
      for (int g = 0; g < ((a == 0) ? 69 : 11); g++) begin
        send_cov(140, 8, a, g, 0, 1'b1, $sformatf("train s140 a%0d c%0d", a, g));
      end
    end
    for (int a = 0; a < 2; a++) begin
      for (int g = 0; g < ((a == 0) ? 69 : 11); g++) begin
        send(140, 8, a, g, 0, 1'b1, $sformatf("train s140 a%0d g%0d", a, g));
      end
    end
    wait_consumed();
    wait_cov_pushed();
    expect_events("train, full slot 140", 80, 0, 0, 0, 0, 80, 0, 0);
    expect_close("train, full slot 140", 140, 8, 80);
    pushes_before = cov_pushes;

    // Run the boundaries with the store held full
    for (int n = 0; n < TRAIN_SLOTS; n++) begin
      prepare(TRAIN_SLOT[n], tbl_irc);
      move_to(TRAIN_SLOT[n], 8, tbl_irc);
      if (TRAIN_GAP[n] > 1) begin
        @(posedge clk);
        cfg_bus.boundary <= 1'b0;
        repeat (TRAIN_GAP[n] - 2) @(posedge clk);
      end
    end
    @(posedge clk);
    cfg_bus.boundary <= 1'b0;
    repeat (200) @(posedge clk);
    check(cov_pushes == pushes_before, $sformatf(
          "train: %0d pushes into a full store for slots with no estimates",
          cov_pushes - pushes_before));

    // Free the store, then close the last two slots with two empty slots
    cov_hold = 1'b0;
    prepare(37, empty_table(1000));
    prepare(38, empty_table(1000));
    boundary(37, 8, table_of[37]);
    repeat (10) @(posedge clk);
    boundary(38, 8, table_of[38]);
    repeat (10) @(posedge clk);
    wait (cov_release_q.size() == 0);
    repeat (50) @(posedge clk);
    check(cov_pushes == pushes_before, $sformatf(
          "train: %0d pushes for slots with no estimates after the store was freed",
          cov_pushes - pushes_before));

    // Every group and granule of the train is missing once, at a close or a drop
    expect_events("train of IRC slots", 0, 0, 0, 0, 20 * TRAIN_SLOTS, 0, 0, 5 * TRAIN_SLOTS);
    train_closes = 0;
    while (closes.size() != 0) begin
      close_t c;
      c = closes.pop_front();
      void'(close_cycle.pop_front());
      in_train = (int'(c.slot) == 37) || (int'(c.slot) == 38);
      for (int n = 0; n < TRAIN_SLOTS; n++) begin
        in_train |= (int'(c.slot) == TRAIN_SLOT[n]);
      end
      train_closes += int'((int'(c.slot) != 37) && (int'(c.slot) != 38));
      check(in_train && c.epoch == 4'd8 && c.count == 0 && c.cov == 0, $sformatf(
            "train: close of slot %0d epoch %0d count %0d cov %0d", c.slot, c.epoch, c.count,
            c.cov));
    end
    check(train_closes > 4, $sformatf("train: only %0d intakes of the train closed",
                                      train_closes));
    note($sformatf("irc: %0d intakes of IRC slots with no estimates closed behind a full store",
                   train_closes));
  endtask

  // Four granules that skip every group fill the run queue behind a full store, and the
  // granule that would queue a fifth run waits for its judgment
  task automatic irc_run_queue_full();
    int pushes_before;
    int moved;
    wait (cov_release_q.size() == 0);
    prepare(40, tbl_full);
    boundary(40, 8, tbl_full);
    mark();
    cov_hold = 1'b1;
    for (int a = 0; a < 2; a++) begin
      for (int g = 0; g < ((a == 0) ? 69 : 11); g++) begin
        send_cov(40, 8, a, g, 0, 1'b1, $sformatf("run queue s40 a%0d c%0d", a, g));
      end
    end
    for (int a = 0; a < 2; a++) begin
      for (int g = 0; g < ((a == 0) ? 69 : 11); g++) begin
        send(40, 8, a, g, 0, 1'b1, $sformatf("run queue s40 a%0d g%0d", a, g));
      end
    end
    wait_consumed();
    wait_cov_pushed();
    expect_events("run queue, full slot 40", 80, 0, 0, 0, 0, 80, 0, 0);
    expect_close("run queue, full slot 40", 40, 8, 80);
    pushes_before = cov_pushes;

    // Each granule closes the slot before and queues the run of its own slot's groups
    for (int slot = 41; slot < 45; slot++) begin
      prepare(slot, tbl_irc);
      boundary(slot, 8, tbl_irc);
      expect_run(slot, 8, 0, 5, $sformatf("run queue s%0d groups skipped", slot));
      send(slot, 8, 0, 0, 0, 1'b1, $sformatf("run queue s%0d a0 g0", slot));
      wait_consumed();
    end
    check(u_dut.u_cov.runq_count == 3'd4 && cov_pushes == pushes_before, $sformatf(
          "run queue: %0d runs queued and %0d pushed, expected 4 and 0",
          u_dut.u_cov.runq_count,
          cov_pushes - pushes_before
          ));

    // The fifth waits at its judgment until the store drains
    prepare(45, tbl_irc);
    boundary(45, 8, tbl_irc);
    expect_run(45, 8, 0, 5, "run queue s45 groups skipped");
    fork
      send(45, 8, 0, 0, 0, 1'b1, "run queue s45 a0 g0 behind a full queue");
      begin
        moved = 0;
        repeat (200) begin
          @(negedge clk);
          #2;
          moved += int'(s_axis_est_tvalid && s_axis_est_tready);
        end
        check(moved == 1 && u_dut.u_cov.runq_count == 3'd4, $sformatf(
              "run queue full: %0d beats moved with %0d runs queued, expected 1 and 4",
              moved,
              u_dut.u_cov.runq_count
              ));
        cov_hold = 1'b0;
      end
    join
    wait_consumed();
    prepare(46, empty_table(1000));
    prepare(47, empty_table(1000));
    boundary(46, 8, table_of[46]);
    repeat (10) @(posedge clk);
    boundary(47, 8, table_of[47]);
    repeat (10) @(posedge clk);
    wait_cov_pushed();
    expect_events("run queue, slots 41 to 47", 5, 0, 0, 0, 5 * 19, 0, 0, 5 * 5);
    for (int slot = 41; slot < 48; slot++) begin
      expect_close($sformatf("run queue, slot %0d", slot), slot, 8, (slot < 46) ? 1 : 0);
    end
    note("irc: four queued runs held the granule that leaves a fifth until the store drained");
  endtask

  // Covariance beats restart the BUDGET timer
  task automatic irc_budget();
    dn_slot_cfg_t tbl_slow;
    int delay;
    tbl_slow = tbl_irc;
    tbl_slow.budget = 16'd400;
    boundary(60, 8, tbl_slow);
    mark();
    for (int g = 0; g < 3; g++) begin
      send_cov(60, 8, 0, g, 0, 1'b1, $sformatf("s60 a0 c%0d", g));
      repeat (300) @(posedge clk);
    end
    expect_no_close("covariance beats within the budget");
    repeat (200) @(posedge clk);
    if (close_cycle.size() != 0) begin
      delay = close_cycle[0] - last_accept_cycle;
      check(delay >= 400 && delay <= 406, $sformatf(
            "budget close %0d cycles after the last covariance beat", delay));
    end
    wait_cov_pushed();
    expect_events("irc budget close", 0, 0, 0, 0, 20, 3, 0, 2);
    expect_close("irc budget close", 60, 8, 0);
    note("irc: covariance beats restarted the budget timer");
  endtask

  // An entry that leaves a missing run waits four cycles after the last beat before it
  int beat_cycles[$];
  bit record_beats = 1'b0;

  int accepted_cycles[$];
  int missing_cycles[$];

  always @(posedge clk) begin
    if (record_beats && s_axis_est_tvalid && s_axis_est_tready) begin
      beat_cycles.push_back(cycle);
    end
    if (record_beats && stat_bus.ev_cov_accepted) begin
      accepted_cycles.push_back(cycle);
    end
    if (record_beats && stat_bus.ev_cov_missing != '0) begin
      missing_cycles.push_back(cycle);
    end
  end

  task automatic irc_skip_wait();
    int first;
    boundary(61, 8, tbl_irc);
    mark();
    beat_cycles.delete();
    accepted_cycles.delete();
    missing_cycles.delete();
    record_beats = 1'b1;
    send_cov(61, 8, 0, 0, 0, 1'b1, "s61 a0 c0");
    send_cov(61, 8, 0, 1, 0, 1'b1, "s61 a0 c1 right behind");
    expect_run(61, 8, 2, 1, "s61 group 2 skipped");
    send_cov(61, 8, 2, 0, 0, 1'b1, "s61 a2 c0 skipping right behind");
    repeat (4) @(posedge clk);
    record_beats = 1'b0;
    check(beat_cycles.size() == 3 * CBEATS, $sformatf(
          "skip wait: %0d beats recorded", beat_cycles.size()));
    if (beat_cycles.size() == 3 * CBEATS) begin
      first = CBEATS;
      check(
          beat_cycles[first] == beat_cycles[first-1] + 1
            && beat_cycles[first+1] == beat_cycles[first] + 1,
          $sformatf(
          "entry in order: header and next beat %0d and %0d cycles after the last beat before",
          beat_cycles[first] - beat_cycles[first-1],
          beat_cycles[first+1] - beat_cycles[first-1]
          ));
      first = 2 * CBEATS;
      check(
          beat_cycles[first] == beat_cycles[first-1] + 1
            && beat_cycles[first+1] == beat_cycles[first] + 4,
          $sformatf(
          "entry leaving a run: next beat %0d cycles after its header, expected 4",
          beat_cycles[first+1] - beat_cycles[first]
          ));

      // Counter 21 two cycles after the last beat is accepted, counter 23 after the judgment
      check(accepted_cycles.size() == 3 && missing_cycles.size() == 1, $sformatf(
            "skip wait: %0d accepted and %0d missing events",
            accepted_cycles.size(),
            missing_cycles.size()
            ));
      for (int n = 0; n < 3 && n < accepted_cycles.size(); n++) begin
        check(accepted_cycles[n] == beat_cycles[(n+1)*CBEATS-1] + 2, $sformatf(
              "counter 21 event of entry %0d %0d cycles after its last beat, expected 2",
              n,
              accepted_cycles[n] - beat_cycles[(n+1)*CBEATS-1]
              ));
      end
      if (missing_cycles.size() != 0) begin
        check(missing_cycles[0] == beat_cycles[first+1] + 1, $sformatf(
              "counter 23 event %0d cycles after the judgment, expected 1",
              missing_cycles[0] - beat_cycles[first+1]
              ));
      end
    end
    send_cov(61, 8, 2, 1, 0, 1'b1, "s61 a2 c1");
    send_irc_granules(61, 8, 0, "s61");
    wait_consumed();
    wait_cov_pushed();
    expect_events("skip wait", 20, 0, 0, 0, 0, 4, 0, 1);
    expect_close("slot 61", 61, 8, 20);
    note("irc: entry leaving a missing run judged four cycles after the last beat before it");
  endtask

  // Random IRC tables and lists, with skipped, repeated, badly framed and wrong-epoch entries.
  // The bench follows the list pointer of the interface rules to expect each outcome.
  task automatic irc_random(int slot, int epoch);
    dn_slot_cfg_t tbl;
    dn_slot_drv_t drv;
    int prb;
    int ptr;
    int cov_total;
    int total;
    int accepted;
    int cov_accepted;
    int expected_cov_dropped;
    int expected_gran_dropped;
    int expected_epoch;
    int expected_old;
    int expected_cov_missing;
    int expected_gran_missing;
    int last_accepted;

    tbl = empty_table(1500);
    prb = 0;
    for (int a = 0; a < 4; a++) begin
      int count;
      count = rand_range(1, 12);
      tbl.alloc[a] = make_alloc(
          rand_range(
              1, (NLAYER < 2) ? NLAYER : 2
          ),
          rand_range(
              0, 2
          ),
          prb,
          count,
          (rand_range(
              0, 2) == 0) ? rand32() | 32'h3 : '1
      );
      tbl.alloc[a].irc = (rand_range(0, 2) != 0);
      tbl.alloc[a].cov_group = dn_covg_e'(rand_range(0, 3));
      prb += count;
    end
    boundary(slot, epoch, tbl);
    drv = drv_of[slot];
    cov_total = int'(drv.cov_total);
    total = cov_total + int'(drv.gran_total);
    mark();
    ptr = 0;
    accepted = 0;
    cov_accepted = 0;
    expected_cov_dropped = 0;
    expected_gran_dropped = 0;
    expected_epoch = 0;
    expected_old = 0;
    expected_cov_missing = 0;
    expected_gran_missing = 0;
    last_accepted = -1;
    gap_percent = 10;

    for (int pos = 0; pos < total; pos++) begin
      int alloc;
      int index;
      bit is_cov;
      int choice;
      int framing;
      // Find the allocation and index of the list position
      is_cov = (pos < cov_total);
      alloc  = 0;
      index  = 0;
      for (int a = 0; a < NALLOC; a++) begin
        if (tbl.alloc[a].enable) begin
          if (is_cov && tbl.alloc[a].irc && pos >= int'(drv.alloc[a].cov_base)
              && pos < int'(drv.alloc[a].cov_base) + int'(drv.alloc[a].cov_count)) begin
            alloc = a;
            index = pos - int'(drv.alloc[a].cov_base);
          end
          if (!is_cov && pos - cov_total >= int'(drv.alloc[a].gran_base)
              && pos - cov_total < int'(drv.alloc[a].gran_base) + int'(drv.alloc[a].gran_count)) begin
            alloc = a;
            index = pos - cov_total - int'(drv.alloc[a].gran_base);
          end
        end
      end

      choice = rand_range(0, 99);
      if (choice < 15) begin
        continue;
      end

      // A wrong epoch leaves the position open, a bad frame takes it and is dropped
      if (choice < 22) begin
        if (is_cov) begin
          send_cov(slot, epoch ^ 1, alloc, index, 0, 1'b0, $sformatf(
                   "random s%0d p%0d epoch", slot, pos));
          expected_cov_dropped++;
        end else begin
          send(slot, epoch ^ 1, alloc, index, 0, 1'b0, $sformatf("random s%0d p%0d epoch", slot, pos
               ));
          expected_epoch++;
        end
      end

      framing = 0;
      if (choice >= 22 && choice < 30 && (is_cov || BEATS > 1 || choice >= 26)) begin
        framing = (is_cov || BEATS > 1) ? rand_range(1, 2) : 2;
      end

      // Judge the first beat as the interface does
      if (pos > ptr) begin
        int run_end;
        run_end = (pos < cov_total) ? pos : cov_total;
        if (ptr < cov_total) begin
          expect_run(slot, epoch, ptr, run_end - ptr, $sformatf(
                     "random s%0d run from %0d", slot, ptr));
          expected_cov_missing += run_end - ptr;
        end
        if (pos > ((ptr > cov_total) ? ptr : cov_total)) begin
          expected_gran_missing += pos - ((ptr > cov_total) ? ptr : cov_total);
        end
      end
      ptr = pos;
      if (is_cov) begin
        send_cov(slot, epoch, alloc, index, framing, framing == 0, $sformatf(
                 "random s%0d p%0d a%0d c%0d", slot, pos, alloc, index));
      end else begin
        send(slot, epoch, alloc, index, framing, framing == 0, $sformatf(
             "random s%0d p%0d a%0d g%0d", slot, pos, alloc, index), 0, 0, rand_range(0, 3
             ) == 0 && !tbl.alloc[alloc].irc);
      end
      if (framing != 0) begin
        if (is_cov) begin
          expected_cov_dropped++;
        end else begin
          expected_gran_dropped++;
        end
        continue;
      end
      ptr = pos + 1;
      last_accepted = pos;
      if (is_cov) begin
        cov_accepted++;
      end else begin
        accepted++;
      end

      // Now and then repeat an accepted entry, which is dropped
      if (rand_range(0, 9) == 0) begin
        if (is_cov) begin
          send_cov(slot, epoch, alloc, index, 0, 1'b0, $sformatf(
                   "random s%0d p%0d repeated", slot, pos));
          expected_cov_dropped++;
        end else begin
          send(slot, epoch, alloc, index, 0, 1'b0, $sformatf("random s%0d p%0d repeated", slot, pos
               ));
          // The last listed granule closes the intake, so its copy meets a closed slot
          if (pos == total - 1) begin
            expected_old++;
          end else begin
            expected_gran_dropped++;
          end
        end
      end
    end
    gap_percent = 0;

    // Positions left open are marked missing at the close
    if (ptr < total) begin
      if (ptr < cov_total) begin
        expected_cov_missing += cov_total - ptr;
      end
      expected_gran_missing += total - ((ptr > cov_total) ? ptr : cov_total);
      for (int n = 0; n < 3000 && closes.size() == 0; n++) begin
        @(posedge clk);
      end
    end
    wait_consumed();
    wait_cov_pushed();
    expect_events($sformatf("random slot %0d", slot), accepted, expected_old, expected_gran_dropped,
                  expected_epoch, expected_gran_missing, cov_accepted, expected_cov_dropped,
                  expected_cov_missing);
    expect_close($sformatf("random slot %0d", slot), slot, epoch, accepted);
    note($sformatf(
         "irc random slot %0d: %0d groups, %0d granules, %0d and %0d accepted",
         slot,
         cov_total,
         total - cov_total,
         cov_accepted,
         accepted
         ));
  endtask

  task automatic irc_abort();
    int aborted_before;
    int pushes_at_abort;
    boundary(55, 8, tbl_irc);
    mark();
    send_cov(55, 8, 0, 0, 0, 1'b1, "irc abort a0 c0");
    wait_cov_pushed();
    aborted_before = ev_aborted;
    fork
      send_cov(55, 8, 0, 1, 0, 1'b0, "irc abort a0 c1 cut", 30);
      begin
        repeat (8) @(negedge clk);
        check(s_axis_est_tvalid == 1'b0 && u_dut.in_granule, "irc abort: paused after the header");
        abort_start  = 1'b1;
        cur_aborted  = 1'b1;
        prev_aborted = 1'b1;
        @(negedge clk);
        abort_start   = 1'b0;
        cov_next_slot = 0;
        cov_release_q.delete();
        forget_pushes(55, 8);
        pushes_at_abort = cov_pushes;
        hs_seq = 0;
        hs_release.delete();
      end
    join
    send_cov(55, 8, 0, 2, 0, 1'b0, "irc abort, later entry of the aborted slot");
    repeat (10) @(posedge clk);
    check(ev_aborted - aborted_before == 2, $sformatf(
          "irc abort: %0d entries counted as aborted, expected 2", ev_aborted - aborted_before));
    check(cov_pushes == pushes_at_abort, "irc abort: covariance push after the abort");
    expect_no_close("irc abort closes the intake silently");
    expect_events("irc abort", 0, 0, 0, 0, 0, 1, 0, 0);

    // The next slot starts again from store slot 0
    boundary(56, 8, tbl_irc);
    cur_aborted = 1'b0;
    for (int g = 0; g < 3; g++) begin
      send_cov(56, 8, 0, g, 0, 1'b1, $sformatf("after irc abort a0 c%0d", g));
    end
    for (int g = 0; g < 2; g++) begin
      send_cov(56, 8, 2, g, 0, 1'b1, $sformatf("after irc abort a2 c%0d", g));
    end
    send_irc_granules(56, 8, 0, "after irc abort");
    wait_consumed();
    wait_cov_pushed();
    expect_events("after irc abort", 20, 0, 0, 0, 0, 5, 0, 0);
    expect_close("slot after the irc abort", 56, 8, 20);
    prev_aborted = 1'b0;
    note("irc: abort in mid-entry emptied the covariance store");
  endtask

  // Groups of 16 and 32 PRBs hold 8 granules of 2 PRBs and 8 of 4 PRBs, and every granule
  // of a group carries the group's list position
  task automatic irc_long_groups();
    dn_slot_cfg_t tbl;
    int layers;
    layers = (NLAYER < 2) ? NLAYER : 2;
    tbl = empty_table(3000);
    tbl.alloc[0] = make_alloc(layers, 1, 0, 25, 32'hFFFF_FFFF);
    tbl.alloc[0].irc = 1'b1;
    tbl.alloc[0].cov_group = COV_16PRB;
    tbl.alloc[1] = make_alloc(1, 2, 25, 40, 32'hFFFF_FFFF);
    tbl.alloc[1].irc = 1'b1;
    tbl.alloc[1].cov_group = COV_32PRB;
    boundary(100, 8, tbl);
    mark();

    // Send both groups of each allocation, then every granule
    for (int a = 0; a < 2; a++) begin
      for (int g = 0; g < 2; g++) begin
        send_cov(100, 8, a, g, 0, 1'b1, $sformatf("long groups a%0d c%0d", a, g));
      end
    end
    for (int g = 0; g < 13; g++) begin
      send(100, 8, 0, g, 0, 1'b1, $sformatf("long groups a0 g%0d", g));
    end
    for (int g = 0; g < 10; g++) begin
      send(100, 8, 1, g, 0, 1'b1, $sformatf("long groups a1 g%0d", g));
    end
    wait_consumed();
    wait_cov_pushed();
    expect_events("long groups", 23, 0, 0, 0, 0, 4, 0, 0);
    expect_close("long groups, last listed granule", 100, 8, 23);
    note("irc: 16- and 32-PRB groups placed their granules at the group position");
  endtask

  // ---------------------------------------------------------------------
  // Held beats and slot distance

  dn_slot_cfg_t tbl_one;
  dn_slot_cfg_t tbl_three;

  // One granule and three granules of 2 PRBs, 2 layers, on an 8-PRB carrier
  task automatic make_distance_tables();
    int layers;
    layers = (NLAYER < 2) ? NLAYER : 2;
    tbl_one = empty_table(3000);
    tbl_one.nrb = PRB_W'(8);
    tbl_one.alloc[0] = make_alloc(layers, 1, 0, 2, 32'hFFFF_FFFF);
    tbl_three = tbl_one;
    tbl_three.alloc[0] = make_alloc(layers, 1, 0, 6, 32'hFFFF_FFFF);
  endtask

  // Close every intake left by earlier scenarios with two empty slots, then clear the records
  task automatic settle(int first, int second);
    gap_percent = 0;
    prepare(first, empty_table(1000));
    prepare(second, empty_table(1000));
    boundary(first, 9, table_of[first]);
    repeat (10) @(posedge clk);
    boundary(second, 9, table_of[second]);
    repeat (10) @(posedge clk);
    wait_consumed();
    closes.delete();
    close_cycle.delete();
    mark();
  endtask

  // Check that the next close names the slot and comes within a few cycles of a boundary
  task automatic expect_close_after(string what, int slot, int count, int boundary_cycle);
    int at;
    at = (close_cycle.size() != 0) ? close_cycle[0] : -1;
    expect_close(what, slot, 9, count);
    if (at >= 0) begin
      check(at - boundary_cycle <= 4, $sformatf(
            "%s: close %0d cycles after the boundary", what, at - boundary_cycle));
    end
  endtask

  // A first beat of a later slot right behind a held last beat waits without a replay
  task automatic held_beat_later_slot();
    bit stalled;
    int waited;
    settle(8, 9);
    prepare(10, tbl_one);
    prepare(11, tbl_one);
    boundary(10, 9, tbl_one);
    repeat (5) @(posedge clk);
    mark();
    stalled = 1'b1;
    waited  = 0;
    fork
      begin
        send(10, 9, 0, 0, 0, 1'b1, "held beat s10 g0");
        send(11, 9, 0, 0, 0, 1'b1, "held beat s11 g0");
      end
      begin
        // Wait for the offer of slot 11, then hold its boundary back 400 cycles
        do begin
          @(negedge clk);
          #2;
        end while (!(s_axis_est_tvalid && s_axis_est_tuser[SLOT_W-1:0] == 8'd11));
        repeat (400) begin
          stalled &= !s_axis_est_tready;
          waited++;
          @(negedge clk);
          #2;
        end
        check(stalled, "held beat: tready high for slot 11 before its boundary");
        expect_events("held beat, slot 11 waiting", 1, 0, 0, 0, 0);
        expect_close("held beat, slot 10 complete", 10, 9, 1);
        boundary(11, 9, tbl_one);
      end
    join
    wait_consumed();
    expect_events("held beat, slot 11 taken", 1, 0, 0, 0, 0);
    expect_close("held beat, slot 11 complete", 11, 9, 1);
    note($sformatf("held beat: slot 11 waited %0d cycles, then its granule was taken once",
                   waited));
  endtask

  // The tuser of a cycle with tvalid low names a later slot, behind a held last beat
  task automatic idle_tuser_later_slot();
    bit sent;
    dn_est_user_t user;
    settle(34, 35);
    prepare(36, tbl_one);
    prepare(37, tbl_one);
    boundary(36, 9, tbl_one);
    repeat (5) @(posedge clk);
    mark();
    send(36, 9, 0, 0, 0, 1'b1, "idle tuser s36 g0");

    // Drive one idle cycle whose tuser names slot 37, then a neutral tuser
    user = '0;
    user.slot = 8'd37;
    user.epoch = 4'd9;
    s_axis_est_tvalid = 1'b0;
    s_axis_est_tuser = EST_TUSER_W'(user);
    @(negedge clk);
    s_axis_est_tuser = '0;
    repeat (20) @(negedge clk);
    expect_events("idle tuser, before slot 37", 1, 0, 0, 0, 0);
    expect_close("idle tuser, slot 36 complete", 36, 9, 1);

    // A stuck tready would hold the source for good, so give up after a bounded wait
    boundary(37, 9, tbl_one);
    sent = 1'b0;
    fork
      begin
        send(37, 9, 0, 0, 0, 1'b1, "idle tuser s37 g0");
        sent = 1'b1;
      end
      repeat (2000) @(posedge clk);
    join_any
    disable fork;
    s_axis_est_tvalid = 1'b0;
    check(sent, "idle tuser: granule of slot 37 never taken after its boundary");
    wait_consumed();
    expect_events("idle tuser, slot 37 taken", 1, 0, 0, 0, 0);
    expect_close("idle tuser, slot 37 complete", 37, 9, 1);
    note("idle tuser: a later slot named in an idle cycle changed nothing");
  endtask

  // Input A: a boundary two numbers on closes the open intake
  task automatic skip_closes_open();
    int at;
    settle(18, 19);
    prepare(20, tbl_three);
    prepare(22, tbl_three);
    boundary(20, 9, tbl_three);
    send(20, 9, 0, 0, 0, 1'b1, "skip A s20 g0");
    wait_consumed();
    expect_events("skip A, granule 0", 1, 0, 0, 0, 0);
    at = cycle;
    boundary(22, 9, tbl_three);
    repeat (6) @(posedge clk);
    expect_events("skip A, boundary of slot 22", 0, 0, 0, 0, 2);
    expect_close_after("skip A, slot 20 at the boundary of 22", 20, 1, at);
    send(20, 9, 0, 1, 0, 1'b0, "skip A s20 g1 after its close");
    send(20, 9, 0, 2, 0, 1'b0, "skip A s20 g2 after its close");
    wait_consumed();
    expect_events("skip A, later granules of slot 20", 0, 2, 0, 0, 0);
    note("skip A: intake of slot 20 closed at the boundary of slot 22");
  endtask

  // Input B: a waiting slot two numbers behind the boundary is closed, never opened
  task automatic skip_closes_waiting();
    int at;
    settle(28, 29);
    prepare(30, tbl_three);
    prepare(31, tbl_three);
    prepare(33, tbl_three);
    boundary(30, 9, tbl_three);
    send(30, 9, 0, 0, 0, 1'b1, "skip B s30 g0");
    wait_consumed();
    boundary(31, 9, tbl_three);
    repeat (20) @(posedge clk);
    expect_events("skip B, slot 31 waiting", 1, 0, 0, 0, 0);
    expect_no_close("skip B, slot 30 open across the boundary of 31");
    at = cycle;
    boundary(33, 9, tbl_three);
    repeat (6) @(posedge clk);
    expect_events("skip B, boundary of slot 33", 0, 0, 0, 0, 5);
    expect_close_after("skip B, slot 30 at the boundary of 33", 30, 1, at);
    for (int g = 0; g < 3; g++) begin
      send(31, 9, 0, g, 0, 1'b0, $sformatf("skip B s31 g%0d after its close", g));
    end
    wait_consumed();
    expect_events("skip B, granules of slot 31", 0, 3, 0, 0, 0);
    foreach (closes[i]) begin
      check(!(closes[i].slot == 8'd31 && closes[i].count != 0), $sformatf(
            "skip B: slot 31 closed with %0d granules", closes[i].count));
    end
    note("skip B: slots 30 and 31 closed at the boundary of slot 33");
  endtask

  // Input D: boundaries of slots 48 and 49 in consecutive cycles, with the intake of slot 46
  // open and slot 47 waiting behind it
  task automatic pair_drops_waiting();
    int gran_first;
    int gran_second;
    int cov_first;
    int cov_second;
    int at;
    dn_slot_cfg_t tbl_three_irc;
    tbl_three_irc = tbl_three;
    tbl_three_irc.alloc[0].irc = 1'b1;
    tbl_three_irc.alloc[0].cov_group = COV_4PRB;
    settle(44, 45);
    prepare(46, tbl_three);
    prepare(47, tbl_three_irc);
    prepare(48, tbl_three);
    prepare(49, tbl_three);
    boundary(46, 9, tbl_three);
    send(46, 9, 0, 0, 0, 1'b1, "pair D s46 g0");
    wait_consumed();
    boundary(47, 9, tbl_three_irc);
    repeat (20) @(posedge clk);
    expect_events("pair D, slot 47 waiting", 1, 0, 0, 0, 0);
    expect_no_close("pair D, slot 46 open across the boundary of 47");

    // Read each missing event in the cycle after its boundary
    at = cycle;
    move_to(48, 9, tbl_three);
    move_to(49, 9, tbl_three);
    #1;
    gran_first = int'(stat_bus.ev_gran_missing);
    cov_first = int'(stat_bus.ev_cov_missing);
    @(posedge clk);
    cfg_bus.boundary <= 1'b0;
    #1;
    gran_second = int'(stat_bus.ev_gran_missing);
    cov_second = int'(stat_bus.ev_cov_missing);
    check(gran_first == 2 && cov_first == 0, $sformatf(
          "pair D: %0d granules and %0d groups missing after the boundary of 48, expected 2 and 0",
          gran_first, cov_first));
    check(gran_second == 3 && cov_second == 2, $sformatf(
          "pair D: %0d granules and %0d groups missing after the boundary of 49, expected 3 and 2",
          gran_second, cov_second));
    repeat (6) @(posedge clk);
    expect_events("pair D, boundaries of slots 48 and 49", 0, 0, 0, 0, 5, 0, 0, 2);
    expect_close_after("pair D, slot 46 at the boundary of 48", 46, 1, at);
    expect_no_close("pair D, slot 47 never opened");

    // Check that later granules of slot 47 are dropped as old and slot 48 takes its own
    for (int g = 0; g < 3; g++) begin
      send(47, 9, 0, g, 0, 1'b0, $sformatf("pair D s47 g%0d after its drop", g));
    end
    send(48, 9, 0, 0, 0, 1'b1, "pair D s48 g0");
    wait_consumed();
    expect_events("pair D, granules of slots 47 and 48", 1, 3, 0, 0, 0);
    expect_no_close("pair D, slot 48 open");
    note("pair D: slot 47 dropped at the boundary of 49 with its entries counted missing");
  endtask

  // Input C: boundaries 131, 2 and 5 after slot 4, with no estimates
  task automatic skip_wraps();
    int at;
    settle(200, 3);
    prepare(4, tbl_three);
    prepare(131, tbl_three);
    prepare(2, tbl_three);
    prepare(5, tbl_three);
    boundary(4, 9, tbl_three);
    for (int g = 0; g < 3; g++) begin
      send(4, 9, 0, g, 0, 1'b1, $sformatf("skip C s4 g%0d", g));
    end
    wait_consumed();
    expect_events("skip C, slot 4", 3, 0, 0, 0, 0);
    expect_close("skip C, slot 4 complete", 4, 9, 3);

    // Slot 131 opens with nothing to take, and each later boundary closes the slot before
    boundary(131, 9, tbl_three);
    repeat (2000) @(posedge clk);
    expect_no_close("skip C, slot 131 open");
    at = cycle;
    boundary(2, 9, tbl_three);
    repeat (6) @(posedge clk);
    expect_events("skip C, boundary of slot 2", 0, 0, 0, 0, 3);
    expect_close_after("skip C, slot 131 at the boundary of 2", 131, 0, at);
    repeat (2000) @(posedge clk);
    at = cycle;
    boundary(5, 9, tbl_three);
    repeat (6) @(posedge clk);
    expect_events("skip C, boundary of slot 5", 0, 0, 0, 0, 3);
    expect_close_after("skip C, slot 2 at the boundary of 5", 2, 0, at);

    // The first RE of slot 5 reaches its lead point and closes the open intake of slot 5
    repeat (100) @(posedge clk);
    expect_no_close("skip C, slot 5 open");
    deadline_bus.slot[0] <= 8'd5;
    deadline_bus.urgent[0] <= 1'b1;
    at = cycle;
    repeat (6) @(posedge clk);
    deadline_bus.urgent <= '0;
    expect_events("skip C, lead close of slot 5", 0, 0, 0, 0, 3);
    expect_close_after("skip C, slot 5 at its lead close", 5, 0, at);
    note("skip C: slots 131, 2 and 5 opened and closed in turn across the wrap");
  endtask

  initial begin
    done   = 1'b0;
    passed = 0;
    failed = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    basic_slot();
    rate_check();
    if (FULL_PLAN) begin
      placement();
      errors();
      slot_gate();
      expiry();
      reset_traffic();
      abort_intake();
    end else begin
      errors();
      abort_intake();
    end
    make_irc_tables();
    irc_in_order();
    irc_errors();
    irc_close();

    // Both hold the store slots in the bench's own model
    if (!SHELL) begin
      irc_full_store();
      irc_queued_run();
      irc_close_train();
      irc_run_queue_full();
    end
    irc_budget();
    irc_skip_wait();
    for (int n = 0; n < 24; n++) begin
      irc_random(70 + n, 9);
    end
    irc_abort();
    irc_long_groups();

    // The idle-cycle case runs last, because a stuck tready would stall the rest
    make_distance_tables();
    skip_wraps();
    held_beat_later_slot();
    skip_closes_open();
    skip_closes_waiting();
    pair_drops_waiting();
    idle_tuser_later_slot();
    if (SHELL) begin
      int guard;
      guard = 0;
      while (shell_listed != 0 && guard < 100000) begin
        @(posedge clk);
        guard++;
      end
      check(shell_listed == 0, $sformatf("shell: %0d pushed groups never committed", shell_listed));
      note($sformatf("shell: %0d groups committed to the inverse ring", ring_commits));
    end
    wait (cov_checks.size() == 0);
    note($sformatf("%0d closes checked against their covariance pushes", cov_checked));
    note($sformatf("finished, %0d granules read from the store", consumed));
    done = 1'b1;
  end

  /* verilator lint_on MULTIDRIVEN */
  /* verilator lint_on BLKSEQ */
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
