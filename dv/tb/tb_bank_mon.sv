// Weight bank READY monitor

// Waived: the READY cycle goes into a package array that the tests read in the same run.
// verilator lint_off BLKSEQ

module tb_bank_mon
  import dn_pkg::*;
  import tb_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              acq_req,
    input logic [SLOT_W-1:0] acq_slot,
    input logic              acq_gnt,
    input logic              rel
);

  // Count cycles as the testbench does
  longint cycle;
  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  logic [SLOT_W-1:0] held_slot;

  always @(posedge clk) begin
    if (rst_n) begin
      if (acq_req && acq_gnt) held_slot <= acq_slot;
      if (rel) bank_ready_cycle[int'(held_slot)] = cycle;
    end
  end

endmodule
