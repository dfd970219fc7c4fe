// AXI4-Lite protocol checks

module tb_axil_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        awvalid,
    input logic        awready,
    input logic [11:0] awaddr,
    input logic        wvalid,
    input logic        wready,
    input logic [31:0] wdata,
    input logic [ 3:0] wstrb,
    input logic        bvalid,
    input logic        bready,
    input logic [ 1:0] bresp,
    input logic        arvalid,
    input logic        arready,
    input logic [11:0] araddr,
    input logic        rvalid,
    input logic        rready,
    input logic [31:0] rdata,
    input logic [ 1:0] rresp
);

  int writes_open;
  int reads_open;

  // Track requests without a response
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writes_open <= 0;
      reads_open  <= 0;
    end else begin
      writes_open <= writes_open + int'(awvalid && awready) - int'(bvalid && bready);
      reads_open  <= reads_open + int'(arvalid && arready) - int'(rvalid && rready);
    end
  end

  // Hold stalled requests and responses
  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      awaddr
  ))
  else $fatal(1, "axil: AW withdrawn or changed while stalled");

  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      wdata
  ) && $stable(
      wstrb
  ))
  else $fatal(1, "axil: W withdrawn or changed while stalled");

  a_b_held :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(
      bresp
  ))
  else $fatal(1, "axil: B withdrawn or changed while stalled");

  a_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      araddr
  ))
  else $fatal(1, "axil: AR withdrawn or changed while stalled");

  a_r_held :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
      rdata
  ) && $stable(
      rresp
  ))
  else $fatal(1, "axil: R withdrawn or changed while stalled");

  // Answer only what was asked
  a_b_requested :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> writes_open > 0)
  else $fatal(1, "axil: write response without an accepted write address");

  a_r_requested :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> reads_open > 0)
  else $fatal(1, "axil: read response without an accepted read address");

  // Keep both sides quiet in reset
  a_reset_quiet :
  assert property (@(posedge clk)
      !rst_n |-> !awvalid && !awready && !wvalid && !wready && !bvalid
                 && !arvalid && !arready && !rvalid)
  else $fatal(1, "axil: handshake signal high during reset");

endmodule
