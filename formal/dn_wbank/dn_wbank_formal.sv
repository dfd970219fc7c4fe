// Weight bank formal harness

module dn_wbank_formal
  import dn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic boundary,
    input logic [SLOT_W-1:0] cur_slot,
    input logic prod_acq_req,
    input logic [SLOT_W-1:0] prod_acq_slot,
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

  dn_cfg_if cfg_bus ();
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

  // Drive the free inputs onto the links
  always_comb begin
    cfg_bus.active = '0;
    cfg_bus.previous = '0;
    cfg_bus.active_drv = '0;
    cfg_bus.previous_drv = '0;
    cfg_bus.intake_lead = '0;
    cfg_bus.cur.valid = 1'b1;
    cfg_bus.cur.slot = cur_slot;
    cfg_bus.cur.epoch = '0;
    cfg_bus.prev = '0;
    cfg_bus.boundary = boundary;
    wr_bus.acq_req = prod_acq_req;
    wr_bus.acq_slot = prod_acq_slot;
    wr_bus.acq_epoch = prod_acq_slot[EPOCH_W-1:0];
    wr_bus.rel = prod_rel;
    wr_bus.wr_en = prod_wr_en;
    wr_bus.wr_gidx = GIDX_W'(prod_gidx);
    wr_bus.wr_word = '0;
    wr_bus.wr_wgt = '0;
    wr_bus.meta_en = prod_meta_en;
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
    abort_bus.start = 1'b0;
  end

  dn_wbank #(
      .NANT(NANT),
      .NLAYER(NLAYER),
      .NRB_MAX(NRB_MAX),
      .EQ_ANT_PER_CYCLE(EQ_ANT_PER_CYCLE)
  ) u_dut (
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
  logic [SLOT_W-1:0] slot_seen_q;
  logic [1:0] expire_due_q;
  logic [1:0] cons_gnt_q;
  logic [1:0][SLOT_W-1:0] age;
  logic [1:0] holding;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      age[b] = cur_slot - bank_bus.slot[b];
      holding[b] = (bank_bus.state[b] == BANK_WRITE) || (bank_bus.state[b] == BANK_READY);
    end
  end

  always_ff @(posedge clk) begin
    started_q   <= 1'b1;
    slot_seen_q <= cur_slot;
    for (int b = 0; b < 2; b++) begin
      expire_due_q[b] <= rst_n && boundary && (age[b] > 8'd1) && holding[b];
      cons_gnt_q[b]   <= rst_n && bank_bus.acq_gnt && (cons_acq_bank == 1'(b));
    end
  end

  // Start in reset, and let the slot number move only at a boundary
  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
    if (started_q && !boundary) begin
      assume (cur_slot == slot_seen_q);
    end
  end

  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      // Exclusive ownership
      assert (!((bank_bus.state[0] == BANK_WRITE) && (bank_bus.state[1] == BANK_WRITE)));
      assert (!(wr_bus.acq_gnt && (bank_bus.state[wr_bus.acq_bank] != BANK_FREE)));
      assert (!(bank_bus.acq_gnt && (bank_bus.state[cons_acq_bank] != BANK_READY)));
      for (int b = 0; b < 2; b++) begin
        // READY or WRITE bank of slot s is FREE after boundary s+2
        assert (!expire_due_q[b] || (bank_bus.state[b] == BANK_FREE));
        assert (!(holding[b] && !boundary && (age[b] > 8'd1)));
        // An expired bank is never granted
        assert (!(bank_bus.acq_gnt && (cons_acq_bank == 1'(b)) && bank_bus.expired[b]));
        assert (!(cons_gnt_q[b] && (bank_bus.state[b] != BANK_READ)));
        assert (!(bank_bus.expired[b] && (bank_bus.state[b] != BANK_READ)));
      end

      // Reachability of the cases above
      cover (expire_due_q[0]);
      cover (bank_bus.expired[1]);
      cover (cons_gnt_q[1] && wr_bus.acq_gnt);
    end
  end

endmodule
