// Filter unit bench body

`ifndef FILT_BENCH_SVH
`define FILT_BENCH_SVH

`include "../dn_model_dpi.svh"

/* verilator lint_off DECLFILENAME */
module filt_bench #(
    parameter int NANT = 8,
    parameter int NLAYER = 2,
    parameter int FILT_MACS = 16,
    parameter int EQ_ANT_PER_CYCLE = 4,
    parameter int SEED = 1,
    parameter int RATE_TARGET = 40,
    parameter bit RATE_CHECK = 1'b0,
    parameter bit UNREAD_NOISE = 1'b0,
    parameter bit STRIDE = 1'b0,
    parameter bit CLOSE_BURST = 1'b0,
    parameter bit GRANULE_WALK = 1'b0,
    parameter bit WRAP_PROBE = 1'b0,
    parameter bit LOSS_PROBE = 1'b0
) (
    input  logic clk,
    input  logic rst_n,
    output logic done,
    output int   passed,
    output int   failed
);
  import dn_pkg::*;

  // One granule as the gram and the inverter would hand it over. Verilator 5.052 reports the
  // members of this class as unused or undriven although the bench sets and reads every one.
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off UNDRIVEN */
  class filt_granule;
    int slot;
    int epoch;
    int gidx;
    int layers;
    int unsigned mask;
    int unsigned noise_var;
    int unsigned det_floor;
    int h[512];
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
    int inv_flag;
    int ready_cycle;
    int start_cycle;
    bit words_seen[8];
    bit blocks_read[16];
    string kind;
    int inv2[4];
    int inv2_exp;
    bit irc;
    bit cov_missing;
    bit cov_singular;
    int uexp;
    int bm[512];

    // Draw the estimate and run the model. Class methods keep a single copy in the
    // simulation model, where module tasks are expanded at every call.
    function void compute(input int nant, input int nlayer);
      int scale;
      scale = $urandom_range(3, 15);
      for (int e = 0; e < nant * nlayer; e++) begin
        int k;
        int l;
        k = e / nlayer;
        l = e % nlayer;
        h[2*e] = int'($signed(16'($urandom))) >>> (15 - scale);
        h[2*e+1] = int'($signed(16'($urandom))) >>> (15 - scale);
        if (kind == "zero column" && l == 1) begin
          h[2*e]   = 0;
          h[2*e+1] = 0;
        end
        if (kind == "all-zero H") begin
          h[2*e]   = 0;
          h[2*e+1] = 0;
        end
        if (kind == "equal columns" && l == 1) begin
          h[2*e]   = h[2*(k*nlayer)];
          h[2*e+1] = h[2*(k*nlayer)+1];
        end
      end
      if (kind == "full scale") begin
        h[0] = -32768;
        h[1] = 32767;
      end
      dn_c_granule(nant, nlayer, layers, mask, noise_var, det_floor, h, hexp, a24, aexp, sigma_m,
                   inv_blk, inv_bexp, w, wexp, sinr, flags);
      if (layers <= 2) begin
        dn_c_inv2(a24[0], a24[2], a24[3], a24[18], 0, det_floor, inv2[0], inv2[1], inv2[2], inv2[3],
                  inv2_exp, inv_flag);
      end else begin
        inv_flag = flags & 1;
      end
      if (kind == "random inverse" || kind == "unread noise") begin
        random_inverse(nant, nlayer);
      end
    endfunction

    // Replace the inverse with random Hermitian blocks and ask the filter model alone. Blocks
    // the filter must not read, and entry (1,0) and the diagonal imaginary parts of diagonal
    // blocks, hold noise.
    function void random_inverse(input int nant, input int nlayer);
      int hn[512];
      int filter_flags;
      base_inverse();
      for (int i = 0; i < 512; i++) hn[i] = 0;
      for (int k = 0; k < nant; k++) begin
        for (int l = 0; l < layers; l++) begin
          if (mask[k]) begin
            hn[2*(k*8+l)]   = int'($signed(16'(h[2*(k*nlayer+l)] << hexp)));
            hn[2*(k*8+l)+1] = int'($signed(16'(h[2*(k*nlayer+l)+1] << hexp)));
          end
        end
      end
      case ($urandom_range(
          0, 3
      ))
        0: sigma_m = 0;
        1: sigma_m = $urandom_range(0, 8388607);
        default: ;
      endcase
      inv_flag = int'($urandom_range(0, 3) == 0);
      dn_c_filter(nant, layers, hn, hexp, inv_blk, inv_bexp, aexp, sigma_m, w, wexp, sinr,
                  filter_flags);
      flags = (filter_flags & 1) | inv_flag;
    endfunction

    function void base_inverse();
      int base;
      base = $urandom_range(0, 80) - 60;
      for (int b = 0; b < 16; b++) begin
        int size;
        size = $urandom_range(1, 23);
        for (int e = 0; e < 8; e++) begin
          inv_blk[8*b+e] = int'($signed(24'($urandom))) >>> (23 - size);
        end
        inv_bexp[b] = base + $urandom_range(0, 80) - 40;
        case ($urandom_range(
            0, 9
        ))
          0: begin
            for (int e = 0; e < 8; e++) inv_blk[8*b+e] = 0;
            inv_bexp[b] = -512;
          end
          1: begin
            for (int e = 0; e < 8; e++) inv_blk[8*b+e] = 0;
          end
          2: inv_bexp[b] = -512;
          3: inv_bexp[b] = base + $urandom_range(0, 400) - 200;
          default: ;
        endcase
        if (b / 4 == b % 4 && $urandom_range(0, 3) != 0 && inv_blk[8*b] != 0) begin
          inv_blk[8*b]   = $urandom_range(0, 8388607);
          inv_blk[8*b+6] = $urandom_range(0, 8388607);
        end
      end
      if (kind == "unread noise") begin
        int d;
        d = $urandom_range(0, (layers - 1) / 2);
        // Leave nonzero only the entries of a diagonal block that the filter never reads
        inv_blk[8*(5*d)] = 0;
        inv_blk[8*(5*d)+2] = 0;
        inv_blk[8*(5*d)+3] = 0;
        inv_blk[8*(5*d)+6] = 0;
        inv_blk[8*(5*d)+1] = 1 + $urandom_range(0, 8388606);
        inv_bexp[5*d] = base + 100;
      end
    endfunction

    // Draw the estimate and run the IRC model on the group's inverse. A random inverse replaces
    // the model's and goes to the IRC filter model alone, to reach the gain clamps.
    function void compute_irc(input int nant, input int nlayer, input int q[2048], input int qexp);
      int scale;
      int sb;
      irc   = 1'b1;
      scale = $urandom_range(3, 15);
      for (int e = 0; e < nant * nlayer; e++) begin
        h[2*e]   = int'($signed(16'($urandom))) >>> (15 - scale);
        h[2*e+1] = int'($signed(16'($urandom))) >>> (15 - scale);
      end
      dn_c_granule_irc(nant, nlayer, layers, mask, det_floor, h, q, qexp, int'(cov_singular),
                       int'(cov_missing), hexp, bm, sb, uexp, a24, aexp, sigma_m, inv_blk, inv_bexp,
                       w, wexp, sinr, flags);
      inv_flag = flags & 1;
      if (cov_singular || cov_missing) begin
        // The group flags are not the inverter's own
        inv_flag = 0;
      end
      if (kind == "IRC random inverse") begin
        random_inverse_irc(nant, nlayer);
      end
    endfunction

    function void random_inverse_irc(input int nant, input int nlayer);
      int bm8[512];
      int filter_flags;
      base_inverse();
      for (int i = 0; i < 512; i++) bm8[i] = 0;
      for (int k = 0; k < nant; k++) begin
        for (int l = 0; l < layers; l++) begin
          bm8[2*(k*8+l)]   = bm[2*(k*nlayer+l)];
          bm8[2*(k*8+l)+1] = bm[2*(k*nlayer+l)+1];
        end
      end
      case ($urandom_range(
          0, 3
      ))
        0: sigma_m = 0;
        1: sigma_m = $urandom_range(0, 8388607);
        default: sigma_m = (1 << $urandom_range(0, 23)) & 32'h7F_FFFF;
      endcase
      inv_flag = int'($urandom_range(0, 3) == 0);
      dn_c_filter_irc(nant, layers, bm8, hexp, inv_blk, inv_bexp, aexp, sigma_m, w, wexp, sinr,
                      filter_flags);
      flags = (filter_flags & 1) | inv_flag | int'(cov_singular);
    endfunction

    // Whitened H store beat
    function logic [AXIS_IN_W-1:0] white_beat(input int nlayer, input int b);
      logic [AXIS_IN_W-1:0] data;
      data = '0;
      for (int e = b * BEAT_LANES; e < (b + 1) * BEAT_LANES; e++) begin
        data[32*(e%BEAT_LANES)+:32] = {16'(bm[2*e+1]), 16'(bm[2*e])};
      end
      return data;
    endfunction

    // One H store beat, with the rows of disabled antennas zeroed
    function logic [AXIS_IN_W-1:0] beat(input int nlayer, input int b);
      logic [AXIS_IN_W-1:0] data;
      data = '0;
      for (int e = b * BEAT_LANES; e < (b + 1) * BEAT_LANES; e++) begin
        if (mask[e/nlayer]) begin
          data[32*(e%BEAT_LANES)+:32] = {16'(h[2*e+1]), 16'(h[2*e])};
        end
      end
      return data;
    endfunction
  endclass
  /* verilator lint_on UNDRIVEN */
  /* verilator lint_on UNUSEDSIGNAL */

  localparam int BEATS = NANT * NLAYER / BEAT_LANES;
  localparam int BEAT_IDX_W = (BEATS > 1) ? $clog2(BEATS) : 1;
  localparam int WORDS = NANT / EQ_ANT_PER_CYCLE;
  localparam int HSTORE_DEPTH = 96;


  dn_iring_if iring_bus ();
  dn_close_if close_bus ();
  dn_cfg_if cfg_bus ();
  dn_stat_if stat_bus ();

  dn_hstore_if #(
      .NANT  (NANT),
      .NLAYER(NLAYER)
  ) hstore_bus ();

  dn_wbank_wr_if #(
      .NANT(NANT),
      .NLAYER(NLAYER),
      .EQ_ANT_PER_CYCLE(EQ_ANT_PER_CYCLE)
  ) wr_bus ();

  dn_filt #(
      .NANT(NANT),
      .NLAYER(NLAYER),
      .FILT_MACS(FILT_MACS),
      .EQ_ANT_PER_CYCLE(EQ_ANT_PER_CYCLE)
  ) u_dut (
      .clk(clk),
      .rst_n(dut_rst_n),
      .cfg_bus(cfg_bus.timing),
      .iring_bus(iring_bus.filt),
      .hstore_bus(hstore_bus.filt),
      .close_bus(close_bus.user),
      .wbank_wr_bus(wr_bus.filt),
      .stat_bus(stat_bus.filt)
  );

  // The bench can reset the filter on its own, in the middle of traffic
  logic bench_rst_n = 1'b1;
  logic dut_rst_n;
  assign dut_rst_n = rst_n && bench_rst_n;

  string name;
  int cycle = 0;
  filt_granule ring_q[$];
  filt_granule expect_q[$];
  int hstore_written = 0;
  int hstore_released = 0;
  int metas_in_slot = 0;
  int flagged_expected = 0;
  int flagged_counted = 0;
  int granules_checked = 0;
  int granules_dropped = 0;
  int first_meta_cycle = -1;
  int last_meta_cycle = 0;

  // Throughput measurement over one slot with the ring kept full
  int rate_slot = -1;
  int rate_first = 0;
  int rate_last = 0;
  int rate_count = 0;
  int rate_latency = 0;

  // Bank side as the weight bank would answer
  logic bank_held;
  logic bank_index;
  int bank_slot;
  int closes_sent[int];
  int releases = 0;
  logic lose_now;

  function automatic void check(input string what, input logic ok);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("%s FAIL cycle %0d: %s", name, cycle, what);
    end
  endfunction

  // Bank expiry as dn_wbank applies it, for the close bursts. Each of the two banks is free,
  // written or ready, and a boundary frees a written or ready bank two or more slots behind it.
  // An acquire for such a slot is refused as lost.
  bit expiry_model = 1'b0;
  logic boundary = 1'b0;
  int cur_slot = 0;
  int model_state[2] = '{0, 0};
  int model_slot[2] = '{0, 0};
  logic model_write_held;
  logic model_write_bank;
  logic model_free_any;
  logic model_free_bank;
  logic model_stale;
  logic [1:0] model_expire;
  int acquire_log[$];
  int granted = 0;
  int refused = 0;
  int lost_held = 0;

  function automatic int slot_age(input int slot);
    return (cur_slot - slot + 256) % 256;
  endfunction

  // Slot context for the filter. Benches without the expiry model have no boundaries, and the
  // current slot follows the last close so that no close arrives expired.
  always_comb begin
    cfg_bus.active = '0;
    cfg_bus.previous = '0;
    cfg_bus.active_drv = '0;
    cfg_bus.previous_drv = '0;
    cfg_bus.intake_lead = '0;
    cfg_bus.prev = '0;
    cfg_bus.cur.valid = 1'b1;
    cfg_bus.cur.slot = expiry_model ? 8'(cur_slot) : close_bus.slot;
    cfg_bus.cur.epoch = expiry_model ? 4'(cur_slot % 16) : close_bus.epoch;
    cfg_bus.boundary = expiry_model && boundary;
  end

  // Expiry of every close sent, tested on arrival and at each boundary
  int close_slots_q[$];
  bit close_expired_q[$];
  bit acquire_answered[int];
  int closes_skipped = 0;

  function automatic bit head_close_expired();
    if (close_slots_q.size() == 0) return 1'b0;
    return close_expired_q[0] || (boundary && slot_age(close_slots_q[0]) > 1);
  endfunction

  always_comb begin
    model_write_held = 1'b0;
    model_write_bank = 1'b0;
    model_free_any = 1'b0;
    model_free_bank = 1'b0;
    for (int b = 1; b >= 0; b--) begin
      model_expire[b] = boundary && slot_age(model_slot[b]) > 1 && model_state[b] != 0;
      if (model_state[b] == 1) begin
        model_write_held = 1'b1;
        model_write_bank = 1'(b);
      end
      if (model_state[b] == 0) begin
        model_free_any  = 1'b1;
        model_free_bank = 1'(b);
      end
    end
    model_stale = slot_age(int'(wr_bus.acq_slot)) > 1;
  end

  always_comb begin
    if (expiry_model) begin
      wr_bus.acq_gnt = dut_rst_n && wr_bus.acq_req && !model_stale && model_free_any &&
          !model_write_held;
      wr_bus.acq_bank = model_free_bank;
      wr_bus.lost = (model_write_held && model_expire[model_write_bank]) ||
          (dut_rst_n && wr_bus.acq_req && model_stale && !model_write_held);
    end else begin
      wr_bus.acq_gnt = dut_rst_n && wr_bus.acq_req && !bank_held && !lose_now;
      wr_bus.acq_bank = bank_index;
      wr_bus.lost = lose_now && bank_held;
    end
  end

  // Keep the model banks
  always @(posedge clk) begin
    if (!dut_rst_n) begin
      model_state <= '{0, 0};
    end else if (expiry_model) begin
      for (int b = 0; b < 2; b++) begin
        if (model_expire[b]) begin
          model_state[b] <= 0;
        end else if (wr_bus.rel && model_state[b] == 1) begin
          model_state[b] <= 2;
        end
      end
      if (wr_bus.acq_gnt) begin
        model_state[model_free_bank] <= 1;
        model_slot[model_free_bank]  <= int'(wr_bus.acq_slot);
        granted <= granted + 1;
      end
      if (wr_bus.lost && !model_write_held) begin
        refused <= refused + 1;
      end
      if (wr_bus.lost && model_write_held) begin
        lost_held <= lost_held + 1;
      end
    end
  end

  // Ring head as the inverter presents it
  always_comb begin
    iring_bus.avail = 1'b0;
    iring_bus.hdr   = '0;
    iring_bus.info  = '0;
    if (ring_q.size() > 0 && ring_q[0].ready_cycle <= cycle) begin
      iring_bus.avail = 1'b1;
      iring_bus.hdr.slot = 8'(ring_q[0].slot);
      iring_bus.hdr.epoch = 4'(ring_q[0].epoch);
      iring_bus.hdr.gidx = 9'(ring_q[0].gidx);
      iring_bus.hdr.layers = 4'(ring_q[0].layers);
      iring_bus.hdr.psize = (ring_q[0].layers <= 2) ? PSIZE_2 :
          ((ring_q[0].layers <= 4) ? PSIZE_4 : PSIZE_8);
      iring_bus.hdr.hexp = 4'(ring_q[0].hexp);
      iring_bus.hdr.noise_var = ring_q[0].noise_var;
      iring_bus.hdr.det_floor = 24'(ring_q[0].det_floor);
      iring_bus.info.aexp = 8'(ring_q[0].aexp);
      iring_bus.info.sigma_m = 24'(ring_q[0].sigma_m);
      iring_bus.info.near_singular = ring_q[0].inv_flag[0];
      iring_bus.hdr.irc = ring_q[0].irc;
      iring_bus.hdr.cov_missing = ring_q[0].cov_missing;
      iring_bus.hdr.cov_singular = ring_q[0].cov_singular;
      iring_bus.hdr.uexp = UEXP_W'(ring_q[0].uexp);
      iring_bus.hdr.cov_pos = GIDX_W'(ring_q[0].gidx);
    end
  end

  // Upper block as the output ring returns it, with entry (1,0) of a diagonal block mirrored
  function automatic logic [3:0][2*MANT_W-1:0] ring_block(input filt_granule g, input int r,
                                                          input int c);
    logic [3:0][2*MANT_W-1:0] block;
    int b;
    b = 4 * r + c;
    for (int e = 0; e < 4; e++) begin
      block[e] = {24'(g.inv_blk[8*b+2*e+1]), 24'(g.inv_blk[8*b+2*e])};
    end
    if (r == c) begin
      block[2] = {-24'(g.inv_blk[8*b+3]), 24'(g.inv_blk[8*b+2])};
    end
    return block;
  endfunction

  // Ring reads, releases and the bank handshake. The scoreboard objects and counters are
  // updated in place, because the checks that follow in the same cycle read them.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!dut_rst_n) begin
      bank_held  <= 1'b0;
      bank_index <= 1'b0;
      if (rst_n) begin
        check("no transfer while the filter is in reset",
              !(iring_bus.rd_en || iring_bus.rel || hstore_bus.rel || wr_bus.acq_req ||
                wr_bus.rel || wr_bus.wr_en || wr_bus.meta_en || stat_bus.ev_gran_singular));
      end
    end else begin
      if (iring_bus.rd_en) begin
        check("ring read with a granule present", iring_bus.avail);
        if (ring_q.size() > 0) begin
          int r;
          int c;
          r = int'(iring_bus.rd_blk[3:2]);
          c = int'(iring_bus.rd_blk[1:0]);
          check($sformatf("ring read of block (%0d, %0d) at %0d layers", r, c, ring_q[0].layers),
                r <= c && 2 * c < ring_q[0].layers);
          iring_bus.rd_data <= ring_block(ring_q[0], r, c);
          iring_bus.rd_exp  <= 10'(ring_q[0].inv_bexp[4*r+c]);
          if (ring_q[0].start_cycle < 0) ring_q[0].start_cycle = cycle;
          ring_q[0].blocks_read[4*r+c] = 1'b1;
        end
      end
      if (iring_bus.rel) begin
        check("ring release with a granule present", iring_bus.avail);
        if (ring_q.size() > 0) begin
          filt_granule g;
          g = ring_q.pop_front();
          // A dropped granule is released unread, any other after all its used blocks
          if (g.blocks_read.or() != 0) begin
            for (int c = 0; 2 * c < g.layers; c++) begin
              for (int r = 0; r <= c; r++) begin
                check("every used upper block read before the release", g.blocks_read[4*r+c]);
              end
            end
          end
        end
      end
      if (hstore_bus.rel) begin
        hstore_released <= hstore_released + 1;
        check("H store release of a written granule", hstore_released < hstore_written);
      end

      if (wr_bus.acq_gnt) begin
        bank_held <= 1'b1;
        bank_slot <= int'(wr_bus.acq_slot);
        metas_in_slot <= 0;
      end
      if (wr_bus.rel) begin
        check("release of a held bank", bank_held);
        check("release after the close", closes_sent.exists(bank_slot));
        if (closes_sent.exists(bank_slot)) begin
          check($sformatf(
                "release of slot %0d after all %0d granules", bank_slot, closes_sent[bank_slot]),
                metas_in_slot == closes_sent[bank_slot]);
        end
        releases   <= releases + 1;
        bank_held  <= 1'b0;
        bank_index <= !bank_index;
      end

      // Bank writes against the model
      if (wr_bus.wr_en) begin
        check("weight write into a held bank", bank_held);
        if (expect_q.size() == 0) begin
          check("weight write with a granule expected", 1'b0);
        end else begin
          filt_granule g;
          logic [NLAYER-1:0][EQ_ANT_PER_CYCLE-1:0][2*WGT_W-1:0] want;
          g = expect_q[0];
          for (int i = 0; i < NLAYER * EQ_ANT_PER_CYCLE; i++) begin
            int l;
            int k;
            l = i / EQ_ANT_PER_CYCLE;
            k = int'(wr_bus.wr_word) * EQ_ANT_PER_CYCLE + i % EQ_ANT_PER_CYCLE;
            want[l][i%EQ_ANT_PER_CYCLE] = {18'(g.w[2*(l*32+k)+1]), 18'(g.w[2*(l*32+k)])};
          end
          check($sformatf("weight word gidx %0d", g.gidx), wr_bus.wr_gidx == 9'(g.gidx));
          if (wr_bus.wr_wgt !== want) begin
            $display("%s %s granule gidx %0d word %0d: weights differ", name, g.kind, g.gidx,
                     wr_bus.wr_word);
            for (int l = 0; l < NLAYER; l++) begin
              $display("  layer %0d got %h want %h", l, wr_bus.wr_wgt[l], want[l]);
            end
          end
          check($sformatf("weights of %s granule", g.kind), wr_bus.wr_wgt === want);
          check("word written once", !g.words_seen[3'(wr_bus.wr_word)]);
          g.words_seen[3'(wr_bus.wr_word)] = 1'b1;
        end
      end
      if (wr_bus.meta_en) begin
        check("meta write into a held bank", bank_held);
        if (expect_q.size() == 0) begin
          check("meta write with a granule expected", 1'b0);
        end else begin
          filt_granule g;
          logic ok;
          g  = expect_q.pop_front();
          ok = wr_bus.meta_gidx == 9'(g.gidx);
          for (int l = 0; l < NLAYER; l++) begin
            ok &= wr_bus.meta_wexp[l] == 8'(g.wexp[l]);
            ok &= wr_bus.meta_sinr[l] == 16'(g.sinr[l]);
          end
          ok &= wr_bus.meta_flags == 8'(g.flags & 32'h81);
          if (!ok) begin
            $display("%s %s granule gidx %0d: meta differs", name, g.kind, g.gidx);
            for (int l = 0; l < NLAYER; l++) begin
              $display("  layer %0d wexp %0d/%0d sinr %h/%h", l, $signed(wr_bus.meta_wexp[l]),
                       g.wexp[l], wr_bus.meta_sinr[l], g.sinr[l]);
            end
            $display("  flags %h/%h", wr_bus.meta_flags, g.flags);
          end
          check($sformatf("meta of %s granule", g.kind), ok);
          for (int w = 0; w < WORDS; w++) begin
            check("every word written before the meta", g.words_seen[w]);
          end
          if ((g.flags & 1) != 0) flagged_expected++;
          if (g.irc) irc_checked++;
          if (g.cov_missing) irc_missing++;
          if (g.cov_singular) irc_singular++;
          granules_checked++;
          metas_in_slot <= metas_in_slot + 1;
          if (first_meta_cycle < 0) first_meta_cycle = cycle;
          last_meta_cycle = cycle;
          if (g.slot == rate_slot) begin
            // The first ring read comes one cycle after the granule starts
            if (rate_count == 0) begin
              rate_first   = cycle;
              rate_latency = cycle - g.start_cycle + 1;
            end
            rate_last = cycle;
            rate_count++;
          end
        end
      end
      if (stat_bus.ev_gran_singular) begin
        flagged_counted++;
      end

      // A refused slot writes none of the granules its close counts
      if (wr_bus.lost && !bank_held && expiry_model) begin
        int left;
        left = closes_sent.exists(int'(wr_bus.acq_slot)) ? closes_sent[int'(wr_bus.acq_slot)] : 0;
        while (left > 0 && expect_q.size() > 0 && expect_q[0].slot == int'(wr_bus.acq_slot)) begin
          void'(expect_q.pop_front());
          granules_dropped++;
          left--;
        end
      end
      // Log the slot of every acquire that is answered, and follow the close queue of the
      // filter. A close that pops with no acquire answered for its slot must have expired, and
      // none of its granules is written.
      if (expiry_model) begin
        if (wr_bus.acq_gnt || (wr_bus.lost && !model_write_held)) begin
          acquire_log.push_back(int'(wr_bus.acq_slot));
          acquire_answered[int'(wr_bus.acq_slot)] = 1'b1;
        end
        check("no acquire for an expired close",
              !(wr_bus.acq_req && u_dut.close_any && head_close_expired()));
        if (u_dut.close_pop && close_slots_q.size() > 0) begin
          int slot;
          slot = close_slots_q[0];
          if (!acquire_answered.exists(slot)) begin
            int left;
            check($sformatf("close of slot %0d abandoned unasked only once expired", slot),
                  head_close_expired());
            acquire_log.push_back(slot);
            closes_skipped++;
            left = closes_sent.exists(slot) ? closes_sent[slot] : 0;
            while (left > 0 && expect_q.size() > 0 && expect_q[0].slot == slot) begin
              void'(expect_q.pop_front());
              granules_dropped++;
              left--;
            end
          end
          acquire_answered.delete(slot);
          void'(close_slots_q.pop_front());
          void'(close_expired_q.pop_front());
        end
        for (int i = 0; i < close_slots_q.size(); i++) begin
          if (boundary && slot_age(close_slots_q[i]) > 1) close_expired_q[i] = 1'b1;
        end
        if (close_bus.valid) begin
          close_slots_q.push_back(int'(close_bus.slot));
          close_expired_q.push_back(slot_age(int'(close_bus.slot)) > 1);
        end
      end

      // A write in the cycle of the loss still lands, later ones must not come
      if (wr_bus.lost && bank_held) begin
        bank_held  <= 1'b0;
        bank_index <= !bank_index;
        // Drop what the filter will no longer write
        while (expect_q.size() > 0 && expect_q[0].slot == bank_slot) begin
          void'(expect_q.pop_front());
          granules_dropped++;
        end
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  // Build one granule from random or directed estimates
  function automatic filt_granule make_granule(
      input int slot, input int gidx, input int layers, input string kind,
      input int unsigned noise_var, input int unsigned mask, input int unsigned det_floor);
    filt_granule g;
    g = new();
    g.slot = slot;
    g.epoch = slot % 16;
    g.gidx = gidx;
    g.layers = layers;
    g.kind = kind;
    g.noise_var = noise_var;
    g.mask = mask;
    g.det_floor = det_floor;
    g.compute(NANT, NLAYER);
    check($sformatf("model accepts the %s granule of %0d layers", kind, layers),
          (g.flags & 32'hC000_0000) == 0);
    if (layers <= 2 && kind == "random") begin
      check("INV2 agrees with the granule model",
            g.inv2_exp == g.inv_bexp[0] && g.inv2[0] == g.inv_blk[0] &&
          g.inv2[1] == g.inv_blk[2] && g.inv2[2] == g.inv_blk[3] && g.inv2[3] == g.inv_blk[6]);
    end
    for (int w = 0; w < WORDS; w++) g.words_seen[w] = 1'b0;
    g.start_cycle = -1;
    return g;
  endfunction

  function automatic logic [31:0] rand32();
    return $urandom;
  endfunction

  `include "../dn_gram/cov_draw.svh"

  // Inverse of the covariance group that the next IRC granules belong to
  int group_q[2048];
  int group_qexp;
  bit group_singular;
  int irc_checked = 0;
  int irc_missing = 0;
  int irc_singular = 0;

  task automatic new_group(input string kind, input int unsigned mask,
                           input int unsigned det_floor);
    int raw[544];
    // The working shift of the group is not an input of the filter
    /* verilator lint_off UNUSEDSIGNAL */
    int csh;
    /* verilator lint_on UNUSEDSIGNAL */
    int singular;
    int unsigned noise_var;
    noise_var = $urandom_range(0, 4096);
    if (kind == "singular") begin
      noise_var = 0;
      draw_covariance(NANT, 1, 14, 0, 0, 0, raw);
    end else begin
      draw_covariance(NANT, $urandom_range(0, 4), $urandom_range(6, 14), $urandom_range(1, 20000),
                      -3, 3, raw);
    end
    dn_c_cov_invert(NANT, mask, noise_var, det_floor, raw, csh, group_q, group_qexp, singular);
    group_singular = singular != 0;
  endtask

  // IRC granule of the current group, or of a missing one
  function automatic filt_granule make_irc_granule(input int slot, input int gidx, input int layers,
                                                   input string kind, input int unsigned mask,
                                                   input int unsigned det_floor, input bit missing);
    filt_granule g;
    g = new();
    g.slot = slot;
    g.epoch = slot % 16;
    g.gidx = gidx;
    g.layers = layers;
    g.kind = kind;
    g.noise_var = $urandom;
    g.mask = mask;
    g.det_floor = det_floor;
    g.cov_missing = missing;
    g.cov_singular = !missing && group_singular;
    g.compute_irc(NANT, NLAYER, group_q, group_qexp);
    // The missing flag must override whatever the inverter reports
    if (missing) g.inv_flag = int'($urandom_range(0, 1));
    check($sformatf("model accepts the %s granule of %0d layers", kind, layers),
          (g.flags & 32'hC000_0000) == 0);
    if (missing) begin
      check("model gives COV_MISSING alone", g.flags == 32'h80);
    end
    for (int w = 0; w < WORDS; w++) g.words_seen[w] = 1'b0;
    g.start_cycle = -1;
    return g;
  endfunction

  // Queue the antenna-masked estimate for the H store, one beat a cycle
  typedef struct {
    int slot;
    int beat;
    logic [AXIS_IN_W-1:0] data;
    bit last;
    int serial;
  } hbeat_t;
  hbeat_t hbeat_q[$];
  int white_granules_done = 0;
  int raw_serial_done = -1;
  int serial_next = 0;
  int late_slots = 0;

  always @(posedge clk) begin
    if (hbeat_q.size() > 0) begin
      hbeat_t item;
      item = hbeat_q.pop_front();
      if (item.last) raw_serial_done <= item.serial;
      hstore_bus.wr_en   <= 1'b1;
      hstore_bus.wr_slot <= 7'(item.slot);
      hstore_bus.wr_beat <= BEAT_IDX_W'(item.beat);
      hstore_bus.wr_data <= item.data;
    end else begin
      hstore_bus.wr_en <= 1'b0;
    end
  end

  // Whitened beats wait for a cycle in which the ingress does not write, and are held back
  // while white_hold is set
  hbeat_t white_q[$];
  bit white_hold = 1'b0;
  int white_stalls = 0;
  int white_writes = 0;

  always @(posedge clk) begin
    if (!dut_rst_n) begin
      hstore_bus.b_wr_en <= 1'b0;
    end else begin
      if (hstore_bus.b_wr_en) begin
        check("whitened beat taken only while the ingress is idle",
              hstore_bus.b_wr_ready == !hstore_bus.wr_en);
      end
      if (hstore_bus.b_wr_en && hstore_bus.b_wr_ready) begin
        hbeat_t taken;
        taken = white_q.pop_front();
        white_writes <= white_writes + 1;
        if (taken.last) begin
          white_granules_done <= white_granules_done + 1;
          if (raw_serial_done > taken.serial) late_slots <= late_slots + 1;
        end
      end else if (hstore_bus.b_wr_en) begin
        white_stalls <= white_stalls + 1;
      end
      if (white_q.size() > 0 && !white_hold) begin
        hbeat_t item;
        item = white_q[0];
        hstore_bus.b_wr_en   <= 1'b1;
        hstore_bus.b_wr_slot <= 7'(item.slot);
        hstore_bus.b_wr_beat <= BEAT_IDX_W'(item.beat);
        hstore_bus.b_wr_data <= item.data;
      end else begin
        hstore_bus.b_wr_en <= 1'b0;
      end
    end
  end

  // The ingress writes an MMSE granule's slot, and the whitening unit alone an IRC granule's.
  // Whitened beats wait for idle ingress cycles, so an IRC slot can complete after later ones,
  // and the ring offers it without waiting for its beats.
  task automatic write_hstore(input filt_granule g);
    while (hstore_written - hstore_released >= HSTORE_DEPTH) @(posedge clk);
    for (int b = 0; b < BEATS; b++) begin
      hbeat_t item;
      item.slot   = hstore_written % HSTORE_DEPTH;
      item.beat   = b;
      item.last   = b == BEATS - 1;
      item.serial = serial_next;
      if (g.irc) begin
        item.data = g.white_beat(NLAYER, b);
        white_q.push_back(item);
      end else begin
        item.data = g.beat(NLAYER, b);
        hbeat_q.push_back(item);
      end
    end
    hstore_written++;
    serial_next++;
  endtask

  task automatic push_granule(input filt_granule g, input int delay);
    write_hstore(g);
    g.ready_cycle = cycle + delay;
    ring_q.push_back(g);
    expect_q.push_back(g);
  endtask

  task automatic send_close(input int slot, input int count);
    close_bus.valid <= 1'b1;
    close_bus.slot  <= 8'(slot);
    close_bus.epoch <= 4'(slot % 16);
    close_bus.count <= 10'(count);
    closes_sent[slot] = count;
    @(posedge clk);
    close_bus.valid <= 1'b0;
  endtask

  task automatic wait_idle(input int expected_releases);
    int limit;
    limit = cycle + 200000;
    while ((ring_q.size() > 0 || releases < expected_releases) && cycle < limit) @(posedge clk);
    check("slot finished", ring_q.size() == 0 && releases >= expected_releases);
    repeat (5) @(posedge clk);
  endtask

  function automatic int unsigned random_noise();
    case ($urandom_range(
        0, 3
    ))
      0: return $urandom_range(0, 100);
      1: return $urandom_range(0, 100000);
      2: return $urandom_range(0, 100000000);
      default: return $urandom;
    endcase
  endfunction

  function automatic int unsigned random_mask();
    int unsigned mask;
    mask = (NANT == 32) ? 32'hFFFF_FFFF : (32'h1 << NANT) - 1;
    if ($urandom_range(0, 3) == 0) mask &= $urandom;
    if (mask == 0) mask = 1;
    return mask;
  endfunction

  // Fill one slot with random granules of up to layers_max layers
  task automatic random_slot(input int slot, input int count, input int layers_max,
                             input int gap_max);
    for (int i = 0; i < count; i++) begin
      push_granule(make_granule(
                   slot,
                   i,
                   $urandom_range(
                       1, layers_max
                   ),
                   "random",
                   random_noise(),
                   random_mask(),
                   ($urandom_range(
                       0, 1
                   ) == 0) ? 16 : $urandom_range(
                       1, 8388607)
                   ), $urandom_range(0, gap_max));
    end
    send_close(slot, count);
  endtask

  // Measure cycles per granule over one slot of granules that are all queued at once
  task automatic measure_rate(input int slot, input int count, input int layers,
                              inout int expected_releases, input bit irc = 1'b0);
    real per_granule;
    int estimate;
    int latency;
    int unsigned mask;
    string mode;
    mode = irc ? "IRC" : "MMSE";
    $display("%s slot %0d: %0d %0d-layer %s granules with the ring kept full", name, slot, count,
             layers, mode);
    rate_slot = slot;
    rate_count = 0;
    mask = random_mask();
    if (irc) new_group("random", mask, 16);
    // Offer the first granule once its H store beats are in, so its latency is the filter's own
    for (int i = 0; i < count; i++) begin
      if (irc) begin
        push_granule(make_irc_granule(slot, i, layers, "IRC", mask, 16, 1'b0),
                     (i == 0) ? BEATS + 2 : 0);
      end else begin
        push_granule(make_granule(slot, i, layers, "random", random_noise(), random_mask(), 16),
                     (i == 0) ? BEATS + 2 : 0);
      end
    end
    send_close(slot, count);
    expected_releases++;
    wait_idle(expected_releases);
    check("every granule of the rate slot written", rate_count == count);
    per_granule = real'(rate_last - rate_first) / real'((rate_count > 1) ? rate_count - 1 : 1);
    estimate = filt_cycles(NANT, NLAYER, FILT_MACS, EQ_ANT_PER_CYCLE, layers);
    latency = filt_latency(NANT, NLAYER, FILT_MACS, EQ_ANT_PER_CYCLE, layers);
    $display("%s %0d-layer granules: %.2f cycles per granule (estimate %0d), latency %0d (%0d)",
             name, layers, per_granule, estimate, rate_latency, latency);
    check($sformatf(
          "latency %0d of the first %0d-layer granule equal to the estimate's %0d",
          rate_latency,
          layers,
          latency
          ), rate_latency == latency);
    if (RATE_CHECK || (NANT == 32 && NLAYER == 8 && FILT_MACS == 64)) begin
      check($sformatf(
            "%.2f cycles per %0d-layer granule within %0d", per_granule, layers, RATE_TARGET),
            per_granule <= real'(RATE_TARGET));
    end
    check(
        $sformatf(
        "%.2f cycles per %0d-layer granule within the estimate's %0d", per_granule, layers, estimate
        ), per_granule <= real'(estimate));
    rate_slot = -1;
  endtask

  // Reset the filter while a slot is in flight, then forget everything it held
  task automatic reset_midway(input int slot, input int count);
    $display("%s slot %0d: filter reset after a few granules", name, slot);
    for (int i = 0; i < count; i++) begin
      push_granule(make_granule(
                   slot, i, $urandom_range(1, NLAYER), "random", random_noise(), random_mask(), 16),
                   0);
    end
    send_close(slot, count);
    while (metas_in_slot < 3) @(posedge clk);
    repeat ($urandom_range(0, 30)) @(posedge clk);
    check("reset lands with granules of the slot still due", expect_q.size() > 0);
    bench_rst_n <= 1'b0;
    @(posedge clk);
    hbeat_q.delete();
    white_q.delete();
    repeat (4) @(posedge clk);
    ring_q.delete();
    expect_q.delete();
    closes_sent.delete();
    hstore_written  = 0;
    hstore_released = 0;
    bench_rst_n <= 1'b1;
    @(posedge clk);
  endtask

  // Run boundaries every spacing cycles with one MMSE granule in each slot. The close of each
  // slot comes 3 cycles after its boundary and its granule reaches the ring head a few cycles
  // later, so every slot but the last holds its bank while its granule is in flight and loses it
  // at the second boundary after its own. A granule of a slot that is lost or refused is dropped,
  // and every other granule must be written to the bank of its slot.
  task automatic granule_walk(input int first_slot, input int spacing,
                              inout int expected_releases);
    localparam int BOUNDARIES = 40;
    int slot_of[BOUNDARIES+1];
    int close_order[$];
    int last_cycle;
    int granted_before;
    int refused_before;
    int skipped_before;
    int lost_before;
    int released_before;
    int checked_before;
    int dropped_before;
    int limit;
    $display("%s slots %0d on: %0d boundaries %0d cycles apart, one MMSE granule in each slot",
             name, first_slot + 1, BOUNDARIES, spacing);
    granted_before = granted;
    refused_before = refused;
    skipped_before = closes_skipped;
    lost_before = lost_held;
    released_before = releases;
    checked_before = granules_checked;
    dropped_before = granules_dropped;
    boundary <= 1'b1;
    cur_slot <= first_slot;
    @(posedge clk);
    boundary <= 1'b0;
    @(posedge clk);

    slot_of[0] = first_slot;
    for (int k = 1; k <= BOUNDARIES; k++) begin
      slot_of[k] = (slot_of[k-1] + 1) % 256;
      push_granule(make_granule(slot_of[k], 0, NLAYER, "random", random_noise(), random_mask(), 16),
                   (k - 1) * spacing + 8);
    end
    last_cycle = (BOUNDARIES - 1) * spacing + 3;
    for (int c = 0; c <= last_cycle; c++) begin
      boundary <= 1'b0;
      close_bus.valid <= 1'b0;
      if (c % spacing == 0 && c / spacing < BOUNDARIES) begin
        boundary <= 1'b1;
        cur_slot <= slot_of[c/spacing+1];
      end
      if (c >= 3 && (c - 3) % spacing == 0 && (c - 3) / spacing < BOUNDARIES) begin
        int close_slot;
        close_slot = slot_of[(c-3)/spacing+1];
        close_bus.valid <= 1'b1;
        close_bus.slot  <= 8'(close_slot);
        close_bus.epoch <= 4'(close_slot % 16);
        close_bus.count <= 10'd1;
        closes_sent[close_slot] = 1;
        close_order.push_back(close_slot);
      end
      @(posedge clk);
    end
    boundary <= 1'b0;
    close_bus.valid <= 1'b0;
    limit = cycle + 100000;
    while ((ring_q.size() > 0 || expect_q.size() > 0 || bank_held) && cycle < limit) begin
      @(posedge clk);
    end
    repeat (5) @(posedge clk);
    expected_releases += granted - granted_before - (lost_held - lost_before);

    check($sformatf("every close answered (%0d of %0d)", acquire_log.size(), close_order.size()),
          acquire_log.size() == close_order.size());
    for (int i = 0; i < close_order.size() && i < acquire_log.size(); i++) begin
      check($sformatf("close %0d of slot %0d answered in order", i, close_order[i]),
            acquire_log[i] == close_order[i]);
    end
    check("ring drained after the walk", ring_q.size() == 0);
    check("every granule written or dropped", expect_q.size() == 0);
    check("granules of the last slot written", granules_checked > checked_before);
    check($sformatf("a release for every bank granted and not lost (%0d of %0d)",
                    releases - released_before,
                    granted - granted_before - (lost_held - lost_before)),
          releases == expected_releases);
    $display("%s %0d closes answered, %0d banks granted, %0d lost, %0d refused, %0d abandoned unasked, %0d granules written, %0d dropped",
             name, acquire_log.size(), granted - granted_before, lost_held - lost_before,
             refused - refused_before, closes_skipped - skipped_before,
             granules_checked - checked_before, granules_dropped - dropped_before);
    acquire_log.delete();
  endtask

  // Send the close of an empty slot 3 cycles after its boundary, with boundaries in the cycle
  // before the close arrives, in the cycle it arrives and in the cycle after, when it heads the
  // queue. Slot numbers advance by 127, 127 and 2 there, so the current slot number equals the
  // closed one again although three boundaries have passed. The slot expired at the first of
  // them, so it must be abandoned without an acquire.
  task automatic wrap_acquire(input int first_slot, inout int expected_releases);
    int granted_before;
    int refused_before;
    int released_before;
    int skipped_before;
    int limit;
    $display("%s slot %0d: empty close seen three boundaries later, slot number come round", name,
             first_slot);
    granted_before = granted;
    refused_before = refused;
    released_before = releases;
    skipped_before = closes_skipped;
    boundary <= 1'b1;
    cur_slot <= first_slot;
    @(posedge clk);
    boundary <= 1'b0;
    @(posedge clk);
    boundary <= 1'b1;
    cur_slot <= (first_slot + 127) % 256;
    @(posedge clk);
    boundary <= 1'b1;
    cur_slot <= (first_slot + 254) % 256;
    close_bus.valid <= 1'b1;
    close_bus.slot  <= 8'(first_slot);
    close_bus.epoch <= 4'(first_slot % 16);
    close_bus.count <= 10'd0;
    closes_sent[first_slot] = 0;
    @(posedge clk);
    boundary <= 1'b1;
    cur_slot <= first_slot;
    close_bus.valid <= 1'b0;
    @(posedge clk);
    boundary <= 1'b0;
    limit = cycle + 200;
    while (granted == granted_before && refused == refused_before &&
           closes_skipped == skipped_before && cycle < limit) begin
      @(posedge clk);
    end
    repeat (5) @(posedge clk);
    check("close of the expired slot answered once",
          granted + refused + closes_skipped == granted_before + refused_before + skipped_before + 1);
    check("no bank granted to a slot that expired three boundaries back", granted == granted_before);
    check("expired close abandoned without an acquire", closes_skipped == skipped_before + 1);
    check("close queue empty", !u_dut.close_any);
    acquire_log.delete();
    expected_releases += granted - granted_before;
    check("released as granted", releases - released_before == granted - granted_before);
  endtask

  // Queue an empty close behind an older close that holds its bank and waits for a late granule.
  // Boundaries in three consecutive cycles then move the slot number by 127, 127 and 2. The first
  // of them expires both slots, the older one loses its bank and pops, and the empty close heads
  // the queue when its slot number has come round. It must be abandoned without an acquire.
  task automatic wrap_behind(input int first_slot);
    int next_slot;
    int granted_before;
    int lost_before;
    int released_before;
    int skipped_before;
    int limit;
    next_slot = (first_slot + 1) % 256;
    $display("%s slot %0d: empty close waits behind slot %0d, slot number come round", name,
             next_slot, first_slot);
    granted_before = granted;
    lost_before = lost_held;
    released_before = releases;
    skipped_before = closes_skipped;
    boundary <= 1'b1;
    cur_slot <= first_slot;
    @(posedge clk);
    boundary <= 1'b0;
    push_granule(make_granule(first_slot, 0, NLAYER, "random", random_noise(), random_mask(), 16),
                 200);
    repeat (2) @(posedge clk);
    send_close(first_slot, 1);
    repeat (6) @(posedge clk);
    check("older slot holds its bank", bank_held && bank_slot == first_slot);
    boundary <= 1'b1;
    cur_slot <= next_slot;
    @(posedge clk);
    boundary <= 1'b0;
    repeat (2) @(posedge clk);
    send_close(next_slot, 0);
    repeat (6) @(posedge clk);
    check("empty close queued behind the older one", u_dut.close_level_q == 2);
    boundary <= 1'b1;
    cur_slot <= (next_slot + 127) % 256;
    @(posedge clk);
    cur_slot <= (next_slot + 254) % 256;
    @(posedge clk);
    cur_slot <= next_slot;
    @(posedge clk);
    boundary <= 1'b0;
    limit = cycle + 2000;
    while ((ring_q.size() > 0 || expect_q.size() > 0) && cycle < limit) @(posedge clk);
    repeat (5) @(posedge clk);
    check("older slot granted once and lost", granted - granted_before == 1 &&
          lost_held - lost_before == 1);
    check("expired close behind it abandoned without an acquire",
          closes_skipped == skipped_before + 1);
    check("close queue empty", !u_dut.close_any);
    check("granule of the lost slot dropped", ring_q.size() == 0 && expect_q.size() == 0);
    check("no release", releases == released_before);
    check("no bank held", !bank_held);
    check("closes answered in order", acquire_log.size() == 2 && acquire_log[0] == first_slot &&
          acquire_log[1] == next_slot);
    acquire_log.delete();
  endtask

  // Lose the bank of a slot after all of its granules have started, while they are still in
  // flight and the granule of the next slot waits at the ring head. That granule is not due and
  // must be written to the bank of its own slot, which takes its bank once the lost close pops.
  task automatic lost_after_start(input int first_slot, input int count,
                                  inout int expected_releases);
    int next_slot;
    int granted_before;
    int lost_before;
    int released_before;
    int checked_before;
    int dropped_before;
    int limit;
    bit reached;
    next_slot = (first_slot + 1) % 256;
    $display("%s slot %0d: bank lost with all %0d granules started, slot %0d at the ring head",
             name, first_slot, count, next_slot);
    granted_before = granted;
    lost_before = lost_held;
    released_before = releases;
    checked_before = granules_checked;
    dropped_before = granules_dropped;

    // Open the slot, queue its granules and the one of the next slot
    boundary <= 1'b1;
    cur_slot <= first_slot;
    @(posedge clk);
    boundary <= 1'b0;
    for (int i = 0; i < count; i++) begin
      push_granule(make_granule(first_slot, i, NLAYER, "random", random_noise(), random_mask(), 16),
                   0);
    end
    push_granule(make_granule(next_slot, 0, NLAYER, "random", random_noise(), random_mask(), 16),
                 0);
    repeat (2) @(posedge clk);
    send_close(first_slot, count);
    repeat (4) @(posedge clk);
    boundary <= 1'b1;
    cur_slot <= next_slot;
    @(posedge clk);
    boundary <= 1'b0;
    repeat (2) @(posedge clk);
    send_close(next_slot, 1);

    // Wait until every granule of the slot has left pass one and the last is not written yet
    limit = cycle + 20000;
    reached = 1'b0;
    while (!reached && cycle < limit) begin
      @(posedge clk);
      reached = u_dut.passed_q == (GIDX_W + 1)'(count) && u_dut.p1_idle && !u_dut.load_busy &&
          !u_dut.next_valid_q && u_dut.gap_q == '0 && u_dut.head_full &&
          iring_bus.avail && iring_bus.hdr.slot == 8'(next_slot) && bank_held &&
          bank_slot == first_slot && metas_in_slot < count;
    end
    check("next slot waits at the ring head with the lost slot's granules in flight", reached);

    // Expire the slot with its granules in flight
    boundary <= 1'b1;
    cur_slot <= (first_slot + 2) % 256;
    @(posedge clk);
    boundary <= 1'b0;
    limit = cycle + 20000;
    while ((ring_q.size() > 0 || expect_q.size() > 0 || bank_held) && cycle < limit) begin
      @(posedge clk);
    end
    repeat (5) @(posedge clk);
    expected_releases += granted - granted_before - (lost_held - lost_before);
    check("lost slot granted once and lost", lost_held - lost_before == 1);
    check("next slot granted its own bank", granted - granted_before == 2);
    check("closes answered in order", acquire_log.size() == 2 && acquire_log[0] == first_slot &&
          acquire_log[1] == next_slot);
    check("ring drained", ring_q.size() == 0);
    check("every granule written or dropped", expect_q.size() == 0);
    check("granule of the next slot written", granules_checked > checked_before);
    check("next slot released", releases - released_before == 1);
    check("close queue empty", !u_dut.close_any);
    $display("%s %0d granules written, %0d dropped", name, granules_checked - checked_before,
             granules_dropped - dropped_before);
    acquire_log.delete();
  endtask

  // Run boundaries every spacing cycles while the front end is held busy. Slot first_slot has
  // six IRC granules whose whitened H is held back, so the first of them waits in the front end
  // after it starts, and the bank of the slot is lost at the second boundary. Every later slot
  // closes with no granule, 3 cycles after its boundary as the intake closes an empty slot, or
  // with late set every other slot closes in the cycle after the boundary that expires it. The
  // slot of the last boundary has eight MMSE granules, which must all be written to its bank.
  // Slot numbers advance by step_a, and by step_b at every third boundary.
  task automatic close_burst(input int first_slot, input int spacing, input int step_a,
                             input int step_b, input bit late, inout int expected_releases);
    localparam int BOUNDARIES = 40;
    int slot_of[BOUNDARIES+1];
    int close_at[BOUNDARIES+1];
    int close_order[$];
    int last_cycle;
    int granted_before;
    int refused_before;
    int skipped_before;
    int lost_before;
    int released_before;
    int limit;
    int unsigned mask;
    string how;
    how = late ? "late closes" : "empty closes";
    $display("%s slot %0d: bank lost with IRC granules waiting on their H, then %0d boundaries %0d cycles apart, step %0d/%0d, %s",
             name, first_slot, BOUNDARIES, spacing, step_a, step_b, how);

    // Plan the boundaries and closes, cycle 0 being the first boundary after first_slot's own
    slot_of[0] = first_slot;
    for (int k = 1; k <= BOUNDARIES; k++) begin
      slot_of[k]  = (slot_of[k-1] + ((k % 3 == 0) ? step_b : step_a)) % 256;
      close_at[k] = -1;
    end
    for (int k = 1; k < BOUNDARIES; k++) begin
      if (!late) begin
        close_at[k] = (k - 1) * spacing + 3;
      end else if (k % 2 == 1 && k + 2 < BOUNDARIES) begin
        close_at[k] = (k + 1) * spacing + 1;
      end
    end
    close_at[BOUNDARIES] = (BOUNDARIES - 1) * spacing + 3;
    last_cycle = close_at[BOUNDARIES];
    check("last burst slot differs from the lost one", slot_of[BOUNDARIES] != first_slot);

    // Open the lost slot with its own boundary and queue its granules and close
    granted_before = granted;
    refused_before = refused;
    skipped_before = closes_skipped;
    lost_before = lost_held;
    released_before = releases;
    boundary <= 1'b1;
    cur_slot <= first_slot;
    @(posedge clk);
    boundary <= 1'b0;
    mask = random_mask();
    new_group("random", mask, 16);
    white_hold = 1'b1;
    for (int i = 0; i < 6; i++) begin
      push_granule(make_irc_granule(first_slot, i, NLAYER, "IRC", mask, 16, 1'b0), 0);
    end
    send_close(first_slot, 6);
    close_order.push_back(first_slot);
    limit = cycle + 2000;
    while (ring_q.size() > 5 && cycle < limit) @(posedge clk);
    repeat (20) @(posedge clk);
    check("first IRC granule read and waiting on its H in the front end",
          ring_q.size() == 5 && !u_dut.front_idle && bank_held);

    // Queue the granules of the last slot behind them
    for (int i = 0; i < 8; i++) begin
      push_granule(make_granule(
                   slot_of[BOUNDARIES], i, $urandom_range(1, NLAYER), "random", random_noise(),
                   random_mask(), 16), 0);
    end

    // Boundaries and closes, cycle by cycle
    for (int c = 0; c <= last_cycle; c++) begin
      boundary <= 1'b0;
      close_bus.valid <= 1'b0;
      if (c % spacing == 0 && c / spacing < BOUNDARIES) begin
        boundary <= 1'b1;
        cur_slot <= slot_of[c/spacing+1];
      end
      for (int k = 1; k <= BOUNDARIES; k++) begin
        if (close_at[k] == c) begin
          int count;
          count = (k == BOUNDARIES) ? 8 : 0;
          close_bus.valid <= 1'b1;
          close_bus.slot  <= 8'(slot_of[k]);
          close_bus.epoch <= 4'(slot_of[k] % 16);
          close_bus.count <= 10'(count);
          closes_sent[slot_of[k]] = count;
          close_order.push_back(slot_of[k]);
        end
      end
      @(posedge clk);
    end
    boundary <= 1'b0;
    close_bus.valid <= 1'b0;
    repeat (20) @(posedge clk);

    // Every close has been answered, in order, while the front end is still held
    check($sformatf("every close answered during the burst (%0d of %0d)",
                    acquire_log.size(), close_order.size()),
          acquire_log.size() == close_order.size());
    for (int i = 0; i < close_order.size() && i < acquire_log.size(); i++) begin
      check($sformatf("close %0d of slot %0d answered in order", i, close_order[i]),
            acquire_log[i] == close_order[i]);
    end
    check("last slot holds its bank", bank_held && bank_slot == slot_of[BOUNDARIES]);
    check("first IRC granule still waiting on its H", !u_dut.front_idle &&
          ring_q.size() == 13 && ring_q[0].slot == first_slot);
    $display("%s %0d closes answered, %0d banks granted, %0d refused as stale, %0d abandoned unasked",
             name, acquire_log.size(), granted - granted_before, refused - refused_before,
             closes_skipped - skipped_before);

    // Let the whitened H in, so the lost slot drains and the last slot is written
    white_hold = 1'b0;
    expected_releases += granted - granted_before - (lost_held - lost_before);
    limit = cycle + 100000;
    while ((ring_q.size() > 0 || expect_q.size() > 0 || releases < expected_releases) &&
           cycle < limit) begin
      @(posedge clk);
    end
    repeat (5) @(posedge clk);
    check("ring drained after the burst", ring_q.size() == 0);
    check("every granule of the last slot written", expect_q.size() == 0);
    check($sformatf("a release for every bank granted and not lost (%0d of %0d)",
                    releases - released_before,
                    granted - granted_before - (lost_held - lost_before)),
          releases == expected_releases);
    check("no bank held after the burst", !bank_held);
    acquire_log.delete();
  endtask

  initial begin
    int slot;
    int expected_releases;
    int dropped_before;
    name = $sformatf("[a%0d l%0d]", NANT, NLAYER);
    done = 1'b0;
    passed = 0;
    failed = 0;
    lose_now = 1'b0;
    close_bus.valid = 1'b0;
    void'($urandom(SEED));
    @(posedge rst_n);
    @(posedge clk);

    if (LOSS_PROBE) begin
      expected_releases = 0;
      expiry_model = 1'b1;
      lost_after_start(50, 2, expected_releases);
      lost_after_start(150, 1, expected_releases);
    end else if (WRAP_PROBE) begin
      expected_releases = 0;
      expiry_model = 1'b1;
      wrap_acquire(30, expected_releases);
      wrap_behind(100);
    end else if (GRANULE_WALK) begin
      expected_releases = 0;
      expiry_model = 1'b1;
      granule_walk(0, 20, expected_releases);
      granule_walk(60, 7, expected_releases);
      granule_walk(120, 3, expected_releases);
      granule_walk(180, 2, expected_releases);
    end else if (CLOSE_BURST) begin
      expected_releases = 0;
      expiry_model = 1'b1;
      close_burst(10, 20, 1, 1, 1'b0, expected_releases);
      close_burst(70, 7, 1, 1, 1'b0, expected_releases);
      close_burst(130, 3, 1, 1, 1'b0, expected_releases);
      close_burst(190, 2, 1, 1, 1'b0, expected_releases);
      close_burst(3, 20, 85, 86, 1'b0, expected_releases);
      close_burst(40, 3, 127, 127, 1'b0, expected_releases);
      close_burst(100, 20, 1, 1, 1'b1, expected_releases);
      close_burst(160, 2, 1, 1, 1'b1, expected_releases);
      check($sformatf("banks granted (%0d) and expired closes abandoned (%0d) in the bursts",
                      granted, closes_skipped), granted > 0 && closes_skipped > 0);
    end else if (STRIDE) begin
      // Slot 14 loses its bank with ten granules still due from the inverter. The boundaries of
      // slots 141 and 12 pass with no granule, and slot 14 comes round again with four granules
      // and its close while the old ones are still due. The old granules must be dropped and
      // the new ones written to a bank of their own.
      expected_releases = 0;
      slot = 14;
      $display("%s slot 14: bank lost with 10 of 16 granules due 3,000 cycles later", name);
      for (int i = 0; i < 16; i++) begin
        push_granule(make_granule(
                     slot, i, $urandom_range(1, NLAYER), "random", random_noise(), random_mask(), 16
                     ), (i < 6) ? 0 : 3000);
      end
      while (metas_in_slot < 5) @(posedge clk);
      lose_now <= 1'b1;
      @(posedge clk);
      lose_now <= 1'b0;
      send_close(slot, 16);

      // Empty slots 141 and 12, each 127 numbers after the slot before
      $display("%s slots 141 and 12: closes with count 0", name);
      for (int s = 141; s < 141 + 2 * 127; s += 127) begin
        int limit;
        send_close(s % 256, 0);
        expected_releases++;
        limit = cycle + 2000;
        while (releases < expected_releases && cycle < limit) @(posedge clk);
        check($sformatf("empty slot %0d released", s % 256), releases == expected_releases);
      end

      $display("%s slot 14 again: 4 granules and their close, old granules still due", name);
      check("old granules of slot 14 still due", ring_q.size() > 0 && ring_q[0].slot == 14);
      for (int i = 0; i < 4; i++) begin
        push_granule(make_granule(
                     slot, i, $urandom_range(1, NLAYER), "random", random_noise(), random_mask(), 16
                     ), 0);
      end
      send_close(slot, 4);
      expected_releases++;
      wait_idle(expected_releases);
      check("every granule of the new slot 14 written", expect_q.size() == 0);
      check("a bank for the new slot 14", releases == expected_releases);

      // Slot 20 closes before it loses its bank with five granules due, and slot 147 then loses
      // its bank before any of them arrive, so both slots are dropped from the ring in turn. Slot
      // 20 comes round again after the empty slot 18 and must get a bank of its own.
      slot = 20;
      $display("%s slot 20: closed, then bank lost with 5 of 8 granules due 3,000 cycles later",
               name);
      for (int i = 0; i < 8; i++) begin
        push_granule(make_granule(
                     slot, i, $urandom_range(1, NLAYER), "random", random_noise(), random_mask(), 16
                     ), (i < 3) ? 0 : 3000);
      end
      send_close(slot, 8);
      while (metas_in_slot < 2) @(posedge clk);
      lose_now <= 1'b1;
      @(posedge clk);
      lose_now <= 1'b0;

      $display("%s slot 147: 6 granules behind those of slot 20, bank lost while they wait", name);
      for (int i = 0; i < 6; i++) begin
        push_granule(make_granule(
                     147, i, $urandom_range(1, NLAYER), "random", random_noise(), random_mask(), 16
                     ), 0);
      end
      send_close(147, 6);
      begin
        int limit;
        limit = cycle + 2000;
        while (!(bank_held && bank_slot == 147) && cycle < limit) @(posedge clk);
        check("a bank for slot 147 while slot 20 granules are due",
              bank_held && bank_slot == 147 && ring_q[0].slot == 20);
      end
      lose_now <= 1'b1;
      @(posedge clk);
      lose_now <= 1'b0;

      $display("%s slot 18: close with count 0", name);
      send_close(18, 0);
      expected_releases++;
      begin
        int limit;
        limit = cycle + 2000;
        while (releases < expected_releases && cycle < limit) @(posedge clk);
        check("empty slot 18 released", releases == expected_releases);
      end

      $display("%s slot 20 again: 3 granules and their close, both lost slots still due", name);
      check("old granules of slot 20 still due", ring_q.size() > 0 && ring_q[0].slot == 20);
      for (int i = 0; i < 3; i++) begin
        push_granule(make_granule(
                     slot, i, $urandom_range(1, NLAYER), "random", random_noise(), random_mask(), 16
                     ), 0);
      end
      send_close(slot, 3);
      expected_releases++;
      wait_idle(expected_releases);
      check("every granule of the new slot 20 written", expect_q.size() == 0);
      check("a bank for the new slot 20", releases == expected_releases);
    end else if (UNREAD_NOISE) begin
      // Diagonal blocks whose only nonzero entries are those the filter never reads
      expected_releases = 0;
      for (int layers = 3; layers <= NLAYER; layers++) begin
        slot = 60 + layers;
        $display("%s slot %0d: 12 %0d-layer granules with noise in unread entries", name, slot,
                 layers);
        for (int i = 0; i < 12; i++) begin
          push_granule(make_granule(
                       slot, i, layers, "unread noise", random_noise(), random_mask(), 16), 0);
        end
        send_close(slot, 12);
        expected_releases++;
        wait_idle(expected_releases);
      end
    end else begin
      // Random channels at every layer count
      expected_releases = 0;
      for (int layers = 1; layers <= NLAYER; layers++) begin
        slot = 30 + layers;
        $display("%s slot %0d: 16 random %0d-layer granules", name, slot, layers);
        for (int i = 0; i < 16; i++) begin
          push_granule(make_granule(slot, i, layers, "random", random_noise(), random_mask(), 16),
                       0);
        end
        send_close(slot, 16);
        expected_releases++;
        wait_idle(expected_releases);
      end

      // Random inverse blocks with wide exponent spreads, zero blocks and empty exponents
      for (int layers = 1; layers <= NLAYER; layers++) begin
        slot = 40 + layers;
        $display("%s slot %0d: 16 %0d-layer granules with random inverse blocks", name, slot,
                 layers);
        for (int i = 0; i < 16; i++) begin
          push_granule(make_granule(
                       slot, i, layers, "random inverse", random_noise(), random_mask(), 16), 0);
        end
        send_close(slot, 16);
        expected_releases++;
        wait_idle(expected_releases);
      end

      // IRC granules between MMSE ones at every layer count, with a new covariance group every
      // four granules, one of them singular, and one granule of a missing group
      for (int layers = 1; layers <= NLAYER; layers++) begin
        int unsigned mask;
        slot = 70 + layers;
        mask = random_mask();
        $display("%s slot %0d: 16 %0d-layer granules, IRC and MMSE", name, slot, layers);
        for (int i = 0; i < 16; i++) begin
          if (i % 4 == 0) new_group((i == 8) ? "singular" : "random", mask, 16);
          if (i % 3 == 2) begin
            push_granule(make_granule(slot, i, layers, "random", random_noise(), mask, 16), 0);
          end else begin
            push_granule(make_irc_granule(slot, i, layers, "IRC", mask, 16, i == 4), 0);
          end
        end
        send_close(slot, 16);
        expected_releases++;
        wait_idle(expected_releases);
      end

      // IRC granules with random inverse blocks, which reach the gain clamps
      for (int layers = 1; layers <= NLAYER; layers++) begin
        int unsigned mask;
        slot = 80 + layers;
        mask = random_mask();
        $display("%s slot %0d: 16 %0d-layer IRC granules with random inverse blocks", name, slot,
                 layers);
        new_group("random", mask, 16);
        for (int i = 0; i < 16; i++) begin
          push_granule(make_irc_granule(slot, i, layers, "IRC random inverse", mask, 16, 1'b0), 0);
        end
        send_close(slot, 16);
        expected_releases++;
        wait_idle(expected_releases);
      end
      // IRC granules that alternate between all layers and one, so that a short inverse load
      // follows a long run of gain numerators
      slot = 89;
      begin
        int unsigned mask;
        mask = random_mask();
        $display("%s slot %0d: 16 IRC granules alternating %0d layers and 1", name, slot, NLAYER);
        new_group("random", mask, 16);
        for (int i = 0; i < 16; i++) begin
          push_granule(make_irc_granule(slot, i, (i % 2 == 0) ? NLAYER : 1, "IRC", mask, 16, 1'b0),
                       0);
        end
        send_close(slot, 16);
        expected_releases++;
        wait_idle(expected_releases);
      end
      check($sformatf(
            "IRC granules of missing (%0d) and singular (%0d) groups", irc_missing, irc_singular),
            irc_missing >= NLAYER && irc_singular > 0);
      check($sformatf("whitened beats held back by the ingress (%0d stalls)", white_stalls),
            white_stalls > 0);
      check($sformatf("IRC slots completed after later MMSE slots (%0d)", late_slots),
            late_slots > 0);

      // Rank-deficient and degenerate channels
      slot = 12;
      $display("%s slot %0d: zero column, all-zero H, equal columns, full scale", name, slot);
      push_granule(make_granule(slot, 0, 2, "zero column", 0, random_mask(), 16), 0);
      push_granule(make_granule(slot, 1, 1, "all-zero H", 0, random_mask(), 16), 0);
      push_granule(make_granule(slot, 2, 1, "all-zero H", 1000, random_mask(), 16), 0);
      push_granule(make_granule(slot, 3, 2, "equal columns", 0, random_mask(), 16), 0);
      push_granule(make_granule(slot, 4, 2, "equal columns", 5, random_mask(), 16), 0);
      push_granule(make_granule(slot, 5, 2, "zero column", 0, random_mask(), 8388607), 0);
      push_granule(make_granule(slot, 6, 2, "full scale", 0, random_mask(), 16), 0);
      push_granule(make_granule(slot, 7, 1, "full scale", 1, random_mask(), 1), 0);
      push_granule(make_granule(slot, 8, NLAYER, "equal columns", 0, random_mask(), 16), 0);
      push_granule(make_granule(slot, 9, NLAYER, "zero column", 0, random_mask(), 16), 0);
      push_granule(make_granule(slot, 10, NLAYER, "all-zero H", 7, random_mask(), 16), 0);
      push_granule(make_granule(slot, 11, NLAYER, "full scale", 0, random_mask(), 16), 0);
      send_close(slot, 12);
      expected_releases++;
      wait_idle(expected_releases);

      // A slot whose close names no granule still gets a bank, released at once
      slot = 13;
      $display("%s slot %0d: close with count 0", name, slot);
      send_close(slot, 0);
      expected_releases++;
      wait_idle(expected_releases);

      // Bank expires while the slot is being written
      slot = 14;
      $display("%s slot %0d: bank lost after a few granules, the rest are dropped", name, slot);
      dropped_before = granules_dropped;
      for (int i = 0; i < 16; i++) begin
        push_granule(make_granule(
                     slot, i, $urandom_range(1, NLAYER), "random", random_noise(), random_mask(), 16
                     ), 0);
      end
      while (metas_in_slot < 5) @(posedge clk);
      repeat ($urandom_range(0, 20)) @(posedge clk);
      lose_now <= 1'b1;
      @(posedge clk);
      lose_now <= 1'b0;
      send_close(slot, 16);
      begin
        int limit;
        limit = cycle + 100000;
        while (ring_q.size() > 0 && cycle < limit) @(posedge clk);
      end
      repeat (200) @(posedge clk);
      check("lost slot drained from the ring", ring_q.size() == 0);
      check("granules of the lost slot dropped", granules_dropped > dropped_before);
      check("no bank held after the loss", !bank_held);

      // Bring the lost slot's number round again after a pause of 255 slots with no granule
      $display("%s slots 15 to 13: 255 closes with count 0, then slot 14 again", name);
      for (int s = 15; s < 14 + 256; s++) begin
        send_close(s % 256, 0);
        expected_releases++;
        wait_idle(expected_releases);
      end
      check("a bank for every slot of the pause", releases == expected_releases);
      $display("%s slot 14 after the wrap: 12 random granules written to a bank of their own",
               name);
      dropped_before = granules_dropped;
      random_slot(14, 12, NLAYER, 4);
      expected_releases++;
      wait_idle(expected_releases);
      check("no granule of the new slot 14 dropped", granules_dropped == dropped_before);
      check("every granule of the new slot 14 written", expect_q.size() == 0);

      // Reset in the middle of a slot, then a full slot must still come out exact
      reset_midway(21, 12);
      $display("%s slot 22: 12 random granules after the reset", name);
      random_slot(22, 12, NLAYER, 4);
      expected_releases++;
      wait_idle(expected_releases);

      // Throughput with the ring full, at the layer counts of the rate target
      for (int layers = 1; layers <= NLAYER; layers++) begin
        if (layers != 5 && layers != 7) begin
          measure_rate(50 + layers, 24, layers, expected_releases);
        end
      end
      measure_rate(90, 24, 1, expected_releases, 1'b1);
      measure_rate(90 + NLAYER, 24, NLAYER, expected_releases, 1'b1);

      // Random traffic with gaps in the ring and a close sent ahead of the granules
      for (int s = 15; s < 19; s++) begin
        $display("%s slot %0d: 30 random granules, mixed layers and gaps", name, s);
        random_slot(s, 30, NLAYER, 40);
        expected_releases++;
        wait_idle(expected_releases);
      end

      // Two slots queued back to back, so the second waits for the first release
      $display("%s slots 19 and 20: back to back, both closes queued", name);
      random_slot(19, 20, NLAYER, 4);
      random_slot(20, 20, NLAYER, 4);
      expected_releases += 2;
      wait_idle(expected_releases);
      check("directed cases flagged", flagged_expected >= 6);
    end

    check("H store fully released", hstore_released == hstore_written);
    check("near-singular events counted once per flagged granule",
          flagged_counted == flagged_expected);
    check("every whitened beat written", white_q.size() == 0);
    $display("%s %0d IRC granules checked, %0d whitened beats written, %0d stalled cycles", name,
             irc_checked, white_writes, white_stalls);
    $display(
        "%s %0d granules checked, %0d dropped, %0d flagged, %0d cycles per granule on average",
        name, granules_checked, granules_dropped, flagged_expected,
        (last_meta_cycle - first_meta_cycle) / ((granules_checked > 1) ? granules_checked - 1 : 1));
    done = 1'b1;
  end

endmodule

// One bench build with its clock, reset, watchdog and result
module filt_run #(
    parameter string NAME = "tb_filt",
    parameter int WATCHDOG = 400000,
    parameter int NANT = 8,
    parameter int NLAYER = 2,
    parameter int FILT_MACS = 16,
    parameter int EQ_ANT_PER_CYCLE = 4,
    parameter int SEED = 1,
    parameter int RATE_TARGET = 40,
    parameter bit RATE_CHECK = 1'b0,
    parameter bit UNREAD_NOISE = 1'b0,
    parameter bit STRIDE = 1'b0,
    parameter bit CLOSE_BURST = 1'b0,
    parameter bit GRANULE_WALK = 1'b0,
    parameter bit WRAP_PROBE = 1'b0,
    parameter bit LOSS_PROBE = 1'b0
);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic done;
  int   passed;
  int   failed;
  int   cycle = 0;

  always #5 clk = ~clk;

  filt_bench #(
      .NANT(NANT),
      .NLAYER(NLAYER),
      .FILT_MACS(FILT_MACS),
      .EQ_ANT_PER_CYCLE(EQ_ANT_PER_CYCLE),
      .SEED(SEED),
      .RATE_TARGET(RATE_TARGET),
      .RATE_CHECK(RATE_CHECK),
      .UNREAD_NOISE(UNREAD_NOISE),
      .STRIDE(STRIDE),
      .CLOSE_BURST(CLOSE_BURST),
      .GRANULE_WALK(GRANULE_WALK),
      .WRAP_PROBE(WRAP_PROBE),
      .LOSS_PROBE(LOSS_PROBE)
  ) u_bench (
      .clk(clk),
      .rst_n(rst_n),
      .done(done),
      .passed(passed),
      .failed(failed)
  );

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $fatal(1, "watchdog expired at cycle %0d", cycle);
    end
  end

  initial begin
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    wait (done);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "%s failed", NAME);
    end
    $finish;
  end

endmodule
/* verilator lint_on DECLFILENAME */

`endif
