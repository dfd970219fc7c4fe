// Commit validation timing checks

module dn_seq_chk
  import dn_pkg::*;
#(
    parameter int NRB_MAX = 273
) (
    input logic clk,
    input logic rst_n,

    input logic start,
    input logic busy,
    input logic done,
    input logic ok,
    input logic estimate_busy,
    input logic budget_step,
    input dn_slot_drv_t derived,
    input dn_slot_cfg_t shadow
);

  // A request while busy would be lost
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy);

  // Exactly VAL_CYCLES from the request to pending
  a_done_time :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> ##(VAL_CYCLES-1) done);

  // The cycle estimate has ended when the result is reported
  a_estimate_ended :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> !estimate_busy);

  // The budget fault is taken from the estimate in this step
  a_estimate_ended_budget :
  assert property (@(posedge clk) disable iff (!rst_n) budget_step |-> !estimate_busy);

  a_done_busy :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> busy);

  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !busy);

  // The shadow copy holds while it is read, and the result holds until the next request
  a_shadow_stable :
  assert property (@(posedge clk) disable iff (!rst_n) busy |=> $stable(shadow));

  // An accepted table lists no more covariance groups than the store holds, and each
  // allocation's groups lie inside the list
  a_cov_total :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && ok |-> 32'(derived.cov_total) <= 32'(cov_groups_max(NRB_MAX)));

  for (genvar a = 0; a < NALLOC; a++) begin : g_cov_alloc
    a_cov_inside :
    assert property (@(posedge clk) disable iff (!rst_n)
        done && ok |-> 32'(derived.alloc[a].cov_base) + 32'(derived.alloc[a].cov_count)
        <= 32'(derived.cov_total));

    a_cov_mmse :
    assert property (@(posedge clk) disable iff (!rst_n)
        done && ok && !(shadow.alloc[a].enable && shadow.alloc[a].irc) |->
        derived.alloc[a].cov_count == '0);
  end

  a_derived_held :
  assert property (@(posedge clk) disable iff (!rst_n) !busy && !start |=> $stable(derived));

endmodule
