// Commit and epoch proof harness

module dn_commit_formal
  import dn_pkg::*;
#(
    parameter int NANT = 8,
    parameter int NLAYER = 4,
    parameter int NRB_MAX = 25,
    parameter int VAL_LENGTH = VAL_CYCLES
) (
    input logic clk,
    input logic rst_n,

    input logic                   s_axil_awvalid,
    input logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input logic                   s_axil_wvalid,
    input logic [           31:0] s_axil_wdata,
    input logic [            3:0] s_axil_wstrb,
    input logic                   s_axil_bready,
    input logic                   s_axil_arvalid,
    input logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input logic                   s_axil_rready,

    input logic              sym_strobe,
    input logic [ SYM_W-1:0] sym_index,
    input logic [SLOT_W-1:0] slot_num,

    input logic [ NCTR-1:0][CTR_W-1:0] ctr,
    input logic [IRQ_W-1:0]            irq_status,
    input logic                        abort_done
);

  logic s_axil_awready;
  logic s_axil_wready;
  logic s_axil_bvalid;
  logic [1:0] s_axil_bresp;
  logic s_axil_arready;
  logic s_axil_rvalid;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic [EPOCH_W-1:0] active_epoch;

  dn_cfg_if cfg_bus ();
  dn_commit_if commit_bus ();
  dn_stat_if stat_bus ();
  dn_abort_if abort_bus ();

  assign stat_bus.ctr = ctr;
  assign abort_bus.done = abort_done;
  assign stat_bus.irq_status = irq_status;

  dn_cfg #(
      .NANT(NANT),
      .NLAYER(NLAYER),
      .NRB_MAX(NRB_MAX)
  ) u_cfg (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .cur_ctx(cfg_bus.cur),
      .cfg_bus(cfg_bus.cfg),
      .commit_bus(commit_bus.cfg),
      .stat_bus(stat_bus.cfg),
      .abort_bus(abort_bus.cfg)
  );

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

  dn_seq #(
      .NANT(NANT),
      .NLAYER(NLAYER),
      .NRB_MAX(NRB_MAX),
      .EQ_ANT_PER_CYCLE(4),
      .GRAM_MACS(4),
      .FILT_MACS(16),
      .INV_II(8),
      .VAL_LENGTH(VAL_LENGTH)
  ) u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .commit_bus(commit_bus.seq)
  );

  // History registers
  logic past_valid = 1'b0;
  logic prev_rst_n;
  logic prev_apply;
  logic prev_pending;
  logic prev_boundary;
  logic prev_locked;
  logic [EPOCH_W-1:0] prev_epoch;
  dn_slot_cfg_t prev_shadow;
  dn_slot_cfg_t prev_active;
  logic prev_awvalid;
  logic prev_awready;
  logic [AXIL_ADDR_W-1:0] prev_awaddr;
  logic prev_wvalid;
  logic prev_wready;
  logic [31:0] prev_wdata;
  logic [3:0] prev_wstrb;
  logic prev_arvalid;
  logic prev_arready;
  logic [AXIL_ADDR_W-1:0] prev_araddr;
  logic boundary;
  logic locked;
  dn_slot_cfg_t snapshot;

  assign boundary = sym_strobe && (sym_index == '0);

  // Follow the lock from the interface events alone
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      locked <= 1'b0;
    end else if (commit_bus.start) begin
      locked <= 1'b1;
    end else if (commit_bus.apply || (commit_bus.done && !commit_bus.ok)) begin
      locked <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (commit_bus.start) begin
      snapshot <= commit_bus.shadow;
    end
  end

  always_ff @(posedge clk) begin
    past_valid <= 1'b1;
    prev_rst_n <= rst_n;
    prev_apply <= commit_bus.apply;
    prev_pending <= commit_bus.pending;
    prev_boundary <= boundary;
    prev_locked <= locked;
    prev_epoch <= active_epoch;
    prev_shadow <= commit_bus.shadow;
    prev_active <= cfg_bus.active;
    prev_awvalid <= s_axil_awvalid;
    prev_awready <= s_axil_awready;
    prev_awaddr <= s_axil_awaddr;
    prev_wvalid <= s_axil_wvalid;
    prev_wready <= s_axil_wready;
    prev_wdata <= s_axil_wdata;
    prev_wstrb <= s_axil_wstrb;
    prev_arvalid <= s_axil_arvalid;
    prev_arready <= s_axil_arready;
    prev_araddr <= s_axil_araddr;
  end

  // Start in reset
  always_comb begin
    if (!past_valid) begin
      assume (!rst_n);
    end
  end

  // A legal master holds VALID and its payload until READY
  m_aw_held :
  assume property (@(posedge clk)
      !past_valid || !prev_rst_n || !prev_awvalid || prev_awready ||
      (s_axil_awvalid && s_axil_awaddr == prev_awaddr));

  m_w_held :
  assume property (@(posedge clk)
      !past_valid || !prev_rst_n || !prev_wvalid || prev_wready ||
      (s_axil_wvalid && s_axil_wdata == prev_wdata && s_axil_wstrb == prev_wstrb));

  m_ar_held :
  assume property (@(posedge clk)
      !past_valid || !prev_rst_n || !prev_arvalid || prev_arready ||
      (s_axil_arvalid && s_axil_araddr == prev_araddr));

  // Apply only in a boundary cycle with a pending commit
  p_apply_boundary :
  assert property (@(posedge clk)
      !past_valid || !rst_n || !commit_bus.apply || (boundary && commit_bus.pending));

  // The epoch moves only on apply, by one modulo 16
  p_epoch_step :
  assert property (@(posedge clk)
      !past_valid || !prev_rst_n ||
      (active_epoch == (prev_apply ? EPOCH_W'(prev_epoch + 1'b1) : prev_epoch)));

  // No shadow write is accepted while locked, so the shadow copy holds
  p_locked_refused :
  assert property (@(posedge clk)
      !past_valid || !rst_n || !locked || !(u_cfg.wr_en && u_cfg.wr_shadow) || u_cfg.wr_error);

  p_locked_stable :
  assert property (@(posedge clk)
      !past_valid || !prev_rst_n || !prev_locked || (commit_bus.shadow == prev_shadow));

  // The applied table is the shadow copy of the commit write's cycle
  p_apply_table :
  assert property (@(posedge clk)
      !past_valid || !prev_rst_n || !prev_apply || (cfg_bus.active == snapshot));

  // The active table changes only at a boundary
  p_active_boundary :
  assert property (@(posedge clk)
      !past_valid || !prev_rst_n || prev_boundary || (cfg_bus.active == prev_active));

  // Invariants that make the properties inductive
  p_lock_state :
  assert property (@(posedge clk)
      !past_valid || !prev_rst_n || (locked == (u_cfg.state_q != COMMIT_IDLE)));

  p_seq_state :
  assert property (@(posedge clk)
      !past_valid || !prev_rst_n || (u_seq.busy_q == (u_cfg.state_q == COMMIT_VALIDATING)));

  p_lock_snapshot :
  assert property (@(posedge clk)
      !past_valid || !prev_rst_n || !locked || (commit_bus.shadow == snapshot));

  // One abort at a time, and an abort leaves a pending commit to its boundary
  p_abort_single :
  assert property (@(posedge clk) !past_valid || !rst_n || !(u_cfg.abort_busy_q && abort_bus.req));

  p_abort_pending :
  assert property (@(posedge clk)
      !past_valid || !prev_rst_n || !prev_pending || prev_apply || commit_bus.pending);

  // Reachability
  c_abort_pending :
  cover property (@(posedge clk) past_valid && rst_n && abort_bus.req && commit_bus.pending);

  c_apply :
  cover property (@(posedge clk) past_valid && rst_n && commit_bus.apply);

  c_reject :
  cover property (@(posedge clk) past_valid && rst_n && commit_bus.done && !commit_bus.ok);

endmodule
