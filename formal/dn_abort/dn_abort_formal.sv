// Abort and weight epoch proof harness

module dn_abort_formal
  import dn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic sym_strobe,
    input logic [SYM_W-1:0] sym_index,
    input logic [SLOT_W-1:0] slot_num,
    input logic pending,
    input logic abort_req,

    input logic prod_acq_req,
    input logic [SLOT_W-1:0] prod_acq_slot,
    input logic [EPOCH_W-1:0] prod_acq_epoch,
    input logic prod_rel,
    input logic prod_wr_en,
    input logic prod_meta_en,
    input logic [1:0] prod_gidx,
    input logic cons_acq_req,
    input logic cons_acq_bank,
    input logic cons_rel,
    input logic cons_rel_bank,
    input logic cons_rd_en,
    input logic cons_rd_bank,
    input logic [1:0] cons_rd_gidx
);

  localparam int NANT = 2;
  localparam int NLAYER = 2;
  localparam int NRB_MAX = 3;
  localparam int EQ_ANT_PER_CYCLE = 2;

  logic [EPOCH_W-1:0] active_epoch;
  logic prod_rst_n;

  dn_cfg_if cfg_bus ();
  dn_commit_if commit_bus ();
  dn_stat_if stat_bus ();
  dn_abort_if abort_bus ();

  dn_wbank_wr_if #(
      .NANT(NANT),
      .NLAYER(NLAYER),
      .EQ_ANT_PER_CYCLE(EQ_ANT_PER_CYCLE)
  ) wr_bus ();

  dn_bank_if #(
      .NANT(NANT),
      .NLAYER(NLAYER),
      .EQ_ANT_PER_CYCLE(EQ_ANT_PER_CYCLE)
  ) bank_bus ();

  // The producer is held in reset in the abort start cycle, as the filter is in the block
  assign prod_rst_n = rst_n && !abort_bus.start;

  // Drive the free inputs onto the links
  always_comb begin
    cfg_bus.active = '0;
    cfg_bus.previous = '0;
    cfg_bus.active_drv = '0;
    cfg_bus.previous_drv = '0;
    cfg_bus.intake_lead = '0;
    commit_bus.pending = pending;
    abort_bus.req = abort_req;
    wr_bus.acq_req = prod_rst_n && prod_acq_req;
    wr_bus.acq_slot = prod_acq_slot;
    wr_bus.acq_epoch = prod_acq_epoch;
    wr_bus.rel = prod_rst_n && prod_rel;
    wr_bus.wr_en = prod_rst_n && prod_wr_en;
    wr_bus.wr_gidx = GIDX_W'(prod_gidx);
    wr_bus.wr_word = '0;
    wr_bus.wr_wgt = '0;
    wr_bus.meta_en = prod_rst_n && prod_meta_en;
    wr_bus.meta_gidx = GIDX_W'(prod_gidx);
    wr_bus.meta_wexp = '0;
    wr_bus.meta_sinr = '0;
    wr_bus.meta_flags = '0;
    bank_bus.acq_req = cons_acq_req;
    bank_bus.acq_bank = cons_acq_bank;
    bank_bus.rel = cons_rel;
    bank_bus.rel_bank = cons_rel_bank;
    bank_bus.rd_en = cons_rd_en;
    bank_bus.rd_bank = cons_rd_bank;
    bank_bus.rd_gidx = GIDX_W'(cons_rd_gidx);
    bank_bus.rd_word = '0;
  end

  dn_slot u_slot (
      .clk(clk),
      .rst_n(rst_n),
      .sym_strobe(sym_strobe),
      .sym_index(sym_index),
      .slot_num(slot_num),
      .active_epoch(active_epoch),
      .cfg_bus(cfg_bus.slot),
      .commit_bus(commit_bus.slot),
      .abort_bus(abort_bus.slot)
  );

  dn_wbank #(
      .NANT(NANT),
      .NLAYER(NLAYER),
      .NRB_MAX(NRB_MAX),
      .EQ_ANT_PER_CYCLE(EQ_ANT_PER_CYCLE)
  ) u_wbank (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_bus(cfg_bus.user),
      .wbank_wr_bus(wr_bus.bank),
      .bank_bus(bank_bus.bank),
      .stat_bus(stat_bus.wbank),
      .abort_bus(abort_bus.wbank)
  );

  // History registers
  logic started_q = 1'b0;
  logic prev_rst_n;
  logic prev_req;
  logic prev_start;
  logic prev_boundary;
  logic prev_apply;
  logic prev_cur_valid;
  logic prev_cur_aborted;
  logic prev_prev_aborted;
  logic [EPOCH_W-1:0] prev_epoch;
  logic [1:0] stale;
  logic [1:0] usable;
  logic [1:0] holding;
  logic boundary;

  assign boundary = sym_strobe && (sym_index == '0);

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      holding[b] = (bank_bus.state[b] == BANK_WRITE) || (bank_bus.state[b] == BANK_READY);
      usable[b] = ((bank_bus.state[b] == BANK_READY) || (bank_bus.state[b] == BANK_READ))
          && !bank_bus.expired[b];
    end
  end

  // Mark the banks that hold weights when an abort starts, until they are free again
  always_ff @(posedge clk) begin
    for (int b = 0; b < 2; b++) begin
      if (!rst_n || bank_bus.state[b] == BANK_FREE) begin
        stale[b] <= 1'b0;
      end
      if (rst_n && abort_bus.start && bank_bus.state[b] != BANK_FREE) begin
        stale[b] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    prev_rst_n <= rst_n;
    prev_req <= abort_req;
    prev_start <= abort_bus.start;
    prev_boundary <= boundary;
    prev_apply <= commit_bus.apply;
    prev_cur_valid <= cfg_bus.cur.valid;
    prev_cur_aborted <= abort_bus.cur_aborted;
    prev_prev_aborted <= abort_bus.prev_aborted;
    prev_epoch <= active_epoch;
  end

  // Start in reset, and hold off a second request while one is in progress
  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      // An abort moves no epoch
      assert (!prev_rst_n || active_epoch == (prev_apply ? EPOCH_W'(prev_epoch + 1'b1) : prev_epoch));

      // The slot that starts in a boundary cycle is never aborted then
      assert (!prev_rst_n || !prev_boundary || !abort_bus.cur_aborted);

      // A request ends the contexts held in its cycle
      assert (!prev_rst_n || !prev_req || prev_boundary || (abort_bus.cur_aborted == prev_cur_valid));
      assert (!prev_rst_n || !prev_req || !prev_boundary || abort_bus.prev_aborted || !prev_cur_valid);

      // An aborted context stays aborted until it leaves
      assert (!prev_rst_n || !prev_cur_aborted || prev_boundary || abort_bus.cur_aborted);
      assert (!prev_rst_n || !prev_cur_aborted || !prev_boundary || abort_bus.prev_aborted);

      // After an abort no bank holds weights for the producer or the consumer to hand out
      assert (!prev_rst_n || !prev_start || !holding[0]);
      assert (!prev_rst_n || !prev_start || !holding[1]);

      // Weights from before an abort are never granted or matched to an RE after it
      for (int b = 0; b < 2; b++) begin
        assert (!stale[b] || !(bank_bus.acq_gnt && cons_acq_bank == 1'(b)));
        assert (!stale[b] || !usable[b]);
        assert (!stale[b] || bank_bus.state[b] != BANK_WRITE);
      end

      // Reachability
      cover (prev_start && stale[0] && bank_bus.state[0] == BANK_READ);
      cover (prev_start && bank_bus.state[1] == BANK_FREE && prev_prev_aborted);
      cover (abort_bus.start && abort_bus.prev_aborted && !abort_bus.cur_aborted);
    end
  end

endmodule
