// Register port AXI4-Lite slave

module dn_cfg_axil
  import dn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AXI4-Lite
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

    // Register file write
    output logic                   wr_en,
    output logic [AXIL_ADDR_W-1:0] wr_addr,
    output logic [           31:0] wr_data,
    output logic [            3:0] wr_strb,
    input  logic                   wr_error,

    // Register file read
    output logic [AXIL_ADDR_W-1:0] rd_addr,
    input  logic [           31:0] rd_data,
    input  logic                   rd_error
);

  logic aw_held;
  logic [AXIL_ADDR_W-1:0] aw_addr_q;
  logic w_held;
  logic [31:0] w_data_q;
  logic [3:0] w_strb_q;
  logic aw_fire;
  logic w_fire;
  logic bvalid_q;
  logic rvalid_q;

  // Accept one write and one read at a time, and nothing in reset
  assign s_axil_awready = rst_n && !aw_held && (!bvalid_q || s_axil_bready);
  assign s_axil_wready = rst_n && !w_held && (!bvalid_q || s_axil_bready);
  assign s_axil_arready = rst_n && (!rvalid_q || s_axil_rready);

  // Mask the responses from the first reset cycle, before the registers clear
  assign s_axil_bvalid = bvalid_q && rst_n;
  assign s_axil_rvalid = rvalid_q && rst_n;

  assign aw_fire = s_axil_awvalid && s_axil_awready;
  assign w_fire = s_axil_wvalid && s_axil_wready;

  // Write once both halves are in, taking either from the bus or the holding register
  assign wr_en = (aw_held || aw_fire) && (w_held || w_fire);
  assign wr_addr = aw_held ? aw_addr_q : s_axil_awaddr;
  assign wr_data = w_held ? w_data_q : s_axil_wdata;
  assign wr_strb = w_held ? w_strb_q : s_axil_wstrb;

  // Hold a write half that arrived alone
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_held <= 1'b0;
      w_held  <= 1'b0;
    end else if (wr_en) begin
      aw_held <= 1'b0;
      w_held  <= 1'b0;
    end else begin
      if (aw_fire) begin
        aw_held <= 1'b1;
      end
      if (w_fire) begin
        w_held <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_fire) begin
      aw_addr_q <= s_axil_awaddr;
    end
    if (w_fire) begin
      w_data_q <= s_axil_wdata;
      w_strb_q <= s_axil_wstrb;
    end
  end

  // Write response
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bvalid_q <= 1'b0;
      s_axil_bresp <= AXI_OKAY;
    end else if (wr_en) begin
      bvalid_q <= 1'b1;
      s_axil_bresp <= wr_error ? AXI_SLVERR : AXI_OKAY;
    end else if (s_axil_bready) begin
      bvalid_q <= 1'b0;
    end
  end

  // Read in the cycle the address is accepted
  assign rd_addr = s_axil_araddr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rvalid_q <= 1'b0;
      s_axil_rdata <= '0;
      s_axil_rresp <= AXI_OKAY;
    end else if (s_axil_arvalid && s_axil_arready) begin
      rvalid_q <= 1'b1;
      s_axil_rdata <= rd_error ? '0 : rd_data;
      s_axil_rresp <= rd_error ? AXI_SLVERR : AXI_OKAY;
    end else if (s_axil_rready) begin
      rvalid_q <= 1'b0;
    end
  end

endmodule
