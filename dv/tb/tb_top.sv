// Dunite-MMSE top-level testbench

module tb_top
  import dn_pkg::*;
  import tb_pkg::*;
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
);

  // Toggle every 1,500 time units, which is 333 MHz at the default 1 ps unit
  logic clk;
  initial begin
    clk = 1'b0;
    forever #1500 clk = ~clk;
  end

  tb_ctl_if ctl (.clk(clk));
  tb_axil_if axil (.clk(clk));
  tb_axis_if smp (.clk(clk));
  tb_axis_if est (.clk(clk));
  tb_axis_if eq (.clk(clk));

  longint cycle_count;
  initial cycle_count = 0;
  always @(posedge clk) cycle_count <= cycle_count + 1;
  assign ctl.cycle = cycle_count;

  dn_top #(
      .NANT(NANT),
      .NLAYER(NLAYER),
      .NRB_MAX(NRB_MAX),
      .EQ_ANT_PER_CYCLE(EQ_ANT_PER_CYCLE),
      .GRAM_MACS(GRAM_MACS),
      .FILT_MACS(FILT_MACS),
      .INV_II(INV_II),
      .WHT_MACS(WHT_MACS),
      .CINV_MACS(CINV_MACS)
  ) u_dut (
      .clk(clk),
      .rst_n(ctl.rst_n),
      .s_axis_smp_tvalid(smp.tvalid),
      .s_axis_smp_tready(smp.tready),
      .s_axis_smp_tdata(smp.tdata),
      .s_axis_smp_tlast(smp.tlast),
      .s_axis_smp_tuser(smp.tuser[SMP_TUSER_W-1:0]),
      .s_axis_est_tvalid(est.tvalid),
      .s_axis_est_tready(est.tready),
      .s_axis_est_tdata(est.tdata),
      .s_axis_est_tlast(est.tlast),
      .s_axis_est_tuser(est.tuser[EST_TUSER_W-1:0]),
      .m_axis_eq_tvalid(eq.tvalid),
      .m_axis_eq_tready(eq.tready),
      .m_axis_eq_tdata(eq.tdata[AXIS_OUT_W-1:0]),
      .m_axis_eq_tlast(eq.tlast),
      .m_axis_eq_tuser(eq.tuser),
      .s_axil_awvalid(axil.awvalid),
      .s_axil_awready(axil.awready),
      .s_axil_awaddr(axil.awaddr),
      .s_axil_wvalid(axil.wvalid),
      .s_axil_wready(axil.wready),
      .s_axil_wdata(axil.wdata),
      .s_axil_wstrb(axil.wstrb),
      .s_axil_bvalid(axil.bvalid),
      .s_axil_bready(axil.bready),
      .s_axil_bresp(axil.bresp),
      .s_axil_arvalid(axil.arvalid),
      .s_axil_arready(axil.arready),
      .s_axil_araddr(axil.araddr),
      .s_axil_rvalid(axil.rvalid),
      .s_axil_rready(axil.rready),
      .s_axil_rdata(axil.rdata),
      .s_axil_rresp(axil.rresp),
      .sym_strobe(ctl.sym_strobe),
      .sym_index(ctl.sym_index),
      .slot_num(ctl.slot_num),
      .active_epoch(ctl.active_epoch),
      .irq(ctl.irq)
  );

  assign eq.tdata[511:AXIS_OUT_W] = '0;

  // Protocol checks on every port
  tb_axis_chk #(
      .NAME("s_axis_smp")
  ) u_smp_chk (
      .clk(clk),
      .rst_n(ctl.rst_n),
      .tvalid(smp.tvalid),
      .tready(smp.tready),
      .tdata(smp.tdata),
      .tlast(smp.tlast),
      .tuser(smp.tuser)
  );

  tb_axis_chk #(
      .NAME("s_axis_est")
  ) u_est_chk (
      .clk(clk),
      .rst_n(ctl.rst_n),
      .tvalid(est.tvalid),
      .tready(est.tready),
      .tdata(est.tdata),
      .tlast(est.tlast),
      .tuser(est.tuser)
  );

  tb_axis_chk #(
      .NAME("m_axis_eq")
  ) u_eq_chk (
      .clk(clk),
      .rst_n(ctl.rst_n),
      .tvalid(eq.tvalid),
      .tready(eq.tready),
      .tdata(eq.tdata),
      .tlast(eq.tlast),
      .tuser(eq.tuser)
  );

  tb_axil_chk u_axil_chk (
      .clk(clk),
      .rst_n(ctl.rst_n),
      .awvalid(axil.awvalid),
      .awready(axil.awready),
      .awaddr(axil.awaddr),
      .wvalid(axil.wvalid),
      .wready(axil.wready),
      .wdata(axil.wdata),
      .wstrb(axil.wstrb),
      .bvalid(axil.bvalid),
      .bready(axil.bready),
      .bresp(axil.bresp),
      .arvalid(axil.arvalid),
      .arready(axil.arready),
      .araddr(axil.araddr),
      .rvalid(axil.rvalid),
      .rready(axil.rready),
      .rdata(axil.rdata),
      .rresp(axil.rresp)
  );

  tb_coverage u_coverage (
      .clk(clk),
      .ctl(ctl),
      .axil(axil),
      .est(est),
      .smp(smp),
      .eq(eq)
  );

  a_irq_reset :
  assert property (@(posedge clk) !ctl.rst_n |-> !ctl.irq)
  else $fatal(1, "irq high during reset");

  // Write coverage on a failure too. A $fatal exits without the normal write, so an exit
  // callback writes it, and a failing test still adds what it reached to the report.
`ifdef DN_COVERAGE
  initial begin
    $c("Verilated::addExitCb([](void*) { Verilated::threadContextp()->coveragep()->write(); }, nullptr);");
  end
`endif

  // Stop a hung test. A test may stretch the limit along with its symbols.
  initial begin
    @(posedge clk);
    while (ctl.cycle < ctl.watchdog) @(posedge clk);
    $display("[%0d] watchdog expired", ctl.cycle);
    $display("0 passed, 1 failed");
    $fatal(1, "watchdog expired after %0d cycles", ctl.watchdog);
  end

  // Pick and run the test
  initial begin
    tb_env  env;
    tb_test test;
    string  name;

    ctl.rst_n = 1'b0;
    if (!$value$plusargs("watchdog=%d", ctl.watchdog)) ctl.watchdog = 2_000_000;
    tb_bank_log::clear();
    env = new(NANT, NLAYER, NRB_MAX, ctl, axil, smp, est, eq);
    dn_m_set_build(EQ_ANT_PER_CYCLE, GRAM_MACS, FILT_MACS, INV_II);
    dn_m_set_irc_timing(cinv_latency(NANT, CINV_MACS), cinv_follow_latency(NANT, CINV_MACS),
                        cinv_interval(NANT, CINV_MACS), cinv_contexts(NANT, CINV_MACS),
                        wht_latency(NANT, NLAYER, WHT_MACS),
                        wht_interval(NANT, NLAYER, WHT_MACS));
    env.eq_ant_per_cycle = EQ_ANT_PER_CYCLE;
    if (!$value$plusargs("test=%s", name)) name = "carrier";
    $display("test %s: NANT %0d NLAYER %0d NRB_MAX %0d", name, NANT, NLAYER, NRB_MAX);
    case (name)
      "carrier": begin
        automatic tb_test_carrier t = new(env, name);
        test = t;
      end
      "accuracy": begin
        automatic tb_test_accuracy t = new(env, name);
        test = t;
      end
      "irc_accuracy": begin
        automatic tb_test_irc_accuracy t = new(env, name);
        test = t;
      end
      "rate": begin
        automatic tb_test_rate t = new(env, name);
        test = t;
      end
      "late": begin
        automatic tb_test_late t = new(env, name);
        test = t;
      end
      "singular": begin
        automatic tb_test_singular t = new(env, name);
        test = t;
      end
      "drop": begin
        automatic tb_test_drop t = new(env, name);
        test = t;
      end
      "expiry": begin
        automatic tb_test_expiry t = new(env, name);
        test = t;
      end
      "commit": begin
        automatic tb_test_commit t = new(env, name);
        test = t;
      end
      "epoch": begin
        automatic tb_test_epoch t = new(env, name);
        test = t;
      end
      "reset": begin
        automatic tb_test_reset t = new(env, name);
        test = t;
      end
      "reject": begin
        automatic tb_test_reject t = new(env, name);
        test = t;
      end
      "reconfig": begin
        automatic tb_test_reconfig t = new(env, name);
        test = t;
      end
      "mask": begin
        automatic tb_test_mask t = new(env, name);
        test = t;
      end
      "late_est": begin
        automatic tb_test_late_est t = new(env, name);
        test = t;
      end
      "estimate": begin
        automatic tb_test_estimate t = new(env, name);
        test = t;
      end
      "irc_estimate": begin
        automatic tb_test_irc_estimate t = new(env, name);
        t.bubble_bound = wht_latency(NANT, NLAYER, WHT_MACS);
        test = t;
      end
      "irc_rate": begin
        automatic tb_test_irc_rate t = new(env, name);
        test = t;
      end
      "budget": begin
        automatic tb_test_budget t = new(env, name);
        test = t;
      end
      "abort": begin
        automatic tb_test_abort t = new(env, name);
        test = t;
      end
      "bank": begin
        automatic tb_test_bank t = new(env, name);
        test = t;
      end
      "irq": begin
        automatic tb_test_irq t = new(env, name);
        test = t;
      end
      "strobe": begin
        automatic tb_test_strobe t = new(env, name);
        test = t;
      end
      "truncate": begin
        automatic tb_test_truncate t = new(env, name);
        test = t;
      end
      "framing": begin
        automatic tb_test_framing t = new(env, name);
        test = t;
      end
      "skip": begin
        automatic tb_test_skip t = new(env, name);
        test = t;
      end
      "boundary": begin
        automatic tb_test_boundary t = new(env, name);
        test = t;
      end
      "counter": begin
        automatic tb_test_counter t = new(env, name);
        test = t;
      end
      "inflight": begin
        automatic tb_test_inflight t = new(env, name);
        test = t;
      end
      "est_order": begin
        automatic tb_test_est_order t = new(env, name);
        test = t;
      end
      "est_close": begin
        automatic tb_test_est_close t = new(env, name);
        test = t;
      end
      "est_held": begin
        automatic tb_test_est_held t = new(env, name);
        test = t;
      end
      "est_skip": begin
        automatic tb_test_est_skip t = new(env, name);
        test = t;
      end
      "boundary_pair": begin
        automatic tb_test_boundary_pair t = new(env, name);
        test = t;
      end
      "irc": begin
        automatic tb_test_irc t = new(env, name);
        test = t;
      end
      "slot_wrap": begin
        automatic tb_test_slot_wrap t = new(env, name);
        test = t;
      end
      "slot_walk": begin
        automatic tb_test_slot_walk t = new(env, name);
        test = t;
      end
      "ring_order": begin
        automatic tb_test_ring_order t = new(env, name);
        test = t;
      end
      "close_rate": begin
        automatic tb_test_close_rate t = new(env, name);
        test = t;
      end
      "close_storm": begin
        automatic tb_test_close_storm t = new(env, name);
        test = t;
      end
      default: $fatal(1, "unknown test %s", name);
    endcase

    env.start();
    env.reset(8);
    test.run();
    $display("%0d passed, %0d failed", env.state.checks - env.state.errors, env.state.errors);
    $finish;
  end

endmodule
