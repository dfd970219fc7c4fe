// Netlist reset check

`timescale 1ps / 1ps

module tb_gate_reset;
  import dn_pkg::*;

  localparam int ResetCycles = 16;
  localparam int RunCycles = 256;

  logic clk;
  logic rst_n;

  logic s_axis_smp_tready;
  logic s_axis_est_tready;
  logic m_axis_eq_tvalid;
  logic m_axis_eq_tlast;
  logic [AXIS_OUT_W-1:0] m_axis_eq_tdata;
  logic [OUT_TUSER_W-1:0] m_axis_eq_tuser;
  logic s_axil_awready;
  logic s_axil_wready;
  logic s_axil_bvalid;
  logic [1:0] s_axil_bresp;
  logic s_axil_arready;
  logic s_axil_rvalid;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic [EPOCH_W-1:0] active_epoch;
  logic irq;

  int passed;
  int failed;

  // Hold every input idle, with the output stream ready
  dn_top u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_smp_tvalid(1'b0),
      .s_axis_smp_tready(s_axis_smp_tready),
      .s_axis_smp_tdata({AXIS_IN_W{1'b0}}),
      .s_axis_smp_tlast(1'b0),
      .s_axis_smp_tuser({SMP_TUSER_W{1'b0}}),
      .s_axis_est_tvalid(1'b0),
      .s_axis_est_tready(s_axis_est_tready),
      .s_axis_est_tdata({AXIS_IN_W{1'b0}}),
      .s_axis_est_tlast(1'b0),
      .s_axis_est_tuser({EST_TUSER_W{1'b0}}),
      .m_axis_eq_tvalid(m_axis_eq_tvalid),
      .m_axis_eq_tready(1'b1),
      .m_axis_eq_tdata(m_axis_eq_tdata),
      .m_axis_eq_tlast(m_axis_eq_tlast),
      .m_axis_eq_tuser(m_axis_eq_tuser),
      .s_axil_awvalid(1'b0),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr({AXIL_ADDR_W{1'b0}}),
      .s_axil_wvalid(1'b0),
      .s_axil_wready(s_axil_wready),
      .s_axil_wdata(32'h0),
      .s_axil_wstrb(4'h0),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(1'b1),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_arvalid(1'b0),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr({AXIL_ADDR_W{1'b0}}),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(1'b1),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .sym_strobe(1'b0),
      .sym_index({SYM_W{1'b0}}),
      .slot_num({SLOT_W{1'b0}}),
      .active_epoch(active_epoch),
      .irq(irq)
  );

  initial begin
    clk = 1'b0;
    forever #1500 clk = ~clk;
  end

  function automatic string control_name(int index);
    case (index)
      0: return "s_axis_smp_tready";
      1: return "s_axis_est_tready";
      2: return "m_axis_eq_tvalid";
      3: return "s_axil_awready";
      4: return "s_axil_wready";
      5: return "s_axil_bvalid";
      6: return "s_axil_bresp";
      7: return "s_axil_arready";
      8: return "s_axil_rvalid";
      9: return "s_axil_rresp";
      10: return "irq";
      default: return "active_epoch";
    endcase
  endfunction

  function automatic logic [EPOCH_W-1:0] control_value(int index);
    case (index)
      0: return EPOCH_W'(s_axis_smp_tready);
      1: return EPOCH_W'(s_axis_est_tready);
      2: return EPOCH_W'(m_axis_eq_tvalid);
      3: return EPOCH_W'(s_axil_awready);
      4: return EPOCH_W'(s_axil_wready);
      5: return EPOCH_W'(s_axil_bvalid);
      6: return EPOCH_W'(s_axil_bresp);
      7: return EPOCH_W'(s_axil_arready);
      8: return EPOCH_W'(s_axil_rvalid);
      9: return EPOCH_W'(s_axil_rresp);
      10: return EPOCH_W'(irq);
      default: return active_epoch;
    endcase
  endfunction

  // Count an output with an unknown bit, or one that must be low in reset and is not
  task automatic check_outputs(input int cycle, input bit in_reset);
    for (int index = 0; index < 12; index++) begin
      logic [EPOCH_W-1:0] value;
      value = control_value(index);
      if ((^value) === 1'bx) begin
        if (failed < 20) $display("gate-x: cycle %0d %s is %b", cycle, control_name(index), value);
        failed++;
      end else if (in_reset && value != '0) begin
        if (failed < 20)
          $display("gate-x: cycle %0d %s is %b in reset", cycle, control_name(index), value);
        failed++;
      end else begin
        passed++;
      end
    end
  endtask

  initial begin
    passed = 0;
    failed = 0;
    rst_n  = 1'b0;

    // Check the outputs in reset after the first reset edge
    $display("gate-x: reset for %0d cycles from an unknown state", ResetCycles);
    repeat (2) @(posedge clk);
    for (int cycle = 2; cycle < ResetCycles; cycle++) begin
      @(negedge clk);
      check_outputs(cycle, 1'b1);
      @(posedge clk);
    end

    // Release reset and check the idle block
    @(negedge clk);
    rst_n = 1'b1;
    $display("gate-x: reset released, running %0d idle cycles", RunCycles);
    for (int cycle = 0; cycle < RunCycles; cycle++) begin
      @(negedge clk);
      check_outputs(cycle, 1'b0);
    end

    $display("gate-x: %0d passed, %0d failed", passed, failed);
    if (failed == 0 && passed > 0) $display("gate-x: PASS");
    else $display("gate-x: FAIL");
    $finish;
  end

endmodule
