// Estimate ingress checker

module dn_hin_chk
  import dn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic tvalid,
    input logic tready,
    input logic tlast,
    input logic [EST_TUSER_W-1:0] tuser,
    input logic [AXIS_IN_W-1:0] tdata,

    input logic gs_valid,
    input logic gs_take,
    input dn_gran_hdr_t gs_hdr,
    input logic [1:0] gs_used,

    input logic hs_wr_en,
    input logic hs_rel,
    input logic [6:0] hs_used,

    input logic close_valid,
    input logic intake_open,
    input logic prev_waiting,
    input logic [GIDX_W:0] list_ptr,
    input logic [GIDX_W:0] list_total,
    input logic [CTR_INC_W-1:0] ev_missing,

    input logic abort_start,
    input logic aborted_first,
    input logic front_take
);

  localparam int HS_DEPTH = 96;

  // No transfer during reset
  a_reset_ready :
  assert property (@(posedge clk) !rst_n |-> !tready);

  // Source holds a stalled beat
  a_source_stable :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid && $stable(
      tdata
  ) && $stable(
      tlast
  ) && $stable(
      tuser
  ));

  // Granule store handshake
  a_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) gs_take |-> gs_valid);

  a_head_stable :
  assert property (@(posedge clk) disable iff (!rst_n) gs_valid && !gs_take && !abort_start |=>
      gs_valid && $stable(
      gs_hdr
  ));

  // An abort empties the store along with the cleared units that read it
  a_abort_empty :
  assert property (@(posedge clk) disable iff (!rst_n) abort_start |=> !gs_valid && gs_used == '0
      && hs_used == '0 && !hs_wr_en && !close_valid)
  else $fatal(1, "dn_hin: stores not empty after an abort");

  // A granule of an aborted slot never holds the estimate input for long
  a_abort_consumed :
  assert property (@(posedge clk) disable iff (!rst_n) aborted_first |-> ##[0:64] front_take)
  else $fatal(1, "dn_hin: granule of an aborted slot held the input");

  a_gs_bound :
  assert property (@(posedge clk) disable iff (!rst_n) gs_used <= 2'd2);

  a_gs_ready_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) gs_valid |-> gs_used != 2'd0);

  // H store ring
  a_hs_bound :
  assert property (@(posedge clk) disable iff (!rst_n) hs_used <= 7'(HS_DEPTH));

  a_hs_rel_held :
  assert property (@(posedge clk) disable iff (!rst_n) hs_rel |-> hs_used != '0);

  a_hs_write_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) hs_wr_en |-> hs_used != '0);

  // Intake invariants
  a_close_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) close_valid |=> !close_valid);

  a_list_bound :
  assert property (@(posedge clk) disable iff (!rst_n) intake_open |-> list_ptr <= list_total);

  a_prev_waiting_closed :
  assert property (@(posedge clk) disable iff (!rst_n) prev_waiting |-> !intake_open);

  a_missing_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ev_missing <= CTR_INC_W'(NRB_LIMIT));

endmodule
