// Whitening unit bench of one build size

`include "../dn_model_dpi.svh"

module dn_wht_bench
  import dn_pkg::*;
#(
    parameter int NANT = 8,
    parameter int NLAYER = 4,
    parameter int WHT_MACS = 8,
    parameter int SLOTS = 8,
    parameter logic [31:0] SEED = 1,
    parameter bit RATE = 1'b0,
    parameter int STRIDE = 0,
    parameter bit BURSTS = 1'b0
) (
    input  logic clk,
    output logic done,
    output int   passed,
    output int   failed
);

  // The model returns more than this test reads, and bench processes share queues
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off BLKSEQ */
  /* verilator lint_off MULTIDRIVEN */

  localparam int BEATS = NANT * NLAYER / BEAT_LANES;
  localparam int HS_DEPTH = 96;
  localparam int LIDX_W = (NLAYER > 1) ? $clog2(NLAYER) : 1;
  localparam int COL_W = $clog2(NANT);

  logic rst_n = 1'b0;

  // One covariance group as the inverter commits it
  typedef struct {
    int slot;
    int pos;
    bit missing;
    bit singular;
    int qexp;
    int q[2048];
  } entry_t;

  // One granule as the store holds it and as the Gram unit must see it
  typedef struct {
    dn_gran_hdr_t hdr;
    logic [NANT-1:0][NLAYER-1:0][CPLX_W-1:0] hn;
    logic [NANT-1:0][NLAYER-1:0][CPLX_W-1:0] bm;
    int intake;
    int hs_slot;
    bit close_after;
    int close_count;
    int sb;
    string name;
  } granule_t;

  dn_gstore_if #(
      .NANT  (NANT),
      .NLAYER(NLAYER)
  ) hin_bus ();
  dn_gstore_if #(
      .NANT  (NANT),
      .NLAYER(NLAYER)
  ) gram_bus ();
  dn_qring_if #(.NANT(NANT)) qring_bus ();
  dn_hstore_if #(
      .NANT  (NANT),
      .NLAYER(NLAYER)
  ) hstore_bus ();
  dn_close_if close_bus ();

  dn_wht #(
      .NANT(NANT),
      .NLAYER(NLAYER),
      .WHT_MACS(WHT_MACS)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .hin_bus(hin_bus.gram),
      .gram_bus(gram_bus.hin),
      .qring_bus(qring_bus.wht),
      .hstore_bus(hstore_bus.wht),
      .close_bus(close_bus.user)
  );

  `include "../dn_bench_random.svh"

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 30) begin
        $display("[%0dx%0d, %0d MACs] FAIL %s", NANT, NLAYER, WHT_MACS, what);
      end
    end
  endfunction

  // ---------------------------------------------------------------------
  // Stimulus: covariance groups, granules and closes of every slot

  entry_t entries[$];
  granule_t granules[$];
  int entry_index[int];
  int cov_of_slot[int];
  int hs_count = 0;

  function automatic int entry_key(int slot, int pos);
    return slot * 1024 + pos;
  endfunction

  // A loaded covariance with a dominant diagonal, in entry beats as on the wire
  function automatic void make_entry(int slot, int pos, bit missing);
    entry_t e;
    int raw[544];
    int csh;
    int singular;
    int qexp;
    int q[2048];
    int diag_bits;
    int off_bits;
    logic [31:0] noise_var;
    logic [31:0] mask;

    e.slot = slot;
    e.pos = pos;
    e.missing = missing;

    // The ring leaves the singular flag of a missing entry open, so set it on odd group
    // positions, where the unit must clear it in the granule header
    e.singular = missing && (pos % 2 == 1);
    e.qexp = 0;
    for (int i = 0; i < 2048; i++) begin
      e.q[i] = 0;
    end
    if (!missing) begin
      for (int i = 0; i < 544; i++) begin
        raw[i] = 0;
      end
      for (int k = 0; k < NANT; k++) begin
        logic [4:0] d;
        d = 5'(rand_range(-3, 3));
        raw[k/2] = raw[k/2] | (int'(d) << (16 * (k % 2)));
      end
      diag_bits = rand_range(6, 14);
      off_bits  = rand_range(2, diag_bits - 3);
      for (int i = 0; i < NANT; i++) begin
        for (int j = i; j < NANT; j++) begin
          int index;
          int re;
          int im;
          index = i * NANT - i * (i - 1) / 2 + (j - i);
          if (i == j) begin
            re = rand_range(1 << diag_bits, 1 << (diag_bits + 1));
            im = rand_range(-100, 100);
          end else begin
            re = rand_range(-(1 << off_bits), 1 << off_bits);
            im = rand_range(-(1 << off_bits), 1 << off_bits);
          end
          raw[16+index] = (re & 32'hFFFF) | (im << 16);
        end
      end
      noise_var = 32'(rand_range(0, 1 << rand_range(0, 12)));
      mask = (rand32() % 4 == 0) ? rand32() : 32'hFFFF_FFFF;
      if (NANT < 32) begin
        mask = mask & ((32'd1 << NANT) - 1);
      end
      dn_c_cov_invert(NANT, mask, noise_var, 32'(rand_range(1, 64)), raw, csh, q, qexp, singular);
      e.q = q;
      e.qexp = qexp;
      e.singular = singular != 0;
    end
    entry_index[entry_key(slot, pos)] = entries.size();
    cov_of_slot[slot] = cov_of_slot.exists(slot) ? cov_of_slot[slot] + 1 : 1;
    entries.push_back(e);
  endfunction

  function automatic void make_granule(int slot, int gidx, int pos, bit irc, string name);
    granule_t g;
    int hn[512];
    int bm[512];
    int sb;
    int uexp;
    int bits;
    int hexp;

    g.hdr = '0;
    g.hdr.slot = SLOT_W'(slot);
    g.hdr.epoch = EPOCH_W'((slot % 256) % 3);
    g.intake = slot;
    g.hdr.alloc = ALLOC_W'(rand32());
    g.hdr.gidx = GIDX_W'(gidx);
    g.hdr.layers = LAYER_W'(rand_range(1, NLAYER));
    g.hdr.psize = psize_of(g.hdr.layers);
    g.hdr.noise_var = rand32();
    g.hdr.det_floor = FLOOR_W'(rand32());
    g.hdr.irc = irc;
    g.hdr.cov_pos = GIDX_W'(pos);
    hexp = rand_range(0, 15);
    g.hdr.hexp = HEXP_W'(hexp);
    bits = rand_range(1, 16);
    for (int ant = 0; ant < NANT; ant++) begin
      for (int layer = 0; layer < NLAYER; layer++) begin
        int e;
        int re;
        int im;
        e  = ant * NLAYER + layer;
        re = int'($signed(16'(rand32()))) >>> (16 - bits);
        im = int'($signed(16'(rand32()))) >>> (16 - bits);
        if (rand32() % 32 == 0) begin
          re = (rand32() % 2 == 0) ? -32768 : 32767;
        end
        hn[2*e] = re;
        hn[2*e+1] = im;
        g.hn[ant][layer] = {16'(im), 16'(re)};
      end
    end
    g.bm = '0;
    g.sb = 0;
    if (irc) begin
      entry_t e;
      e = entries[entry_index[entry_key(slot, pos)]];
      g.hdr.cov_missing = e.missing;
      g.hdr.cov_singular = e.singular && !e.missing;
      if (!e.missing) begin
        dn_c_whiten(NANT, NLAYER, e.q, e.qexp, hn, hexp, bm, sb, uexp);
        g.sb = sb;
        g.hdr.uexp = UEXP_W'(uexp);
        for (int ant = 0; ant < NANT; ant++) begin
          for (int layer = 0; layer < NLAYER; layer++) begin
            int x;
            x = ant * NLAYER + layer;
            g.bm[ant][layer] = {16'(bm[2*x+1]), 16'(bm[2*x])};
          end
        end
      end
    end
    g.hs_slot = hs_count % HS_DEPTH;
    hs_count++;
    g.close_after = 1'b0;
    g.close_count = 0;
    g.name = name;
    granules.push_back(g);
  endfunction

  // Closes of slots that send no granule come from a queue of their own
  int empty_closes[$];
  int empty_close_after[$];
  bit empty_close_wait[$];
  int listed_closes[$];
  int closes_listed = 0;

  function automatic void list_close(int slot);
    listed_closes.push_back(slot);
    closes_listed++;
  endfunction

  task automatic build_slots(int first_slot, int count);
    bit full_next;
    int skipped;
    full_next = 1'b0;
    skipped = 0;
    for (int s = 0; s < count; s++) begin
      bit full;
      int slot;
      int groups;
      int gidx;
      int sent;
      int stop_at;
      bit drop_last;
      bit mid_close;

      // A slot closed in mid-group is followed by one of IRC granules only, none dropped
      slot   = first_slot + s + skipped;
      full   = full_next || RATE;
      groups = rand_range(1, 5);
      for (int p = 0; p < groups; p++) begin
        make_entry(slot, p, rand32() % 6 == 0);
      end

      // List the slot: MMSE runs before and between the groups' IRC granules
      drop_last = (s % 3 == 1) && !full;
      mid_close = (s % 4 == 2) && !full;
      full_next = mid_close;
      stop_at   = 1 << 30;
      if (mid_close) begin
        stop_at = rand_range(0, 2 * groups);
      end
      gidx = 0;
      sent = 0;
      for (int p = 0; p <= groups; p++) begin
        int mmse;
        int irc;
        mmse = (rand32() % 3 == 0 && !full) ? rand_range(1, 2) : 0;
        irc  = (p < groups) ? rand_range(1, 3) : 0;
        for (int m = 0; m < mmse; m++) begin
          if (gidx < stop_at && rand32() % 8 != 0) begin
            make_granule(slot, gidx, p, 1'b0, $sformatf("slot %0d granule %0d (MMSE)", slot, gidx));
            sent++;
          end
          gidx++;
        end
        for (int n = 0; n < irc; n++) begin
          bit dropped;
          dropped = (rand32() % 8 == 0 && !full) || (drop_last && n == irc - 1 && irc > 1);
          if (gidx < stop_at && !dropped) begin
            make_granule(slot, gidx, p, 1'b1, $sformatf(
                         "slot %0d granule %0d (group %0d)", slot, gidx, p));
            sent++;
          end
          gidx++;
        end
      end

      // Close after the last sent granule, or on its own
      list_close(slot);
      if (sent > 0) begin
        granules[granules.size()-1].close_after = 1'b1;
        granules[granules.size()-1].close_count = sent;
      end else begin
        empty_closes.push_back(slot);
        empty_close_after.push_back(granules.size());
        empty_close_wait.push_back(1'b0);
      end

      // In burst runs, follow a slot now and then by empty slots, some with accepted groups,
      // whose numbers skip ahead
      if (BURSTS && rand32() % 3 == 0) begin
        int empties;
        empties = rand_range(1, 6);
        for (int e = 0; e < empties; e++) begin
          int groups_accepted;
          skipped += rand_range(1, 12);
          groups_accepted = (rand32() % 2 == 0) ? rand_range(1, 3) : 0;
          for (int p = 0; p < groups_accepted; p++) begin
            make_entry(first_slot + s + skipped, p, rand32() % 4 == 0);
          end
          list_close(first_slot + s + skipped);
          empty_closes.push_back(first_slot + s + skipped);
          empty_close_after.push_back(granules.size());
          empty_close_wait.push_back(1'b0);
        end
      end
    end
  endtask

  // List one slot of two IRC groups of two granules each, or of three MMSE granules
  task automatic build_whole_slot(int slot, bit irc);
    int count;
    string kind;
    count = irc ? 4 : 3;
    kind  = irc ? string'("IRC") : string'("MMSE");
    if (irc) begin
      make_entry(slot, 0, 1'b0);
      make_entry(slot, 1, 1'b0);
    end
    for (int gidx = 0; gidx < count; gidx++) begin
      make_granule(slot, gidx, gidx / 2, irc, $sformatf(
                   "slot %0d (number %0d) granule %0d (%s)", slot, slot % 256, gidx, kind));
    end
    granules[granules.size()-1].close_after = 1'b1;
    granules[granules.size()-1].close_count = count;
    list_close(slot);
  endtask

  // List a slot, a pause of 255 slots with no granule, the same slot number again and the three
  // slots after it. The pause starts once the Gram unit has taken the slot's granules.
  task automatic build_wrap(int first_slot, bit irc);
    build_whole_slot(first_slot, irc);
    for (int slot = first_slot + 1; slot < first_slot + 256; slot++) begin
      empty_closes.push_back(slot);
      empty_close_after.push_back(granules.size());
      empty_close_wait.push_back(1'b1);
      list_close(slot);
    end
    for (int slot = first_slot + 256; slot < first_slot + 260; slot++) begin
      build_whole_slot(slot, irc);
    end
  endtask

  // List slots 0, 127 and 254, each number 127 after the one before. Slot 0 holds three MMSE
  // granules and slot 127 two, which fit the store, so its close is sent while both wait there.
  // Slot 254 holds two groups of two IRC granules, the first group missing so that it is
  // committed in the cycle the inverter takes it.
  task automatic build_stride();
    build_whole_slot(0, 1'b0);
    for (int gidx = 0; gidx < 2; gidx++) begin
      make_granule(127, gidx, 0, 1'b0, $sformatf("slot 127 granule %0d (MMSE)", gidx));
    end
    granules[granules.size()-1].close_after = 1'b1;
    granules[granules.size()-1].close_count = 2;
    list_close(127);
    make_entry(254, 0, 1'b1);
    make_entry(254, 1, 1'b0);
    for (int gidx = 0; gidx < 4; gidx++) begin
      make_granule(254, gidx, gidx / 2, 1'b1, $sformatf("slot 254 granule %0d (group %0d)", gidx,
                                                       gidx / 2));
    end
    granules[granules.size()-1].close_after = 1'b1;
    granules[granules.size()-1].close_count = 4;
    list_close(254);
  endtask

  // List slot 0 with three MMSE granules at list position 1, the empty slots 127 and 254, and
  // slot 256 (number 0) with two groups of two IRC granules each. Slot 0's last two granules
  // fit the store, so the closes of slots 0 to 254 are sent while they wait there.
  task automatic build_taken();
    for (int gidx = 0; gidx < 3; gidx++) begin
      make_granule(0, gidx, 1, 1'b0, $sformatf("slot 0 granule %0d (MMSE)", gidx));
    end
    granules[granules.size()-1].close_after = 1'b1;
    granules[granules.size()-1].close_count = 3;
    list_close(0);
    for (int slot = 127; slot <= 254; slot += 127) begin
      empty_closes.push_back(slot);
      empty_close_after.push_back(granules.size());
      empty_close_wait.push_back(1'b0);
      list_close(slot);
    end
    make_entry(256, 0, 1'b0);
    make_entry(256, 1, 1'b0);
    for (int gidx = 0; gidx < 4; gidx++) begin
      make_granule(256, gidx, gidx / 2, 1'b1, $sformatf(
                   "slot 256 (number 0) granule %0d (group %0d)", gidx, gidx / 2));
    end
    granules[granules.size()-1].close_after = 1'b1;
    granules[granules.size()-1].close_count = 4;
    list_close(256);
  endtask

  // ---------------------------------------------------------------------
  // Granule store model: two granules, column data one cycle after the index

  granule_t store[$];
  int next_granule = 0;
  int push_gap = 0;
  int close_gap = 0;
  bit close_pending = 1'b0;
  int close_space = 0;
  int close_pending_slot;
  int close_pending_count;
  int closes_sent = 0;

  // Granules taken and closes sent, by slot number before it wraps
  int taken_of_slot[int];
  int closed_count[int];

  assign hin_bus.valid = (store.size() != 0);
  assign hin_bus.hdr   = (store.size() != 0) ? store[0].hdr : '0;

  always @(posedge clk) begin
    if (store.size() != 0) begin
      for (int ant = 0; ant < NANT; ant++) begin
        hin_bus.col_a[ant] <= (int'(hin_bus.col_a_idx) < NLAYER)
            ? store[0].hn[ant][hin_bus.col_a_idx] : '0;
        hin_bus.col_b[ant] <= (int'(hin_bus.col_b_idx) < NLAYER)
            ? store[0].hn[ant][hin_bus.col_b_idx] : '0;
      end
    end
    close_bus.valid <= 1'b0;
    if (rst_n) begin
      // Take the head
      if (hin_bus.take) begin
        int slot;
        check(store.size() != 0, "take of an empty store");
        if (store.size() != 0) begin
          slot = store[0].intake;
          taken_of_slot[slot] = taken_of_slot.exists(slot) ? taken_of_slot[slot] + 1 : 1;
          void'(store.pop_front());
        end
      end

      // Send the closes in list order, each after its slot's last granule
      if (close_pending) begin
        if (close_gap > 0) begin
          close_gap--;
        end else begin
          close_bus.valid <= 1'b1;
          close_bus.slot  <= SLOT_W'(close_pending_slot);
          close_bus.epoch <= '0;
          close_bus.count <= (GIDX_W + 1)'(close_pending_count);
          close_bus.cov <= (GIDX_W + 1)'(cov_of_slot.exists(close_pending_slot)
              ? cov_of_slot[close_pending_slot] : 0);
          closed_count[close_pending_slot] = close_pending_count;
          close_pending = 1'b0;
          closes_sent++;

          // Send the next empty close in the cycle after when the spacing is one cycle
          if (close_space == 1 && empty_closes.size() != 0 && empty_close_after[0] == next_granule
              && !empty_close_wait[0]) begin
            close_pending = 1'b1;
            close_gap = 0;
            close_pending_slot = empty_closes.pop_front();
            close_pending_count = 0;
            void'(empty_close_after.pop_front());
            void'(empty_close_wait.pop_front());
          end
        end
      end else if (empty_closes.size() != 0 && empty_close_after[0] == next_granule
                   && empty_close_wait[0] && delivered != next_granule) begin
        // Hold the pause until the Gram unit has taken every granule before it
      end else if (empty_closes.size() != 0 && empty_close_after[0] == next_granule) begin
        close_pending = 1'b1;
        close_gap = (close_space > 1) ? close_space - 2 : rand_range(0, 3);
        close_pending_slot = empty_closes.pop_front();
        close_pending_count = 0;
        void'(empty_close_after.pop_front());
        void'(empty_close_wait.pop_front());
      end else if (push_gap > 0) begin
        push_gap--;
      end else if (next_granule < granules.size() && store.size() < 2) begin
        // Accept the next granule, back to back or after a gap
        granule_t g;
        g = granules[next_granule];
        store.push_back(g);
        next_granule++;
        push_gap = (rand32() % 3 == 0 && !RATE) ? rand_range(1, 60) : 0;
        // Now and then send the close once the unit has taken the slot's granules
        if (g.close_after) begin
          close_pending = 1'b1;
          close_gap = (rand32() % 4 == 0 && !RATE && STRIDE == 0) ? rand_range(4, 120)
              : rand_range(0, 3);
          close_pending_slot = g.intake;
          close_pending_count = g.close_count;
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // Inverter model: commit the groups in list order into free ring slots, each once the
  // intakes of the slots before its own have closed

  int next_entry = 0;
  int hold_entry = -1;
  int hold_until = 0;
  int hold_closes = 0;
  int committed = 0;
  int released = 0;
  int ring_fifo[$];
  int commit_gap = 0;
  int write_col = -1;
  int write_entry;
  int write_ring;

  // Check every release against the rules before the bench frees the slot
  task automatic check_release();
    entry_t e;
    bit drained;
    bit passed_by;
    if (ring_fifo.size() == 0) begin
      check(0, "release of an empty ring");
      return;
    end
    e = entries[ring_fifo.pop_front()];
    drained = closed_count.exists(e.slot) && taken_of_slot.exists(e.slot) &&
        (taken_of_slot[e.slot] == closed_count[e.slot]);
    drained = drained || (closed_count.exists(e.slot) && closed_count[e.slot] == 0);
    passed_by = 1'b0;
    for (int i = 0; i < next_granule; i++) begin
      granule_t g;
      g = granules[i];
      if (g.intake == e.slot && int'(g.hdr.cov_pos) > e.pos) begin
        passed_by = passed_by || (i < next_granule - store.size()) || (i == next_granule
            - store.size() && g.hdr.irc);
      end
    end
    check(drained || passed_by, $sformatf(
          "slot %0d group %0d released with no later granule taken and no drained close",
          e.slot,
          e.pos
          ));
    released++;
  endtask

  always @(posedge clk) begin
    qring_bus.wr_en  <= 1'b0;
    qring_bus.commit <= 1'b0;
    if (rst_n) begin
      if (qring_bus.rel) begin
        check_release();
      end
      if (write_col >= 0) begin
        // Write one column, with lanes below the diagonal left as noise
        entry_t e;
        e = entries[write_entry];
        qring_bus.wr_en   <= 1'b1;
        qring_bus.wr_slot <= 2'(write_ring);
        qring_bus.wr_col  <= COL_W'(write_col);
        for (int i = 0; i < NANT; i++) begin
          logic [23:0] re;
          logic [23:0] im;
          re = 24'(e.q[2*(32*i+write_col)]);
          im = 24'(e.q[2*(32*i+write_col)+1]);
          qring_bus.wr_data[i] <= (i <= write_col) ? {im, re} : 48'(rand32());
        end
        if (write_col == NANT - 1) begin
          write_col = -1;
          if (rand32() % 2 == 0) begin
            commit_entry(write_entry, write_ring);
          end else begin
            commit_gap = -1;
          end
        end else begin
          write_col++;
        end
      end else if (commit_gap == -1) begin
        commit_entry(write_entry, write_ring);
        commit_gap = 0;
      end else if (commit_gap > 0) begin
        commit_gap--;
      end else if (next_entry < entries.size() && committed - released < QRING_DEPTH
                   && !(next_entry == hold_entry && (delivered < hold_until
                   || closes_sent < hold_closes))
                   && (closes_sent == closes_listed
                   || listed_closes[closes_sent] >= entries[next_entry].slot)) begin
        write_entry = next_entry;
        write_ring  = committed % QRING_DEPTH;
        next_entry++;
        if (entries[write_entry].missing) begin
          commit_entry(write_entry, write_ring);
        end else begin
          write_col = 0;
        end
      end
    end
  end

  task automatic commit_entry(int index, int ring);
    entry_t e;
    e = entries[index];
    qring_bus.commit <= 1'b1;
    qring_bus.wr_slot <= 2'(ring);
    qring_bus.hdr <= '{
        slot: SLOT_W'(e.slot),
        epoch: EPOCH_W'((e.slot % 256) % 3),
        cov_pos: GIDX_W'(e.pos),
        missing: e.missing,
        singular: e.singular,
        qexp: QEXP_W'(e.qexp)
    };
    ring_fifo.push_back(index);
    committed++;
    commit_gap = (rand32() % 4 == 0 && !RATE) ? rand_range(1, 200) : 0;
  endtask

  // ---------------------------------------------------------------------
  // Gram unit model: random column reads of the head, then a take

  // Gram unit read cycles of a full-rate granule, the upper triangle of NLAYER layers
  localparam int GRAM_READS = NLAYER * (NLAYER + 1) / 2;

  longint cycle = 0;
  longint last_irc_take = 0;
  longint take_gap_max = 0;
  int last_irc_slot = -1;
  int same_slot_takes = 0;
  int take_gaps = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  int delivered = 0;
  int hold_slot = -1;
  int hold_from = 0;
  int reading = 0;
  int read_count;
  int cooldown = 0;
  granule_t head;
  logic [LIDX_W-1:0] pend_a[2];
  logic [LIDX_W-1:0] pend_b[2];
  bit pend_valid[2];

  function automatic logic [NANT-1:0][CPLX_W-1:0] column_of(
      input logic [NANT-1:0][NLAYER-1:0][CPLX_W-1:0] m, input int layer);
    logic [NANT-1:0][CPLX_W-1:0] col;
    for (int ant = 0; ant < NANT; ant++) begin
      col[ant] = (layer < NLAYER) ? m[ant][layer] : '0;
    end
    return col;
  endfunction

  always @(posedge clk) begin
    gram_bus.take <= 1'b0;
    if (rst_n) begin
      // Compare the data of the read two edges back
      if (pend_valid[1]) begin
        check(gram_bus.col_a == column_of(head.hn, int'(pend_a[1])), $sformatf(
              "%s: Hn column %0d", head.name, pend_a[1]));
        check(gram_bus.col_b == column_of(head.hdr.irc ? head.bm : head.hn, int'(pend_b[1])),
              $sformatf("%s: %s column %0d", head.name, head.hdr.irc ? "Bm" : "Hn", pend_b[1]));
      end
      pend_valid[1] = pend_valid[0];
      pend_a[1] = pend_a[0];
      pend_b[1] = pend_b[0];
      pend_valid[0] = 1'b0;

      if (cooldown > 0) begin
        cooldown--;
      end else if (reading == 0 && gram_bus.valid
                   && !(granules[delivered].intake == hold_slot && delivered >= hold_from
                   && committed == 0)) begin
        dn_gran_hdr_t want;
        head = granules[delivered];
        want = head.hdr;
        check(gram_bus.hdr == want, $sformatf(
              "%s: header irc %0d missing %0d singular %0d uexp %0d, expected %0d %0d %0d %0d",
              head.name,
              gram_bus.hdr.irc,
              gram_bus.hdr.cov_missing,
              gram_bus.hdr.cov_singular,
              $signed(
                  gram_bus.hdr.uexp
              ),
              want.irc,
              want.cov_missing,
              want.cov_singular,
              $signed(
                  want.uexp
              )
              ));
        reading = 1;
        read_count = RATE ? GRAM_READS : NLAYER + rand_range(0, 12);
      end
      if (reading != 0 && cooldown == 0) begin
        if (rand32() % 5 != 0 || RATE) begin
          int a;
          int b;
          a = (read_count > NLAYER) ? rand_range(0, NLAYER - 1) : NLAYER - read_count;
          b = (read_count > NLAYER) ? rand_range(0, NLAYER - 1) : read_count - 1;
          gram_bus.col_a_idx <= LIDX_W'(a);
          gram_bus.col_b_idx <= LIDX_W'(b);
          pend_a[0] = LIDX_W'(a);
          pend_b[0] = LIDX_W'(b);
          pend_valid[0] = 1'b1;
          read_count--;
          if (read_count == 0) begin
            gram_bus.take <= 1'b1;
            reading = 0;
            delivered++;
            cooldown = 1 + ((rand32() % 4 == 0 && !RATE) ? rand_range(1, 30) : 0);
            if (head.hdr.irc) begin
              if (last_irc_slot == int'(head.hdr.slot) && same_slot_takes > 1) begin
                take_gap_max = (cycle - last_irc_take > take_gap_max) ? cycle - last_irc_take
                    : take_gap_max;
                take_gaps++;
              end
              same_slot_takes = (last_irc_slot == int'(head.hdr.slot)) ? same_slot_takes + 1 : 1;
              last_irc_slot   = int'(head.hdr.slot);
              last_irc_take   = cycle;
            end
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // Block shift of each IRC granule, taken where its normalization starts

  int norm_granule = 0;

  always @(posedge clk) begin
    if (rst_n && u_dut.u_out.norm_start) begin
      while (norm_granule < granules.size() && !granules[norm_granule].hdr.irc) begin
        norm_granule++;
      end
      if (norm_granule >= granules.size()) begin
        check(0, "normalization with no IRC granule outstanding");
      end else begin
        check(int'(u_dut.u_out.sb_calc) == granules[norm_granule].sb, $sformatf(
              "%s: sb %0d, model %0d",
              granules[norm_granule].name,
              u_dut.u_out.sb_calc,
              granules[norm_granule].sb
              ));
        norm_granule++;
      end
    end
  end

  // ---------------------------------------------------------------------
  // H store model: whitened beats of IRC granules in order

  int beat_granule = 0;
  int beat_next = 0;
  int beats_seen = 0;

  always @(posedge clk) begin
    hstore_bus.b_wr_ready <= (rand32() % 4 != 0) || RATE;
    if (rst_n && hstore_bus.b_wr_en && hstore_bus.b_wr_ready) begin
      logic [BEAT_LANES-1:0][CPLX_W-1:0] want;
      granule_t g;
      while (beat_granule < granules.size() && !granules[beat_granule].hdr.irc) begin
        beat_granule++;
      end
      if (beat_granule >= granules.size()) begin
        check(0, "H store beat with no IRC granule outstanding");
      end else begin
        g = granules[beat_granule];
        for (int lane = 0; lane < BEAT_LANES; lane++) begin
          int e;
          e = beat_next * BEAT_LANES + lane;
          want[lane] = g.bm[e/NLAYER][e%NLAYER];
        end
        check(int'(hstore_bus.b_wr_slot) == g.hs_slot && int'(hstore_bus.b_wr_beat) == beat_next,
              $sformatf(
              "%s: beat to slot %0d beat %0d, expected %0d %0d",
              g.name,
              hstore_bus.b_wr_slot,
              hstore_bus.b_wr_beat,
              g.hs_slot,
              beat_next
              ));
        check(hstore_bus.b_wr_data == want, $sformatf("%s: B beat %0d data", g.name, beat_next));
        beats_seen++;
        beat_next++;
        if (beat_next == BEATS) begin
          beat_next = 0;
          beat_granule++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // Forget every granule, group and close, as the weight-path reset does

  task automatic reset_models();
    entries.delete();
    granules.delete();
    entry_index.delete();
    empty_closes.delete();
    empty_close_after.delete();
    empty_close_wait.delete();
    store.delete();
    taken_of_slot.delete();
    closed_count.delete();
    ring_fifo.delete();
    hs_count = 0;
    next_granule = 0;
    push_gap = 0;
    close_gap = 0;
    close_pending = 1'b0;
    closes_sent = 0;
    closes_listed = 0;
    listed_closes.delete();
    next_entry = 0;
    hold_entry = -1;
    hold_until = 0;
    hold_closes = 0;
    close_space = 0;
    cov_of_slot.delete();
    committed = 0;
    released = 0;
    commit_gap = 0;
    write_col = -1;
    delivered = 0;
    hold_slot = -1;
    hold_from = 0;
    reading = 0;
    cooldown = 0;
    pend_valid[0] = 1'b0;
    pend_valid[1] = 1'b0;
    last_irc_slot = -1;
    take_gaps = 0;
    take_gap_max = 0;
    beat_granule = 0;
    norm_granule = 0;
    beat_next = 0;
    beats_seen = 0;
  endtask

  function automatic int count_irc();
    int total;
    total = 0;
    foreach (granules[i]) begin
      if (granules[i].hdr.irc) begin
        total++;
      end
    end
    return total;
  endfunction

  // ---------------------------------------------------------------------
  // Run

  int irc_count;
  int stop_after;

  // Run two slot-number wraps from a reset and check that each slot keeps its own granules
  // and groups
  task automatic run_wrap(bit irc);
    int limit;
    bit finished;
    string kind;
    kind = irc ? string'("IRC") : string'("MMSE");
    rst_n <= 1'b0;
    @(posedge clk);
    reset_models();
    build_wrap(4, irc);
    build_wrap(4 + 260, irc);
    irc_count = count_irc();
    $display("[%0dx%0d, %0d MACs] %s wrap run: %0d closes, %0d groups, %0d granules", NANT,
             NLAYER, WHT_MACS, kind, closes_listed, entries.size(),
             granules.size());
    rst_n <= 1'b1;

    // Give up after a bound well above the run's length, so a stalled close queue fails here
    limit = 50 * closes_listed + 2000 * granules.size();
    finished = 1'b0;
    for (int c = 0; c < limit && !finished; c++) begin
      @(posedge clk);
      finished = delivered == granules.size() && beats_seen == irc_count * BEATS
          && closes_sent == closes_listed && next_entry == entries.size() && write_col < 0
          && commit_gap <= 0 && released == committed;
    end
    repeat (20) @(posedge clk);
    check(finished, $sformatf(
          "%s wrap run stalled: %0d of %0d granules, %0d of %0d closes, %0d of %0d groups released",
          kind,
          delivered,
          granules.size(),
          closes_sent,
          closes_listed,
          released,
          entries.size()
          ));
    check(released == entries.size(), $sformatf(
          "%s wrap run: %0d of %0d groups released", kind, released, entries.size()
          ));
    check(u_dut.close_used == '0, $sformatf(
          "%s wrap run: %0d closes left in the queue", kind, u_dut.close_used));
    $display("[%0dx%0d, %0d MACs] %s wrap run: %0d granules and %0d beats compared", NANT,
             NLAYER, WHT_MACS, kind, delivered, beats_seen);
  endtask

  // List slot 0 with two groups and two IRC granules of the first, then slots 127 and 254 with
  // two MMSE granules each, and slot 381 (number 125) with four groups of one IRC granule each.
  // The second group of slot 0 has no granule, so its slot's close can drain before it is
  // committed.
  task automatic build_held();
    make_entry(0, 0, 1'b0);
    make_entry(0, 1, 1'b0);
    for (int gidx = 0; gidx < 2; gidx++) begin
      make_granule(0, gidx, 0, 1'b1, $sformatf("slot 0 granule %0d (group 0)", gidx));
    end
    granules[granules.size()-1].close_after = 1'b1;
    granules[granules.size()-1].close_count = 2;
    list_close(0);
    for (int slot = 127; slot <= 254; slot += 127) begin
      for (int gidx = 0; gidx < 2; gidx++) begin
        make_granule(slot, gidx, 0, 1'b0, $sformatf("slot %0d granule %0d (MMSE)", slot, gidx));
      end
      granules[granules.size()-1].close_after = 1'b1;
      granules[granules.size()-1].close_count = 2;
      list_close(slot);
    end
    for (int pos = 0; pos < 4; pos++) begin
      make_entry(381, pos, 1'b0);
    end
    for (int gidx = 0; gidx < 4; gidx++) begin
      make_granule(381, gidx, gidx, 1'b1, $sformatf("slot 381 (number 125) granule %0d (group %0d)",
                                                    gidx, gidx));
    end
    granules[granules.size()-1].close_after = 1'b1;
    granules[granules.size()-1].close_count = 4;
    list_close(381);
  endtask

  // List slot 0 with the three entries of one IRC allocation and no granule, the empty slots 127
  // and 254, and slot 257 (number 1) with the three entries and two granules of each group
  task automatic build_skip();
    for (int pos = 0; pos < 3; pos++) begin
      make_entry(0, pos, 1'b0);
    end
    empty_closes.push_back(0);
    empty_close_after.push_back(0);
    empty_close_wait.push_back(1'b0);
    list_close(0);
    for (int slot = 127; slot <= 254; slot += 127) begin
      empty_closes.push_back(slot);
      empty_close_after.push_back(0);
      empty_close_wait.push_back(1'b0);
      list_close(slot);
    end
    for (int pos = 0; pos < 3; pos++) begin
      make_entry(257, pos, 1'b0);
    end
    for (int gidx = 0; gidx < 6; gidx++) begin
      make_granule(257, gidx, gidx / 2, 1'b1, $sformatf(
                   "slot 257 (number 1) granule %0d (group %0d)", gidx, gidx / 2));
    end
    granules[granules.size()-1].close_after = 1'b1;
    granules[granules.size()-1].close_count = 6;
    list_close(257);
  endtask

  // List slot 0 with one IRC group and both its granules, then the empty slots 1 to 8
  task automatic build_burst();
    make_entry(0, 0, 1'b0);
    for (int gidx = 0; gidx < 2; gidx++) begin
      make_granule(0, gidx, 0, 1'b1, $sformatf("slot 0 granule %0d (group 0)", gidx));
    end
    granules[granules.size()-1].close_after = 1'b1;
    granules[granules.size()-1].close_count = 2;
    list_close(0);
    for (int slot = 1; slot <= 8; slot++) begin
      empty_closes.push_back(slot);
      empty_close_after.push_back(granules.size());
      empty_close_wait.push_back(1'b0);
      list_close(slot);
    end
  endtask

  // List slot 0 with one IRC group and both its granules, slot 127 with two accepted entries and
  // no granule, slot 254 with one, and slot 257 (number 1) with two IRC groups of two granules
  task automatic build_fold();
    make_entry(0, 0, 1'b0);
    for (int gidx = 0; gidx < 2; gidx++) begin
      make_granule(0, gidx, 0, 1'b1, $sformatf("slot 0 granule %0d (group 0)", gidx));
    end
    granules[granules.size()-1].close_after = 1'b1;
    granules[granules.size()-1].close_count = 2;
    list_close(0);
    make_entry(127, 0, 1'b0);
    make_entry(127, 1, 1'b1);
    make_entry(254, 0, 1'b0);
    for (int slot = 127; slot <= 254; slot += 127) begin
      empty_closes.push_back(slot);
      empty_close_after.push_back(granules.size());
      empty_close_wait.push_back(1'b0);
      list_close(slot);
    end
    build_whole_slot(257, 1'b1);
  endtask

  // In the release run, hold slot 127's granules in the store until the inverter has committed
  // a group of slot 254, as a slow weight path behind the whitening unit would. The last drained
  // close is then slot 0's, 2 numbers after slot 254 modulo 256, and no group of slot 254 may be
  // released before its granules have used it. In the held run, hold the commit of the second
  // group of slot 0 until the Gram unit has taken every granule of slots 127 and 254, as a slow
  // inverter would. That group must then be released at the ring head, because its slot has
  // drained, so that the four groups of slot 381 can pass the ring. In the taken run, hold slot
  // 0's last two granules in the store until a group of slot 256 is committed. The last taken
  // granule then carries the number and a later list position of that group, which must still
  // not be released. In the skip run, hold slot 0's groups until the closes of slots 0, 127 and
  // 254 have been sent, and they must still be released ahead of slot 257's. In the burst runs,
  // hold slot 0's group until every close has been sent, 20 cycles or one cycle apart, so that
  // eight empty closes come while slot 0's granules wait for it. In the fold run, hold slot 0's
  // group until the closes of slots 127 and 254 have been sent behind its own, so that their
  // groups are committed after closes that have no granule and wait behind slot 0's.
  task automatic run_stride();
    int limit;
    bit finished;
    rst_n <= 1'b0;
    @(posedge clk);
    reset_models();
    if (STRIDE == 1) begin
      build_stride();
      hold_slot = 127;
    end else if (STRIDE == 3) begin
      build_taken();
      hold_slot = 0;
      hold_from = 1;
    end else if (STRIDE == 4) begin
      build_skip();
      hold_entry = 0;
      hold_closes = 3;
    end else if (STRIDE == 5 || STRIDE == 6) begin
      build_burst();
      hold_entry = 0;
      hold_closes = closes_listed;
      close_space = (STRIDE == 5) ? 20 : 1;
    end else if (STRIDE == 7) begin
      build_fold();
      hold_entry = 0;
      hold_closes = 3;
    end else begin
      build_held();
      hold_entry = 1;
      hold_until = 6;
    end
    irc_count = count_irc();
    $display("[%0dx%0d, %0d MACs] stride run: %0d closes, %0d groups, %0d granules", NANT, NLAYER,
             WHT_MACS, closes_listed, entries.size(), granules.size());
    rst_n <= 1'b1;

    // Give up well after a passing run would end, so a granule that waits for a released
    // group fails here
    limit = 20000;
    finished = 1'b0;
    for (int c = 0; c < limit && !finished; c++) begin
      @(posedge clk);
      finished = delivered == granules.size() && beats_seen == irc_count * BEATS
          && closes_sent == closes_listed && next_entry == entries.size() && write_col < 0
          && commit_gap <= 0 && released == committed;
    end
    repeat (20) @(posedge clk);
    check(finished, $sformatf(
          "stride run stalled: %0d of %0d granules, %0d of %0d closes, %0d of %0d groups released",
          delivered,
          granules.size(),
          closes_sent,
          closes_listed,
          released,
          entries.size()
          ));
    check(released == entries.size(), $sformatf(
          "stride run: %0d of %0d groups released", released, entries.size()));
    check(u_dut.close_used == '0, $sformatf(
          "stride run: %0d closes left in the queue", u_dut.close_used));
    $display("[%0dx%0d, %0d MACs] stride run: %0d granules and %0d beats compared", NANT, NLAYER,
             WHT_MACS, delivered, beats_seen);
  endtask

  // Reset run, main list and slot-number wraps
  task automatic run_main();
    // Run a first list and reset the unit in mid-traffic
    build_slots(16, (SLOTS + 1) / 2);
    stop_after = granules.size() / 2;
    $display("[%0dx%0d, %0d MACs] reset run: %0d groups, %0d granules (%0d IRC), reset after %0d",
             NANT, NLAYER, WHT_MACS, entries.size(), granules.size(), count_irc(), stop_after);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    wait (delivered >= stop_after);
    repeat (rand_range(0, 40)) @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    reset_models();

    // Run the main list from the reset
    build_slots(100, SLOTS);
    irc_count = count_irc();
    $display("[%0dx%0d, %0d MACs] %0d slots, %0d groups, %0d granules (%0d IRC)", NANT, NLAYER,
             WHT_MACS, SLOTS, entries.size(), granules.size(), irc_count);
    rst_n <= 1'b1;
    @(posedge clk);
    check(!gram_bus.valid && !hstore_bus.b_wr_en && !qring_bus.rel && !hin_bus.take,
          "output in the cycle after the reset");

    // Wait for every granule, beat, close and release
    wait (delivered == granules.size() && beats_seen == irc_count * BEATS
          && closes_sent == closes_listed && next_entry == entries.size() && write_col < 0
          && commit_gap <= 0 && released == committed);
    repeat (20) @(posedge clk);
    check(released == entries.size(), $sformatf(
          "%0d of %0d groups released", released, entries.size()));
    check(!gram_bus.valid && !hstore_bus.b_wr_en, "output after the last granule");
    check(u_dut.u_wht_chk.latencies_timed > 0, "no IRC granule timed against wht_latency");
    check(u_dut.u_wht_chk.intervals_met > 0, "no MAC pass at exactly wht_interval");

    // At full rate the Gram unit's reads or the MAC pass set the pace, not the output buffers
    if (RATE) begin
      int pace;
      pace = (GRAM_READS + 1 > wht_interval(NANT, NLAYER, WHT_MACS)) ? GRAM_READS + 1 :
          wht_interval(NANT, NLAYER, WHT_MACS);
      $display(
          "[%0dx%0d, %0d MACs] full rate: %0d IRC takes within slots, at most %0d cycles apart",
          NANT, NLAYER, WHT_MACS, take_gaps, take_gap_max);
      check(
          take_gaps > 0 && take_gap_max <= longint'(pace), $sformatf(
          "IRC takes up to %0d cycles apart at full rate, expected at most %0d", take_gap_max, pace
          ));
    end
    $display("[%0dx%0d, %0d MACs] %0d granules and %0d beats compared, %0d releases checked", NANT,
             NLAYER, WHT_MACS, delivered, beats_seen, released);

    // Bring slot numbers round twice with IRC slots, then twice with MMSE slots
    run_wrap(1'b1);
    run_wrap(1'b0);
  endtask

  initial begin
    passed = 0;
    failed = 0;
    done = 1'b0;
    pend_valid[0] = 1'b0;
    pend_valid[1] = 1'b0;
    if (STRIDE != 0) begin
      run_stride();
    end else begin
      run_main();
    end
    done = 1'b1;
  end

endmodule
