// Slot timing and commit apply

module dn_slot
  import dn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic               sym_strobe,
    input  logic [  SYM_W-1:0] sym_index,
    input  logic [ SLOT_W-1:0] slot_num,
    output logic [EPOCH_W-1:0] active_epoch,

    dn_cfg_if.slot    cfg_bus,
    dn_commit_if.slot commit_bus,
    dn_abort_if.slot  abort_bus
);

  logic boundary_now;
  logic [EPOCH_W-1:0] epoch_q;
  logic [EPOCH_W-1:0] epoch_next;
  dn_slot_ctx_t cur_q;
  dn_slot_ctx_t prev_q;
  logic boundary_q;
  logic cur_aborted_q;
  logic prev_aborted_q;
  logic start_q;
  logic gen_q;

  // Apply in the boundary cycle itself, so the tables and the epoch swap on one edge
  assign boundary_now = sym_strobe && (sym_index == '0);
  assign commit_bus.boundary = boundary_now;
  assign commit_bus.apply = boundary_now && commit_bus.pending;
  assign epoch_next = commit_bus.apply ? epoch_q + 1'b1 : epoch_q;

  // Count epochs and roll the slot contexts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      epoch_q <= '0;
      cur_q <= '0;
      prev_q <= '0;
      boundary_q <= 1'b0;
    end else begin
      epoch_q <= epoch_next;
      boundary_q <= boundary_now;
      if (boundary_now) begin
        prev_q <= cur_q;
        cur_q.valid <= 1'b1;
        cur_q.slot <= slot_num;
        cur_q.epoch <= epoch_next;
      end
    end
  end

  // End the slots begun before the accept cycle. A slot that starts in that cycle runs
  // normally, because its context is loaded on the same edge.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cur_aborted_q <= 1'b0;
      prev_aborted_q <= 1'b0;
      start_q <= 1'b0;
      gen_q <= 1'b0;
    end else begin
      start_q <= abort_bus.req;
      if (abort_bus.req) begin
        gen_q <= !gen_q;
      end
      if (boundary_now) begin
        prev_aborted_q <= cur_aborted_q || (abort_bus.req && cur_q.valid);
        cur_aborted_q  <= 1'b0;
      end else if (abort_bus.req) begin
        prev_aborted_q <= prev_q.valid;
        cur_aborted_q  <= cur_q.valid;
      end
    end
  end

  assign abort_bus.start = start_q;
  assign abort_bus.gen = gen_q;
  assign abort_bus.cur_aborted = cur_aborted_q;
  assign abort_bus.prev_aborted = prev_aborted_q;

  assign active_epoch = epoch_q;
  assign cfg_bus.cur = cur_q;
  assign cfg_bus.prev = prev_q;
  assign cfg_bus.boundary = boundary_q;

endmodule
