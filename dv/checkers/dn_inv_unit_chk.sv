// Inverter arithmetic unit timing checks

module dn_inv_unit_chk #(
    parameter string NAME = "unit",
    parameter int SPACING = 1,
    parameter int LAT = 1
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic out_valid
);

  logic [LAT:1] pipe_q;
  int since;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pipe_q <= '0;
      since  <= SPACING;
    end else begin
      pipe_q <= {pipe_q[LAT-1:1], in_valid};
      since  <= in_valid ? 1 : since + 1;
    end
  end

  // Take a granule at most once every SPACING cycles
  a_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> since >= SPACING)
  else $error("%s: input %0d cycles after the previous one, below %0d", NAME, since, SPACING);

  // Give each result exactly LAT cycles after its input
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == pipe_q[LAT])
  else
    $error(
        "%s: out_valid %b where the latency of %0d cycles gives %b",
        NAME,
        out_valid,
        LAT,
        pipe_q[LAT]
    );

endmodule
