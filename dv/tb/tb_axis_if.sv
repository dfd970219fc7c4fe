// Testbench AXI4-Stream bundle

// Driven and read by testbench classes through virtual interfaces
// verilator lint_off UNDRIVEN
// verilator lint_off UNUSEDSIGNAL
interface tb_axis_if (
    input logic clk
);
  logic         tvalid;
  logic         tready;
  logic [511:0] tdata;
  logic         tlast;
  logic [159:0] tuser;
endinterface

// verilator lint_on UNDRIVEN
// verilator lint_on UNUSEDSIGNAL
