// Inverter ring monitor

// Waived: the monitor keeps its state in blocking assignments because it calls
// functions on it within the same edge, and it reads only some header fields.
// verilator lint_off BLKSEQ
// verilator lint_off UNUSEDSIGNAL

module tb_inv_mon
  import dn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Input ring
    input logic                        aring_wr_en,
    input logic         [         5:0] aring_wr_slot,
    input logic         [         5:0] aring_wr_entry,
    input logic         [2*MANT_W-1:0] aring_wr_data,
    input logic                        aring_commit,
    input dn_gran_hdr_t                aring_hdr,

    // Output ring
    input logic                                    iring_rd_en,
    input logic         [       3:0]               iring_rd_blk,
    input logic         [       3:0][2*MANT_W-1:0] iring_rd_data,
    input logic signed  [BEXP_W-1:0]               iring_rd_exp,
    input logic                                    iring_rel,
    input dn_gran_hdr_t                            iring_hdr,

    // Intake closes
    input logic                                    close_valid,
    input logic         [SLOT_W-1:0]               close_slot,
    input logic         [EPOCH_W-1:0]              close_epoch,
    input logic         [GIDX_W:0]                 close_count
);

  import "DPI-C" function int dn_c_invert(
    input int layers,
    input int a24[128],
    input int unsigned det_floor,
    output int inv_blk[128],
    output int inv_bexp[16]
  );
  import "DPI-C" function real dn_c_residual(
    input int layers,
    input int a24[128],
    input int inv_blk[128],
    input int inv_bexp[16],
    input int unsigned det_floor,
    output real kappa,
    output int flags
  );

  localparam int FULL = 2 ** (MANT_W - 1) - 1;
  localparam int PAD = 2 ** (MANT_W - 2);
  localparam real KAPPA_LIMIT = 1000.0;

  typedef struct {
    dn_gran_hdr_t hdr;
    int seq;
    int intake;
    int a24[128];
    int blk[128];
    int bexp[16];
    bit read[16];
    int want_blk[128];
    int want_bexp[16];
  } granule_t;

  // Ring slots as the Gram unit writes them
  logic [2*MANT_W-1:0] entry_data[64][64];
  bit entry_written[64][64];

  // Granules between the two rings in commit order. The output ring releases its head only, so
  // each read or release belongs to the oldest granule here. Slot numbers can come round within
  // three boundaries, so a slot number never identifies a granule on its own.
  granule_t open[$];
  int commits;

  // Closes whose count is not yet reached, oldest first. A commit belongs to the oldest of them,
  // or with none queued to the intake that is still open, whose close will be the next to arrive.
  typedef struct {
    int intake;
    logic [SLOT_W-1:0] slot;
    logic [EPOCH_W-1:0] epoch;
    int count;
  } close_t;
  close_t closes[$];
  int closes_arrived;
  int taken;

  // Reads and releases whose data arrives one cycle later
  bit pending_read;
  dn_gran_hdr_t pending_hdr;
  int pending_blk;
  bit pending_release;
  dn_gran_hdr_t release_hdr;

  // Tallies
  int granules;
  int bounded;
  int flagged;
  int ill_conditioned;
  int discarded;
  real worst_ratio;

  function automatic int key_of(dn_gran_hdr_t hdr);
    return int'({hdr.slot, hdr.epoch, hdr.alloc, hdr.gidx});
  endfunction

  // Pop the closes whose counts are met
  function automatic void pop_met();
    while (closes.size() != 0 && taken >= closes[0].count) begin
      if (taken > closes[0].count) begin
        $fatal(1, "inverter monitor: %0d commits for the close of slot %0d epoch %0d, which counts %0d",
               taken, closes[0].slot, closes[0].epoch, closes[0].count);
      end
      void'(closes.pop_front());
      taken = 0;
    end
  endfunction

  // Give a commit to its intake
  function automatic int intake_of(dn_gran_hdr_t hdr);
    int intake = closes_arrived;
    if (closes.size() != 0) begin
      intake = closes[0].intake;
      if (hdr.slot != closes[0].slot || hdr.epoch != closes[0].epoch) begin
        $fatal(1, "inverter monitor: %s committed while the close of slot %0d epoch %0d has %0d of its %0d granules",
               name_of(hdr), closes[0].slot, closes[0].epoch, taken, closes[0].count);
      end
    end
    taken++;
    pop_met();
    return intake;
  endfunction

  function automatic string name_of(dn_gran_hdr_t hdr);
    return $sformatf(
        "granule slot %0d alloc %0d index %0d (%0d layers)",
        hdr.slot,
        hdr.alloc,
        hdr.gidx,
        hdr.layers
    );
  endfunction

  function automatic int psize_of(int layers);
    return (layers <= 2) ? 2 : (layers <= 4) ? 4 : 8;
  endfunction

  function automatic int re_of(logic [2*MANT_W-1:0] value);
    return int'(signed'(value[MANT_W-1:0]));
  endfunction

  function automatic int im_of(logic [2*MANT_W-1:0] value);
    return int'(signed'(value[2*MANT_W-1:MANT_W]));
  endfunction

  // Take a committed A: Hermitian, complete, padded, with its largest entry on the diagonal
  function automatic void take_matrix(int slot, dn_gran_hdr_t hdr);
    granule_t g;
    int layers = int'(hdr.layers);
    int psize = psize_of(layers);
    int code = (psize == 2) ? int'(PSIZE_2) : (psize == 4) ? int'(PSIZE_4) : int'(PSIZE_8);
    int largest = 0;
    int largest_diag = 0;
    string name = name_of(hdr);

    g.hdr = hdr;
    g.seq = commits;
    g.intake = intake_of(hdr);
    foreach (g.a24[i]) g.a24[i] = 0;
    foreach (g.blk[i]) g.blk[i] = 0;
    foreach (g.bexp[i]) g.bexp[i] = int'(BEXP_MIN);
    foreach (g.read[i]) g.read[i] = 1'b0;
    foreach (g.want_blk[i]) g.want_blk[i] = 0;
    foreach (g.want_bexp[i]) g.want_bexp[i] = int'(BEXP_MIN);

    if (layers < 1 || layers > NLAYER_LIMIT || int'(hdr.psize) != code) begin
      $fatal(1, "inverter monitor: %s committed with padded size code %0d", name, hdr.psize);
    end

    for (int i = 0; i < psize; i++) begin
      for (int j = 0; j < psize; j++) begin
        int e = 8 * i + j;
        int re, im;

        // Fill from the upper triangle or the padding
        if (i < layers && j < layers) begin
          int u = (i <= j) ? 8 * i + j : 8 * j + i;
          if (!entry_written[slot][u]) begin
            $fatal(1, "inverter monitor: %s entry (%0d, %0d) never written", name, u / 8, u % 8);
          end
          re = re_of(entry_data[slot][u]);
          im = (i <= j) ? im_of(entry_data[slot][u]) : -im_of(entry_data[slot][u]);
        end else begin
          re = (i == j) ? PAD : 0;
          im = 0;
        end

        // Check every written copy against it
        if (entry_written[slot][e] && (re_of(
                entry_data[slot][e]
            ) != re || im_of(
                entry_data[slot][e]
            ) != im)) begin
          $fatal(1, "inverter monitor: %s entry (%0d, %0d) is (%0d, %0d), expected (%0d, %0d)",
                 name, i, j, re_of(entry_data[slot][e]), im_of(entry_data[slot][e]), re, im);
        end
        if (i == j && im != 0) begin
          $fatal(1, "inverter monitor: %s diagonal entry %0d has imaginary part %0d", name, i, im);
        end

        g.a24[2*e]   = re;
        g.a24[2*e+1] = im;
        if (i < layers && j < layers) begin
          largest = (re > largest) ? re : (-re > largest) ? -re : largest;
          largest = (im > largest) ? im : (-im > largest) ? -im : largest;
          if (i == j && re > largest_diag) largest_diag = re;
        end
      end
    end

    if (largest != largest_diag || (largest != 0 && (largest < PAD || largest > FULL))) begin
      $fatal(1, "inverter monitor: %s largest entry %0d, largest diagonal %0d", name, largest,
             largest_diag);
    end

    void'(dn_c_invert(layers, g.a24, int'(hdr.det_floor), g.want_blk, g.want_bexp));
    for (int e = 0; e < 64; e++) entry_written[slot][e] = 1'b0;

    // Fail a second commit of the same granule within one intake
    foreach (open[n]) begin
      if (key_of(open[n].hdr) == key_of(hdr) && open[n].intake == g.intake) begin
        $fatal(1, "inverter monitor: %s committed again as commit %0d, within the intake of commit %0d and before its inverse was released",
               name, commits, open[n].seq);
      end
      if (key_of(open[n].hdr) == key_of(hdr)) begin
        $display("inverter monitor: %s commit %0d is of intake %0d, commit %0d of intake %0d not yet released",
                 name, commits, g.intake, open[n].seq, open[n].intake);
      end
    end
    open.push_back(g);
    commits++;
  endfunction

  // Match the ring head to the oldest committed granule
  function automatic void check_head(dn_gran_hdr_t hdr, string what);
    if (open.size() == 0) begin
      $fatal(1, "inverter monitor: %s of %s, which the inverter never received", what, name_of(hdr));
    end
    if (key_of(open[0].hdr) != key_of(hdr)) begin
      $fatal(1, "inverter monitor: %s of %s at the ring head, but the oldest granule is %s (commit %0d)",
             what, name_of(hdr), name_of(open[0].hdr), open[0].seq);
    end
  endfunction

  // Keep one block as the filter read it
  function automatic void take_block(dn_gran_hdr_t hdr, int b);
    check_head(hdr, "block read");
    for (int e = 0; e < 4; e++) begin
      int re = re_of(iring_rd_data[e]);
      int im = im_of(iring_rd_data[e]);
      if (open[0].read[b] && (open[0].blk[8*b+2*e] != re || open[0].blk[8*b+2*e+1] != im))
      begin
        $fatal(1, "inverter monitor: %s block %0d changed between reads", name_of(open[0].hdr),
               b);
      end
      open[0].blk[8*b+2*e]   = re;
      open[0].blk[8*b+2*e+1] = im;
    end
    if (open[0].read[b] && open[0].bexp[b] != int'(iring_rd_exp)) begin
      $fatal(1, "inverter monitor: %s block %0d exponent changed between reads", name_of(
             open[0].hdr), b);
    end
    open[0].bexp[b] = int'(iring_rd_exp);
    open[0].read[b] = 1'b1;

    // Compare with the model's inverse of the same A, on the entries the filter reads. Entry (1,0)
    // and the diagonal imaginary parts of a diagonal block are left open by the arithmetic.
    for (int e = 0; e < 8; e++) begin
      bit unread;
      unread = (b / 4 == b % 4) && (e == 1 || e == 4 || e == 5 || e == 7);
      if (!unread && (open[0].blk[8*b+e] != open[0].want_blk[8*b+e] ||
                      open[0].bexp[b] != open[0].want_bexp[b])) begin
        $fatal(1, "inverter monitor: %s block (%0d, %0d) read as %s, model gives %s", name_of(
               open[0].hdr), b / 4, b % 4, block_text(open[0].blk, open[0].bexp, b),
               block_text(open[0].want_blk, open[0].want_bexp, b));
      end
    end
  endfunction

  function automatic string block_text(int blk[128], int bexp[16], int b);
    return $sformatf(
        "{%0d %0d %0d %0d %0d %0d %0d %0d} exp %0d",
        blk[8*b],
        blk[8*b+1],
        blk[8*b+2],
        blk[8*b+3],
        blk[8*b+4],
        blk[8*b+5],
        blk[8*b+6],
        blk[8*b+7],
        bexp[b]
    );
  endfunction

  // Check the residual of a released inverse where the bound applies
  function automatic void finish(dn_gran_hdr_t hdr);
    granule_t g;
    string name;
    real residual, kappa, bound;
    int flags;
    int layers;

    check_head(hdr, "release");
    g = open.pop_front();
    name   = name_of(g.hdr);
    layers = int'(g.hdr.layers);

    // Count a granule released with no block read as discarded. The filter drops the granules of a
    // slot that holds no bank, such as one whose intake closes at the boundary of slot s + 2, and
    // their weights are never output. A granule read only in part still fails.
    if (g.read.sum() with (int'(item)) == 0) begin
      discarded++;
      $display("inverter monitor: %s released unread, discarded", name);
      return;
    end

    for (int r = 0; 2 * r < layers; r++) begin
      for (int c = r; 2 * c < layers; c++) begin
        if (!g.read[4*r+c]) begin
          $fatal(1, "inverter monitor: %s released with block (%0d, %0d) never read", name, r, c);
        end
      end
    end

    residual = dn_c_residual(layers, g.a24, g.blk, g.bexp, int'(g.hdr.det_floor), kappa, flags);
    granules++;
    if (flags[0]) begin
      flagged++;
      return;
    end
    if (kappa > KAPPA_LIMIT) begin
      ill_conditioned++;
      return;
    end
    bound = kappa * (2.0 ** -20);
    bounded++;
    if (residual / bound > worst_ratio) worst_ratio = residual / bound;
    if (residual > bound) begin
      $fatal(1, "inverter monitor: %s residual %e above kappa 2^-20 = %e (kappa %.1f)", name,
             residual, bound, kappa);
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      open.delete();
      closes.delete();
      closes_arrived = 0;
      taken = 0;
      commits = 0;
      foreach (entry_written[s, e]) entry_written[s][e] = 1'b0;
      pending_read = 1'b0;
      pending_release = 1'b0;
    end else begin
      // Take last cycle's read data, then its release
      if (pending_read) take_block(pending_hdr, pending_blk);
      if (pending_release) finish(release_hdr);

      pending_read = iring_rd_en;
      pending_hdr = iring_hdr;
      pending_blk = int'(iring_rd_blk);
      pending_release = iring_rel;
      release_hdr = iring_hdr;

      // Queue a close ahead of this cycle's commit
      if (close_valid) begin
        closes.push_back('{closes_arrived, close_slot, close_epoch, int'(close_count)});
        closes_arrived++;
        pop_met();
      end

      // Collect entries, then commit
      if (aring_wr_en) begin
        entry_data[aring_wr_slot][aring_wr_entry] = aring_wr_data;
        entry_written[aring_wr_slot][aring_wr_entry] = 1'b1;
      end
      if (aring_commit) take_matrix(int'(aring_wr_slot), aring_hdr);
    end
  end

  final begin
    $display(
        "inverter monitor: %0d inverses checked, residual bound on %0d (worst %.3f of kappa 2^-20), %0d near-singular, %0d above kappa 1000, %0d discarded unread, %0d left in the inverter of %0d committed",
        granules, bounded, worst_ratio, flagged, ill_conditioned, discarded, open.size(), commits);
  end

endmodule
