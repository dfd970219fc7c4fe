// Slot timing and epoch checks

module dn_slot_chk
  import dn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic sym_strobe,
    input logic [SYM_W-1:0] sym_index,
    input logic [SLOT_W-1:0] slot_num,
    input logic [EPOCH_W-1:0] active_epoch,

    input logic pending,
    input logic apply,
    input dn_slot_ctx_t cur,
    input logic boundary_out,

    input logic abort_req,
    input logic cur_aborted,
    input logic prev_aborted
);

  logic boundary_now;

  assign boundary_now = sym_strobe && (sym_index == '0);

  // Apply only in a boundary cycle with a pending commit
  a_apply_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) apply |-> boundary_now && pending);

  a_apply_taken :
  assert property (@(posedge clk) disable iff (!rst_n) boundary_now && pending |-> apply);

  // Epoch moves only on apply, by one, wrapping
  a_epoch_step :
  assert property (@(posedge clk) disable iff (!rst_n) apply |=> active_epoch == EPOCH_W'($past(
      active_epoch
  ) + 1'b1));

  a_epoch_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !apply |=> $stable(active_epoch));

  // Context of the new slot from the next cycle
  a_context_roll :
  assert property (@(posedge clk) disable iff (!rst_n)
      boundary_now |=> boundary_out && cur.valid && cur.slot == $past(
      slot_num
  ) && cur.epoch == active_epoch);

  a_boundary_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) !boundary_now |=> !boundary_out);

  a_context_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !boundary_now |=> $stable(cur));

  // An abort ends the contexts of its accept cycle and spares a slot that starts in it
  a_abort_marks :
  assert property (@(posedge clk) disable iff (!rst_n)
      abort_req && !boundary_now |=> cur_aborted == cur.valid)
  else $fatal(1, "dn_slot: current context not aborted by the request");

  a_abort_new_slot :
  assert property (@(posedge clk) disable iff (!rst_n) boundary_now |=> !cur_aborted)
  else $fatal(1, "dn_slot: slot aborted as it starts");

  a_abort_rolls :
  assert property (@(posedge clk) disable iff (!rst_n)
      boundary_now && (cur_aborted || (abort_req && cur.valid)) |=> prev_aborted)
  else $fatal(1, "dn_slot: aborted slot lost its mark at the boundary");

  a_abort_kept :
  assert property (@(posedge clk) disable iff (!rst_n) cur_aborted && !boundary_now |=> cur_aborted)
  else $fatal(1, "dn_slot: aborted mark dropped within the slot");

endmodule
