// Inverter feedback banks

module dn_inv_fbank
  import dn_pkg::*;
  import dn_inv_pkg::*;
(
    input logic clk,

    // One read or one write per bank and cycle, lane {row, column} of the 2x2 block grid
    input  logic    [NBANK-1:0]              en,
    input  logic    [NBANK-1:0]              we,
    input  logic    [NBANK-1:0][GSLOT_W-1:0] addr,
    input  logic    [NBANK-1:0][        3:0] lane_we,
    input  dn_blk_t [NBANK-1:0][        3:0] wdata,
    output dn_blk_t [NBANK-1:0][        3:0] rdata
);

  for (genvar b = 0; b < NBANK; b++) begin : g_bank
    for (genvar l = 0; l < 4; l++) begin : g_lane
      if (BANK_LANES[b][l]) begin : g_ram
        dn_ram_1p #(
            .WIDTH(BLK_W),
            .DEPTH(GRAN_BLOCK)
        ) u_ram (
            .clk  (clk),
            .en   (en[b] && (!we[b] || lane_we[b][l])),
            .we   (we[b]),
            .addr (addr[b]),
            .wdata(wdata[b][l]),
            .rdata(rdata[b][l])
        );
      end else begin : g_absent
        assign rdata[b][l] = '{exp: BEXP_MIN, ent: '0};
      end
    end
  end

endmodule
