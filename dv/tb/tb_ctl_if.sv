// Testbench reset, timing and status signals

// Driven and read by testbench classes through virtual interfaces
// verilator lint_off UNDRIVEN
// verilator lint_off UNUSEDSIGNAL
interface tb_ctl_if (
    input logic clk
);
  logic         rst_n;
  logic         sym_strobe;
  logic   [3:0] sym_index;
  logic   [7:0] slot_num;
  logic   [3:0] active_epoch;
  logic         irq;
  longint       cycle;
  longint       watchdog;
endinterface

// verilator lint_on UNDRIVEN
// verilator lint_on UNUSEDSIGNAL
