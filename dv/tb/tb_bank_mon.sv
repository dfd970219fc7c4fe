// Weight bank release monitor

module tb_bank_mon
  import dn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic acq_req,
    input logic acq_gnt,
    input logic [SLOT_W-1:0] acq_slot,
    input logic rel,
    input logic lost
);

  // Count edges as tb_top does, so both name a cycle alike
  longint cycle;
  initial cycle = 0;

  logic [SLOT_W-1:0] held_slot;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && acq_req && acq_gnt) held_slot <= acq_slot;
    if (rst_n && rel) tb_pkg::tb_bank_log::ready(int'(held_slot), cycle);
    if (rst_n && lost) tb_pkg::tb_bank_log::bank_lost();
  end

endmodule

bind dn_wbank tb_bank_mon u_tb_bank_mon (
    .clk(clk),
    .rst_n(rst_n),
    .acq_req(wbank_wr_bus.acq_req),
    .acq_gnt(wbank_wr_bus.acq_gnt),
    .acq_slot(wbank_wr_bus.acq_slot),
    .rel(wbank_wr_bus.rel),
    .lost(wbank_wr_bus.lost)
);
