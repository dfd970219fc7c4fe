// Weight banks

module dn_wbank
  import dn_pkg::*;
#(
    parameter int NANT = 32,
    parameter int NLAYER = 8,
    parameter int NRB_MAX = 273,
    parameter int EQ_ANT_PER_CYCLE = 16
) (
    input logic clk,
    input logic rst_n,
    dn_cfg_if.user cfg_bus,
    dn_wbank_wr_if.bank wbank_wr_bus,
    dn_bank_if.bank bank_bus,
    dn_stat_if.wbank stat_bus,
    dn_abort_if.wbank abort_bus
);

  localparam int NBANK = 2;
  localparam int WORDS = NANT / EQ_ANT_PER_CYCLE;
  localparam int WGT_WORD_W = NLAYER * EQ_ANT_PER_CYCLE * 2 * WGT_W;
  localparam int WGT_DEPTH = NRB_MAX * WORDS;
  localparam int WGT_ADDR_W = (WGT_DEPTH > 1) ? $clog2(WGT_DEPTH) : 1;
  localparam int META_W = NLAYER * (WEXP_W + SINR_W) + FLAG_W;
  localparam int META_ADDR_W = (NRB_MAX > 1) ? $clog2(NRB_MAX) : 1;

  typedef logic [NLAYER-1:0][EQ_ANT_PER_CYCLE-1:0][2*WGT_W-1:0] wgt_word_t;

  typedef struct packed {
    logic [FLAG_W-1:0] flags;
    logic [NLAYER-1:0][SINR_W-1:0] sinr;
    logic [NLAYER-1:0][WEXP_W-1:0] wexp;
  } meta_word_t;

  // Bank state
  dn_bank_state_e [NBANK-1:0] state_q;
  dn_bank_state_e [NBANK-1:0] state_d;
  logic [NBANK-1:0][SLOT_W-1:0] slot_q;
  logic [NBANK-1:0][EPOCH_W-1:0] epoch_q;
  logic [NBANK-1:0] expired_q;
  logic [NBANK-1:0] expired_d;
  logic [NBANK-1:0][NRB_MAX-1:0] present_q;

  // Arbitration terms
  logic [NBANK-1:0][SLOT_W-1:0] slot_age;
  logic [NBANK-1:0] expire_free;
  logic [NBANK-1:0] expire_mark;
  logic [SLOT_W-1:0] acq_age;
  logic acq_stale;
  logic write_held;
  logic write_bank;
  logic free_any;
  logic free_bank;
  logic prod_gnt;
  logic prod_rel;
  logic cons_gnt;
  logic cons_rel;
  logic [NBANK-1:0] meta_we;

  // Find the free and the producer bank
  always_comb begin
    free_any   = 1'b0;
    free_bank  = 1'b0;
    write_held = 1'b0;
    write_bank = 1'b0;
    for (int b = NBANK - 1; b >= 0; b--) begin
      if (state_q[b] == BANK_FREE) begin
        free_any  = 1'b1;
        free_bank = 1'(b);
      end
      if (state_q[b] == BANK_WRITE) begin
        write_held = 1'b1;
        write_bank = 1'(b);
      end
    end
  end

  // Age each tag against the current slot. A bank expires at the first boundary whose slot is
  // neither its own nor the next one, which is boundary s+2 when slot numbers advance by one.
  always_comb begin
    for (int b = 0; b < NBANK; b++) begin
      slot_age[b] = cfg_bus.cur.slot - slot_q[b];
      expire_free[b] = cfg_bus.boundary && (slot_age[b] > SLOT_W'(1)) &&
          ((state_q[b] == BANK_WRITE) || (state_q[b] == BANK_READY));
      expire_mark[b] = cfg_bus.boundary && (slot_age[b] > SLOT_W'(1)) && (state_q[b] == BANK_READ);
    end
  end

  // An acquire for a slot already two boundaries old is refused as lost, because a bank
  // taken then would miss its own expiry and could outlive a wrap of the slot number.
  assign acq_age = cfg_bus.cur.slot - wbank_wr_bus.acq_slot;
  assign acq_stale = acq_age > SLOT_W'(1);

  // Grant and release decisions. Nothing is granted in the abort start cycle, in which the
  // producer is held in reset and every bank that is not being read is freed.
  assign prod_gnt = rst_n && !abort_bus.start && wbank_wr_bus.acq_req && !acq_stale && free_any &&
      !write_held;
  assign prod_rel = wbank_wr_bus.rel && write_held;
  assign cons_gnt = rst_n && !abort_bus.start && bank_bus.acq_req &&
      (state_q[bank_bus.acq_bank] == BANK_READY) && !expire_free[bank_bus.acq_bank];
  assign cons_rel = bank_bus.rel && (state_q[bank_bus.rel_bank] == BANK_READ);

  assign wbank_wr_bus.acq_gnt = prod_gnt;
  assign wbank_wr_bus.acq_bank = free_bank;
  assign wbank_wr_bus.lost = (write_held && expire_free[write_bank]) ||
      (rst_n && wbank_wr_bus.acq_req && acq_stale && !write_held);
  assign bank_bus.acq_gnt = cons_gnt;

  // Next state of each bank
  always_comb begin
    for (int b = 0; b < NBANK; b++) begin
      state_d[b]   = state_q[b];
      expired_d[b] = expired_q[b];
      unique case (state_q[b])
        BANK_FREE: begin
          if (prod_gnt && (free_bank == 1'(b))) begin
            state_d[b]   = BANK_WRITE;
            expired_d[b] = 1'b0;
          end
        end
        BANK_WRITE: begin
          if (expire_free[b] || abort_bus.start) begin
            state_d[b] = BANK_FREE;
          end else if (prod_rel) begin
            state_d[b] = BANK_READY;
          end
        end
        BANK_READY: begin
          if (expire_free[b] || abort_bus.start) begin
            state_d[b] = BANK_FREE;
          end else if (cons_gnt && (bank_bus.acq_bank == 1'(b))) begin
            state_d[b] = BANK_READ;
          end
        end
        BANK_READ: begin
          if (cons_rel && (bank_bus.rel_bank == 1'(b))) begin
            state_d[b]   = BANK_FREE;
            expired_d[b] = 1'b0;
          end else if (expire_mark[b] || abort_bus.start) begin
            expired_d[b] = 1'b1;
          end
        end
        default: state_d[b] = BANK_FREE;
      endcase
    end
  end

  // Register state, tags and present bits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q   <= {NBANK{BANK_FREE}};
      expired_q <= '0;
      slot_q    <= '0;
      epoch_q   <= '0;
      present_q <= '0;
    end else begin
      state_q   <= state_d;
      expired_q <= expired_d;
      for (int b = 0; b < NBANK; b++) begin
        if (prod_gnt && (free_bank == 1'(b))) begin
          slot_q[b] <= wbank_wr_bus.acq_slot;
          epoch_q[b] <= wbank_wr_bus.acq_epoch;
          present_q[b] <= '0;
        end else if (meta_we[b]) begin
          present_q[b][META_ADDR_W'(wbank_wr_bus.meta_gidx)] <= 1'b1;
        end
      end
    end
  end

  assign stat_bus.ev_bank_expired = |expire_free;

  // Publish bank status
  always_comb begin
    for (int b = 0; b < NBANK; b++) begin
      bank_bus.state[b] = state_q[b];
      bank_bus.slot[b] = slot_q[b];
      bank_bus.epoch[b] = epoch_q[b];
      bank_bus.expired[b] = expired_q[b];
    end
  end

  // Storage of both banks
  logic [WGT_ADDR_W-1:0] wgt_wr_addr;
  logic [WGT_ADDR_W-1:0] wgt_rd_addr;
  logic [NBANK-1:0] wgt_en;
  logic [NBANK-1:0] wgt_we;
  logic [NBANK-1:0] meta_en;
  wgt_word_t [NBANK-1:0] wgt_rdata;
  meta_word_t [NBANK-1:0] meta_rdata;
  meta_word_t meta_wdata;
  logic wr_in_range;
  logic meta_in_range;
  logic rd_in_range;

  assign wgt_wr_addr = WGT_ADDR_W'(wbank_wr_bus.wr_gidx) * WGT_ADDR_W'(WORDS) +
      WGT_ADDR_W'(wbank_wr_bus.wr_word);
  assign wgt_rd_addr = WGT_ADDR_W'(bank_bus.rd_gidx) * WGT_ADDR_W'(WORDS) +
      WGT_ADDR_W'(bank_bus.rd_word);
  assign meta_wdata.flags = wbank_wr_bus.meta_flags;
  assign meta_wdata.sinr = wbank_wr_bus.meta_sinr;
  assign meta_wdata.wexp = wbank_wr_bus.meta_wexp;

  // Drop accesses beyond the bank instead of letting them alias a lower granule
  assign wr_in_range = wbank_wr_bus.wr_gidx < GIDX_W'(NRB_MAX);
  assign meta_in_range = wbank_wr_bus.meta_gidx < GIDX_W'(NRB_MAX);
  assign rd_in_range = bank_bus.rd_gidx < GIDX_W'(NRB_MAX);

  // Register every RAM request, so that the RAM pins are driven straight from flops. The
  // address of a weight RAM reaches every macro of its bank, which is too much load to sit
  // behind the bank select logic. The output register moves in front of the RAMs for this,
  // so the read latency stays RD_LAT. A write lands one cycle later than it is offered, which
  // is still before any read of its bank, because the bank becomes ready only after the
  // producer's release and the consumer reads it only after its own acquire.
  logic [NBANK-1:0] wgt_en_q;
  logic [NBANK-1:0] wgt_we_q;
  logic [NBANK-1:0][WGT_ADDR_W-1:0] wgt_addr_q;
  logic [NBANK-1:0] meta_en_q;
  logic [NBANK-1:0] meta_we_q;
  logic [NBANK-1:0][META_ADDR_W-1:0] meta_addr_q;
  wgt_word_t wgt_wdata_q;
  meta_word_t meta_wdata_q;

  for (genvar b = 0; b < NBANK; b++) begin : g_bank
    // Write only into the producer bank, read for the consumer otherwise
    assign wgt_we[b] = wbank_wr_bus.wr_en && wr_in_range && (state_q[b] == BANK_WRITE);
    assign wgt_en[b] = wgt_we[b] || (bank_bus.rd_en && rd_in_range && (bank_bus.rd_bank == 1'(b)));
    assign meta_we[b] = wbank_wr_bus.meta_en && meta_in_range && (state_q[b] == BANK_WRITE);
    assign meta_en[b] = meta_we[b] || (bank_bus.rd_en && rd_in_range && (bank_bus.rd_bank == 1'(b)));

    // Request registers
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        wgt_en_q[b]  <= 1'b0;
        wgt_we_q[b]  <= 1'b0;
        meta_en_q[b] <= 1'b0;
        meta_we_q[b] <= 1'b0;
      end else begin
        wgt_en_q[b]  <= wgt_en[b];
        wgt_we_q[b]  <= wgt_we[b];
        meta_en_q[b] <= meta_en[b];
        meta_we_q[b] <= meta_we[b];
      end
    end

    always_ff @(posedge clk) begin
      if (wgt_en[b]) begin
        wgt_addr_q[b] <= wgt_we[b] ? wgt_wr_addr : wgt_rd_addr;
      end
      if (meta_en[b]) begin
        meta_addr_q[b] <= meta_we[b] ? META_ADDR_W'(wbank_wr_bus.meta_gidx) :
            META_ADDR_W'(bank_bus.rd_gidx);
      end
    end

    dn_ram_1p #(
        .WIDTH(WGT_WORD_W),
        .DEPTH(WGT_DEPTH)
    ) u_wgt_ram (
        .clk  (clk),
        .en   (wgt_en_q[b]),
        .we   (wgt_we_q[b]),
        .addr (wgt_addr_q[b]),
        .wdata(wgt_wdata_q),
        .rdata(wgt_rdata[b])
    );

    dn_ram_1p #(
        .WIDTH(META_W),
        .DEPTH(NRB_MAX)
    ) u_meta_ram (
        .clk  (clk),
        .en   (meta_en_q[b]),
        .we   (meta_we_q[b]),
        .addr (meta_addr_q[b]),
        .wdata(meta_wdata_q),
        .rdata(meta_rdata[b])
    );
  end

  // Write data registers, shared by both banks
  always_ff @(posedge clk) begin
    if (wbank_wr_bus.wr_en) begin
      wgt_wdata_q <= wbank_wr_bus.wr_wgt;
    end
    if (wbank_wr_bus.meta_en) begin
      meta_wdata_q <= meta_wdata;
    end
  end

  // Read pipeline, request registers then RAM stage
  logic rd_valid_q;
  logic rd_bank_q;
  logic rd_present_q;
  logic rd_bank_ram_q;
  logic rd_present_ram_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_valid_q <= 1'b0;
    end else begin
      rd_valid_q <= bank_bus.rd_en;
    end
  end

  always_ff @(posedge clk) begin
    if (bank_bus.rd_en) begin
      rd_bank_q <= bank_bus.rd_bank;
      rd_present_q <= rd_in_range && present_q[bank_bus.rd_bank][META_ADDR_W'(bank_bus.rd_gidx)];
    end
    if (rd_valid_q) begin
      rd_bank_ram_q <= rd_bank_q;
      rd_present_ram_q <= rd_present_q;
    end
  end

  // Select the bank that was read
  assign bank_bus.rd_wgt = wgt_rdata[rd_bank_ram_q];
  assign bank_bus.rd_wexp = meta_rdata[rd_bank_ram_q].wexp;
  assign bank_bus.rd_sinr = meta_rdata[rd_bank_ram_q].sinr;
  assign bank_bus.rd_flags = meta_rdata[rd_bank_ram_q].flags;
  assign bank_bus.rd_present = rd_present_ram_q;

endmodule
