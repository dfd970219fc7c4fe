// Output stream checker

module dn_out_chk
  import dn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic in_valid,
    input logic in_ready,
    input logic skid_valid,

    input logic tvalid,
    input logic tready,
    input logic [AXIS_OUT_W-1:0] tdata,
    input logic tlast,
    input logic [OUT_TUSER_W-1:0] tuser,
    input logic irq,

    input logic cov_error,
    input logic [IRQ_W-1:0] irq_status
);

  // Keep the output quiet in reset, registered outputs from the first reset edge on
  a_reset_ready :
  assert property (@(posedge clk) !rst_n |-> !in_ready)
  else $fatal(1, "dn_out: ready high in reset");

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !tvalid && !irq)
  else $fatal(1, "dn_out: tvalid or irq high while in reset");

  // Follow AXI4-Stream on the output
  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid)
  else $fatal(1, "dn_out: tvalid withdrawn");

  a_beat_stable :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> $stable(
      tdata
  ) && $stable(
      tlast
  ) && $stable(
      tuser
  ))
  else $fatal(1, "dn_out: beat changed while stalled");

  // Take a beat only with room for it
  a_skid_room :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && in_ready |-> !skid_valid)
  else $fatal(1, "dn_out: beat taken with the skid buffer full");

  a_skid_needs_stall :
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid |-> tvalid)
  else $fatal(1, "dn_out: skid buffer holds a beat behind an empty output");

  // Raise EST_ERROR for a dropped covariance entry or a missing covariance group
  a_cov_est_error :
  assert property (@(posedge clk) disable iff (!rst_n) cov_error |=> irq_status[IRQ_EST_ERROR])
  else $fatal(1, "dn_out: covariance event without EST_ERROR");

endmodule
