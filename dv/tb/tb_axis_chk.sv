// AXI4-Stream protocol checks

module tb_axis_chk #(
    parameter string NAME = "axis",
    parameter int DATA_W = 512,
    parameter int USER_W = 160
) (
    input logic              clk,
    input logic              rst_n,
    input logic              tvalid,
    input logic              tready,
    input logic [DATA_W-1:0] tdata,
    input logic              tlast,
    input logic [USER_W-1:0] tuser
);

  // Hold a stalled beat
  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid)
  else $fatal(1, "%s: tvalid withdrawn while stalled", NAME);

  a_beat_stable :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> $stable(
      tdata
  ) && $stable(
      tlast
  ) && $stable(
      tuser
  ))
  else $fatal(1, "%s: beat changed while stalled", NAME);

  // Keep both sides quiet in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !tvalid && !tready)
  else $fatal(1, "%s: tvalid or tready high during reset", NAME);

endmodule
