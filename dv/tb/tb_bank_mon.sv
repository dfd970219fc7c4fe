// Weight bank ready monitor

module tb_bank_mon
  import dn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [1:0][1:0] state,
    input logic [1:0][SLOT_W-1:0] slot
);

  // Count edges as tb_top does, so both name a cycle alike
  longint cycle;
  initial cycle = 0;

  logic [1:0] was_ready;
  logic [1:0][SLOT_W-1:0] was_slot;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    for (int b = 0; b < 2; b++) begin
      was_ready[b] <= rst_n && state[b] == BANK_READY;
      was_slot[b]  <= slot[b];
      if (rst_n && state[b] == BANK_READY && !was_ready[b]) begin
        tb_pkg::tb_bank_log::ready(int'(slot[b]), cycle);
      end
      if (rst_n && state[b] != BANK_READY && was_ready[b]) begin
        tb_pkg::tb_bank_log::left(int'(was_slot[b]), cycle);
      end
    end
  end

endmodule

bind dn_wbank tb_bank_mon u_tb_bank_mon (
    .clk  (clk),
    .rst_n(rst_n),
    .state(bank_bus.state),
    .slot (bank_bus.slot)
);
