// Register port and commit lock checks

module dn_cfg_chk
  import dn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic s_axil_awvalid,
    input logic s_axil_awready,
    input logic s_axil_wvalid,
    input logic s_axil_wready,
    input logic s_axil_bvalid,
    input logic s_axil_bready,
    input logic [1:0] s_axil_bresp,
    input logic s_axil_arvalid,
    input logic s_axil_arready,
    input logic s_axil_rvalid,
    input logic s_axil_rready,
    input logic [31:0] s_axil_rdata,
    input logic [1:0] s_axil_rresp,

    input dn_commit_state_e state_q,
    input dn_slot_cfg_t shadow_q,
    input dn_slot_cfg_t active_q,
    input dn_slot_cfg_t previous_q,
    input logic wr_en,
    input logic wr_shadow,
    input logic wr_error,

    input logic start,
    input logic done,
    input logic pending,
    input logic apply,
    input logic boundary
);

  // Shadow copy at the accepted commit write
  dn_slot_cfg_t snapshot;

  always_ff @(posedge clk) begin
    if (start) begin
      snapshot <= shadow_q;
    end
  end

  // Nothing is accepted or offered in reset
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready);

  a_no_valid_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axil_bvalid && !s_axil_rvalid);

  // Responses hold until taken
  a_bvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));

  a_rvalid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));

  // A write whose address and data arrive together takes effect in that cycle
  a_write_together :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_awvalid && s_axil_awready && s_axil_wvalid && s_axil_wready |-> wr_en);

  // One write and one read outstanding
  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> !s_axil_bvalid || s_axil_bready);

  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_arvalid && s_axil_arready |-> !s_axil_rvalid || s_axil_rready);

  // Commit state
  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n) state_q != 2'd3);

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> state_q == COMMIT_IDLE);

  a_done_validating :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> state_q == COMMIT_VALIDATING);

  a_pending_state :
  assert property (@(posedge clk) disable iff (!rst_n) pending == (state_q == COMMIT_PENDING));

  // Lock: no shadow write accepted and no shadow change from the commit write to apply or reject
  a_locked_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_en && wr_shadow && state_q != COMMIT_IDLE |-> wr_error);

  a_locked_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q != COMMIT_IDLE || start |=> shadow_q == $past(
      shadow_q
  ));

  a_locked_snapshot :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q != COMMIT_IDLE |-> shadow_q == snapshot);

  // Tables change only at a boundary, and the applied table is the one validated
  a_apply_table :
  assert property (@(posedge clk) disable iff (!rst_n) apply |=> active_q == $past(snapshot));

  a_active_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !apply |=> active_q == $past(active_q));

  a_previous_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !boundary |=> previous_q == $past(
      previous_q
  ));

  a_previous_roll :
  assert property (@(posedge clk) disable iff (!rst_n) boundary |=> previous_q == $past(active_q));

endmodule
