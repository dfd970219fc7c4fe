// Two-entry register slice

module dn_skid #(
    parameter int WIDTH = 32
) (
    input logic clk,
    input logic rst_n,

    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,

    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  logic main_valid_q;
  logic spare_valid_q;
  logic [WIDTH-1:0] main_q;
  logic [WIDTH-1:0] spare_q;
  logic take_in;
  logic take_out;
  logic main_load;

  // Ready comes from a register, so no path runs from out_ready to in_ready
  assign in_ready  = rst_n && !spare_valid_q;
  assign out_valid = main_valid_q;
  assign out_data  = main_q;
  assign take_in   = in_valid && in_ready;
  assign take_out  = main_valid_q && out_ready;
  assign main_load = take_out || !main_valid_q;

  // Track the occupied registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      main_valid_q  <= 1'b0;
      spare_valid_q <= 1'b0;
    end else if (main_load) begin
      main_valid_q  <= spare_valid_q || take_in;
      spare_valid_q <= 1'b0;
    end else if (take_in) begin
      spare_valid_q <= 1'b1;
    end
  end

  // Fill the output register first, the spare only while the output stalls
  always_ff @(posedge clk) begin
    if (main_load) begin
      main_q <= spare_valid_q ? spare_q : in_data;
    end
    if (take_in && !main_load) begin
      spare_q <= in_data;
    end
  end

endmodule
