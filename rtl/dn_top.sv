// Dunite-MMSE top level

module dn_top
  import dn_pkg::*;
#(
    parameter int NANT = 32,
    parameter int NLAYER = 8,
    parameter int NRB_MAX = 273,
    parameter int EQ_ANT_PER_CYCLE = 16,
    parameter int GRAM_MACS = 32,
    parameter int FILT_MACS = 64,
    parameter int INV_II = 1,
    parameter int WHT_MACS = 256,
    parameter int CINV_MACS = 128
) (
    input logic clk,
    input logic rst_n,

    // Antenna samples
    input  logic                   s_axis_smp_tvalid,
    output logic                   s_axis_smp_tready,
    input  logic [  AXIS_IN_W-1:0] s_axis_smp_tdata,
    input  logic                   s_axis_smp_tlast,
    input  logic [SMP_TUSER_W-1:0] s_axis_smp_tuser,

    // Channel estimates
    input  logic                   s_axis_est_tvalid,
    output logic                   s_axis_est_tready,
    input  logic [  AXIS_IN_W-1:0] s_axis_est_tdata,
    input  logic                   s_axis_est_tlast,
    input  logic [EST_TUSER_W-1:0] s_axis_est_tuser,

    // Equalized layer symbols
    output logic                   m_axis_eq_tvalid,
    input  logic                   m_axis_eq_tready,
    output logic [ AXIS_OUT_W-1:0] m_axis_eq_tdata,
    output logic                   m_axis_eq_tlast,
    output logic [OUT_TUSER_W-1:0] m_axis_eq_tuser,

    // Registers
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    input  logic [           31:0] s_axil_wdata,
    input  logic [            3:0] s_axil_wstrb,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    output logic [            1:0] s_axil_bresp,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,
    output logic [           31:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,

    // Slot and symbol timing
    input  logic               sym_strobe,
    input  logic [  SYM_W-1:0] sym_index,
    input  logic [ SLOT_W-1:0] slot_num,
    output logic [EPOCH_W-1:0] active_epoch,

    output logic irq
);

  // Check the covariance unit widths
  if (WHT_MACS < 1 || WHT_MACS > NANT * NLAYER || (NANT * NLAYER) % WHT_MACS != 0)
  begin : g_wht_macs_check
    $error("WHT_MACS must be 1 to NANT * NLAYER and divide NANT * NLAYER");
  end

  if (CINV_MACS < 1 || CINV_MACS > NANT * NANT || (NANT * NANT) % CINV_MACS != 0)
  begin : g_cinv_macs_check
    $error("CINV_MACS must be 1 to NANT * NANT and divide NANT * NANT");
  end

  // Unit links
  dn_cfg_if cfg_bus ();
  dn_commit_if commit_bus ();
  dn_stat_if stat_bus ();
  dn_deadline_if deadline_bus ();
  dn_close_if close_bus ();
  dn_aring_if aring_bus ();
  dn_iring_if iring_bus ();
  dn_eqo_if eqo_bus ();
  dn_abort_if abort_bus ();

  dn_gstore_if #(
      .NANT  (NANT),
      .NLAYER(NLAYER)
  ) gstore_bus ();

  dn_gstore_if #(
      .NANT  (NANT),
      .NLAYER(NLAYER)
  ) wstore_bus ();

  dn_qring_if #(.NANT(NANT)) qring_bus ();

  dn_cov_if #(
      .NANT   (NANT),
      .NRB_MAX(NRB_MAX)
  ) cov_bus ();

  dn_hstore_if #(
      .NANT  (NANT),
      .NLAYER(NLAYER)
  ) hstore_bus ();

  dn_wbank_wr_if #(
      .NANT(NANT),
      .NLAYER(NLAYER),
      .EQ_ANT_PER_CYCLE(EQ_ANT_PER_CYCLE)
  ) wbank_wr_bus ();

  dn_bank_if #(
      .NANT(NANT),
      .NLAYER(NLAYER),
      .EQ_ANT_PER_CYCLE(EQ_ANT_PER_CYCLE)
  ) bank_bus ();

  dn_re_if #(.NANT(NANT)) re_bus ();

  // Control plane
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
      .EQ_ANT_PER_CYCLE(EQ_ANT_PER_CYCLE),
      .GRAM_MACS(GRAM_MACS),
      .FILT_MACS(FILT_MACS),
      .INV_II(INV_II),
      .WHT_MACS(WHT_MACS),
      .CINV_MACS(CINV_MACS)
  ) u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .commit_bus(commit_bus.seq)
  );

  // Weight path. An abort clears the units between the estimate intake and the weight banks
  // through their reset. The intake and the banks empty their own sides in the same cycle.
  logic weight_rst_n;

  assign weight_rst_n = rst_n && !abort_bus.start;

  dn_hin #(
      .NANT(NANT),
      .NLAYER(NLAYER),
      .NRB_MAX(NRB_MAX)
  ) u_hin (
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

  dn_cinv #(
      .NANT(NANT),
      .NRB_MAX(NRB_MAX),
      .CINV_MACS(CINV_MACS)
  ) u_cinv (
      .clk(clk),
      .rst_n(weight_rst_n),
      .cov_bus(cov_bus.cinv),
      .qring_bus(qring_bus.cinv)
  );

  dn_wht #(
      .NANT(NANT),
      .NLAYER(NLAYER),
      .WHT_MACS(WHT_MACS)
  ) u_wht (
      .clk(clk),
      .rst_n(weight_rst_n),
      .hin_bus(gstore_bus.gram),
      .gram_bus(wstore_bus.hin),
      .qring_bus(qring_bus.wht),
      .hstore_bus(hstore_bus.wht),
      .close_bus(close_bus.user)
  );

  dn_gram #(
      .NANT(NANT),
      .NLAYER(NLAYER),
      .GRAM_MACS(GRAM_MACS)
  ) u_gram (
      .clk(clk),
      .rst_n(weight_rst_n),
      .gstore_bus(wstore_bus.gram),
      .aring_bus(aring_bus.gram)
  );

  dn_inv #(
      .NLAYER(NLAYER),
      .INV_II(INV_II)
  ) u_inv (
      .clk(clk),
      .rst_n(weight_rst_n),
      .aring_bus(aring_bus.inv),
      .iring_bus(iring_bus.inv),
      .close_bus(close_bus.user)
  );

  dn_filt #(
      .NANT(NANT),
      .NLAYER(NLAYER),
      .FILT_MACS(FILT_MACS),
      .EQ_ANT_PER_CYCLE(EQ_ANT_PER_CYCLE)
  ) u_filt (
      .clk(clk),
      .rst_n(weight_rst_n),
      .cfg_bus(cfg_bus.timing),
      .iring_bus(iring_bus.filt),
      .hstore_bus(hstore_bus.filt),
      .close_bus(close_bus.user),
      .wbank_wr_bus(wbank_wr_bus.filt),
      .stat_bus(stat_bus.filt)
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
      .wbank_wr_bus(wbank_wr_bus.bank),
      .bank_bus(bank_bus.bank),
      .stat_bus(stat_bus.wbank),
      .abort_bus(abort_bus.wbank)
  );

  // Data path
  dn_rx #(
      .NANT(NANT),
      .NRB_MAX(NRB_MAX)
  ) u_rx (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_smp_tvalid(s_axis_smp_tvalid),
      .s_axis_smp_tready(s_axis_smp_tready),
      .s_axis_smp_tdata(s_axis_smp_tdata),
      .s_axis_smp_tlast(s_axis_smp_tlast),
      .s_axis_smp_tuser(s_axis_smp_tuser),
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
      .EQ_ANT_PER_CYCLE(EQ_ANT_PER_CYCLE)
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
      .m_axis_eq_tvalid(m_axis_eq_tvalid),
      .m_axis_eq_tready(m_axis_eq_tready),
      .m_axis_eq_tdata(m_axis_eq_tdata),
      .m_axis_eq_tlast(m_axis_eq_tlast),
      .m_axis_eq_tuser(m_axis_eq_tuser),
      .stat_bus(stat_bus.out),
      .abort_bus(abort_bus.out),
      .irq(irq)
  );

endmodule
