// Data path rate and latency at full size

`include "../dn_model_dpi.svh"

// Bookkeeping integers index small arrays, so their upper bits go unread
/* verilator lint_off UNUSEDSIGNAL */

module tb_dn_rx_rate;
  import dn_pkg::*;

  localparam int NANT = 32;
  localparam int NLAYER = 8;
  localparam int NRB_MAX = 273;
  localparam int E = 16;
  localparam int BEATS = smp_beats(NANT);
  localparam int NRE = NRB_MAX * SC_PER_PRB;
  localparam int SYMBOL_CYCLES = 11880;
  localparam int NGRAN = (NRB_MAX + 1) / 2;
  localparam int SYMBOLS = 17;
  localparam int BOUNDARY_AT = 14;
  localparam longint WATCHDOG = SYMBOLS * SYMBOL_CYCLES + 20000;
  // RE latency stated by the interface document for the full-size build
  localparam longint RE_LATENCY = 24;

  `include "../dn_bench_clock.svh"

  dn_cfg_if cfg_bus ();
  dn_stat_if stat_bus ();
  dn_deadline_if deadline_bus ();
  dn_abort_if abort_bus ();

  assign abort_bus.start = 1'b0;
  assign abort_bus.gen = 1'b0;
  assign abort_bus.cur_aborted = 1'b0;
  assign abort_bus.prev_aborted = 1'b0;
  dn_eqo_if eqo_bus ();
  dn_re_if #(.NANT(NANT)) re_bus ();
  dn_bank_if #(
      .NANT(NANT),
      .NLAYER(NLAYER),
      .EQ_ANT_PER_CYCLE(E)
  ) bank_bus ();

  logic s_tvalid;
  logic s_tready;
  logic [AXIS_IN_W-1:0] s_tdata;
  logic s_tlast;
  logic [SMP_TUSER_W-1:0] s_tuser;
  logic m_tvalid;
  logic m_tready;
  logic [AXIS_OUT_W-1:0] m_tdata;
  logic m_tlast;
  logic [OUT_TUSER_W-1:0] m_tuser;
  logic irq;

  dn_rx #(
      .NANT(NANT),
      .NRB_MAX(NRB_MAX)
  ) u_rx (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_smp_tvalid(s_tvalid),
      .s_axis_smp_tready(s_tready),
      .s_axis_smp_tdata(s_tdata),
      .s_axis_smp_tlast(s_tlast),
      .s_axis_smp_tuser(s_tuser),
      .cfg_bus(cfg_bus.user),
      .bank_status(bank_bus.status),
      .re_bus(re_bus.rx),
      .deadline_bus(deadline_bus.rx),
      .stat_bus(stat_bus.rx),
      .abort_bus(abort_bus.rx)
  );

  dn_eq #(
      .NANT(NANT),
      .NLAYER(NLAYER),
      .EQ_ANT_PER_CYCLE(E)
  ) u_eq (
      .clk(clk),
      .rst_n(rst_n),
      .re_bus(re_bus.eq),
      .bank_bus(bank_bus.eq),
      .eqo_bus(eqo_bus.eq),
      .abort_bus(abort_bus.eq)
  );

  dn_out u_out (
      .clk(clk),
      .rst_n(rst_n),
      .eqo_bus(eqo_bus.out),
      .m_axis_eq_tvalid(m_tvalid),
      .m_axis_eq_tready(m_tready),
      .m_axis_eq_tdata(m_tdata),
      .m_axis_eq_tlast(m_tlast),
      .m_axis_eq_tuser(m_tuser),
      .stat_bus(stat_bus.out),
      .abort_bus(abort_bus.out),
      .irq(irq)
  );

  // Tie off the interface members this bench does not drive
  assign stat_bus.ev_gran_accepted = 1'b0;
  assign stat_bus.ev_gran_old = 1'b0;
  assign stat_bus.ev_gran_order = 1'b0;
  assign stat_bus.ev_gran_epoch = 1'b0;
  assign stat_bus.ev_gran_aborted = 1'b0;
  assign stat_bus.ev_gran_missing = '0;
  assign stat_bus.ev_gran_singular = 1'b0;
  assign stat_bus.ev_bank_expired = 1'b0;
  assign stat_bus.ev_shadow_locked = 1'b0;
  assign stat_bus.ev_commit_applied = 1'b0;
  assign stat_bus.ev_commit_rejected = 1'b0;
  assign stat_bus.ctr_clear = 1'b0;
  assign stat_bus.irq_enable = '0;
  assign stat_bus.irq_clear = '0;
  wire unused_tie = ^{cfg_bus.boundary, deadline_bus.slot,
                      deadline_bus.urgent, stat_bus.irq_status, irq};

  // ---------------------------------------------------------------------------
  // Tables: one 8-layer allocation over the carrier at 2-PRB granules

  dn_slot_cfg_t table_full;
  dn_slot_drv_t drv_full;

  assign cfg_bus.active = table_full;
  assign cfg_bus.previous = table_full;
  assign cfg_bus.active_drv = drv_full;
  assign cfg_bus.previous_drv = drv_full;

  // ---------------------------------------------------------------------------
  // Weight bank model, one bank per slot

  `include "../dn_bank_model.svh"

  int releases;

  // Apply the handshake
  initial begin
    releases = 0;
    forever begin
      @(posedge clk);
      if (rst_n && bank_bus.acq_gnt) b_state[bank_bus.acq_bank] <= BANK_READ;
      if (rst_n && bank_bus.rel) begin
        b_state[bank_bus.rel_bank] <= BANK_FREE;
        releases++;
      end
    end
  end

  task automatic fill_bank(input int b);
    for (int g = 0; g < NGRAN; g++) begin
      for (int l = 0; l < NLAYER; l++) begin
        for (int k = 0; k < NANT; k++) begin
          w_re[b][g][l][k] = $urandom_range(262142) - 131071;
          w_im[b][g][l][k] = $urandom_range(262142) - 131071;
        end
        g_wexp[b][g][l] = -30 - $urandom_range(8);
        g_sinr[b][g][l] = $urandom_range(65535);
      end
      g_flags[b][g]   = '0;
      g_present[b][g] = 1'b1;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sample source: every symbol starts SYMBOL_CYCLES after the one before

  typedef struct {
    logic [AXIS_OUT_W-1:0] data;
    dn_out_user_t user;
    logic last;
  } beat_t;

  beat_t expect_q[$];
  longint in_cycle_q[$];
  int beats_sent;
  int stall_cycles;
  int max_held;
  longint lat_min;
  longint lat_max;
  int res_out;

  task automatic send_symbol(input int b, input logic [SLOT_W-1:0] slot,
                             input logic [SYM_W-1:0] sym, input logic [EPOCH_W-1:0] epoch);
    dn_smp_user_t user;
    user.slot  = slot;
    user.sym   = sym;
    user.epoch = epoch;
    for (int i = 0; i < NRE; i++) begin
      int y[64];
      int w[512];
      int wexp[8];
      int out[16];
      int g;
      beat_t want;
      for (int k = 0; k < 64; k++) y[k] = $urandom_range(65535) - 32768;
      g = (i / SC_PER_PRB) / 2;
      for (int l = 0; l < NLAYER; l++) begin
        for (int k = 0; k < 32; k++) begin
          w[2*(l*32+k)]   = w_re[b][g][l][k];
          w[2*(l*32+k)+1] = w_im[b][g][l][k];
        end
        wexp[l] = g_wexp[b][g][l];
      end
      dn_c_equalize(NANT, NLAYER, w, wexp, int'(table_full.out_shift), y, out);
      want.data = '0;
      want.user = '0;
      for (int l = 0; l < NLAYER; l++) begin
        want.data[32*l+:32] = {16'(out[2*l+1]), 16'(out[2*l])};
        want.user.sinr[l]   = SINR_W'(g_sinr[b][g][l]);
      end
      want.user.layers = LAYER_W'(NLAYER);
      want.user.slot = slot;
      want.user.sym = sym;
      want.user.alloc = '0;
      want.user.flags = '0;
      want.user.epoch = epoch;
      want.last = (i == NRE - 1);
      expect_q.push_back(want);

      // Offer both beats back to back, holding each until taken
      for (int bt = 0; bt < BEATS; bt++) begin
        @(negedge clk);
        s_tvalid = 1'b1;
        s_tlast  = (i == NRE - 1) && (bt == BEATS - 1);
        s_tuser  = SMP_TUSER_W'(user);
        for (int j = 0; j < BEAT_LANES; j++) begin
          s_tdata[32*j+:32] = {16'(y[2*(bt*16+j)+1]), 16'(y[2*(bt*16+j)])};
        end
        @(posedge clk);
        while (!s_tready) begin
          stall_cycles++;
          @(posedge clk);
        end
        beats_sent++;
      end
    end
    @(negedge clk);
    s_tvalid = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Output monitor with the output always ready

  int in_beat;

  initial begin
    cycle = 0;
    in_beat = 0;
    res_out = 0;
    max_held = 0;
    lat_min = 1 << 30;
    lat_max = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > WATCHDOG) begin
        $display("%0d passed, %0d failed", passed, failed + 1);
        $fatal(1, "watchdog expired at cycle %0d", cycle);
      end
      if (rst_n && int'(u_rx.held_q) > max_held) max_held = int'(u_rx.held_q);
      if (s_tvalid && s_tready) begin
        if (in_beat == BEATS - 1) begin
          in_cycle_q.push_back(cycle);
          in_beat = 0;
        end else begin
          in_beat++;
        end
      end
      if (m_tvalid && m_tready) begin
        beat_t  want;
        longint latency;
        res_out++;
        if (expect_q.size() == 0 || in_cycle_q.size() == 0) begin
          check(0, "output RE that was never sent");
        end else begin
          want = expect_q.pop_front();
          latency = cycle - in_cycle_q.pop_front();
          if (latency < lat_min) lat_min = latency;
          if (latency > lat_max) lat_max = latency;
          if (m_tdata != want.data) check(0, $sformatf("RE %0d data", res_out - 1));
          else if (m_tuser != OUT_TUSER_W'(want.user))
            check(0, $sformatf("RE %0d tuser", res_out - 1));
          else if (m_tlast != want.last) check(0, $sformatf("RE %0d tlast", res_out - 1));
          else passed++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Test sequence

  initial begin
    longint start;
    passed = 0;
    failed = 0;
    beats_sent = 0;
    stall_cycles = 0;
    rst_n = 1'b0;
    m_tready = 1'b1;
    s_tvalid = 1'b0;
    s_tdata = '0;
    s_tlast = 1'b0;
    s_tuser = '0;
    $urandom(32'd2718);

    table_full = '0;
    table_full.nrb = PRB_W'(NRB_MAX);
    table_full.budget = BUDGET_RESET;
    table_full.out_shift = OSHIFT_RESET;
    table_full.det_floor = FLOOR_RESET;
    table_full.alloc[0].enable = 1'b1;
    table_full.alloc[0].layers = LAYER_W'(NLAYER);
    table_full.alloc[0].gran = GRAN_2PRB;
    table_full.alloc[0].prb_start = '0;
    table_full.alloc[0].prb_count = PRB_W'(NRB_MAX);
    table_full.alloc[0].ant_mask = '1;
    drv_full = '0;
    drv_full.alloc[0].gran_count = GIDX_W'(NGRAN);
    drv_full.gran_total = (GIDX_W + 1)'(NGRAN);

    cfg_bus.cur = '{valid: 1'b1, slot: 8'd40, epoch: 4'd3};
    cfg_bus.prev = '{valid: 1'b1, slot: 8'd39, epoch: 4'd3};
    cfg_bus.intake_lead = LEAD_RESET;
    cfg_bus.boundary = 1'b0;
    fill_bank(0);
    fill_bank(1);
    b_state = {BANK_READY, BANK_READY};
    b_slot  = {8'd41, 8'd40};
    b_epoch = {4'd3, 4'd3};
    b_expired = '0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    // Continuous symbols at the 30 kHz period, across one slot boundary
    for (int s = 0; s < SYMBOLS; s++) begin
      logic [SLOT_W-1:0] slot;
      slot = (s < BOUNDARY_AT) ? 8'd40 : 8'd41;
      if (s == BOUNDARY_AT) begin
        @(negedge clk);
        cfg_bus.cur  = '{valid: 1'b1, slot: 8'd41, epoch: 4'd3};
        cfg_bus.prev = '{valid: 1'b1, slot: 8'd40, epoch: 4'd3};
      end
      start = cycle;
      $display("[%0d] symbol %0d of slot %0d", cycle, s, slot);
      send_symbol((s < BOUNDARY_AT) ? 0 : 1, slot, SYM_W'(s), 4'd3);
      while (cycle - start < longint'(SYMBOL_CYCLES)) @(posedge clk);
    end
    repeat (200) @(posedge clk);

    check(expect_q.size() == 0, $sformatf("%0d REs never came out", expect_q.size()));
    check(stall_cycles == 0, $sformatf("sample input stalled for %0d cycles", stall_cycles));
    check(max_held < NRE, $sformatf("buffer peak %0d REs of %0d", max_held, NRE));
    check(lat_min == lat_max, $sformatf("latency varies from %0d to %0d cycles", lat_min, lat_max));
    check(lat_max == RE_LATENCY, $sformatf(
          "latency %0d cycles, the interface states %0d", lat_max, RE_LATENCY));
    check(releases == 1, "bank of the first slot released after the boundary");
    $display(
        "RESULT rate: %0d symbols, %0d beats in, input stalled %0d cycles, buffer peak %0d REs",
        SYMBOLS, beats_sent, stall_cycles, max_held);
    $display("RESULT latency: last input beat to output beat %0d to %0d cycles", lat_min, lat_max);
    $display("%0d REs out", res_out);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_dn_rx_rate failed");
    $finish;
  end

endmodule
