// Filter handshake checker

module dn_filt_chk
  import dn_pkg::*;
#(
    parameter int NENTRY = 8
) (
    input logic clk,
    input logic rst_n,
    input logic ring_avail,
    input logic ring_rd_en,
    input logic ring_rel,
    input logic [3:0] ring_blk,
    input logic [LAYER_W-1:0] ring_layers,
    input logic hstore_rel,
    input logic hstore_empty,
    input logic close_valid,
    input logic close_full,
    input logic close_pop,
    input logic held,
    input logic acq_req,
    input logic acq_gnt,
    input logic lost,
    input logic bank_rel,
    input logic wr_en,
    input logic meta_en,
    input logic [NENTRY-1:0] entry_busy,
    input logic [NENTRY-1:0] entry_ready
);

  // Ring and H store
  a_ring_read :
  assert property (@(posedge clk) disable iff (!rst_n) ring_rd_en |-> ring_avail);

  a_ring_rel :
  assert property (@(posedge clk) disable iff (!rst_n) ring_rel |-> ring_avail);

  // Only upper blocks of the used block columns are read
  a_ring_upper :
  assert property (@(posedge clk) disable iff (!rst_n) ring_rd_en |-> ring_blk[3:2] <= ring_blk[1:0]);

  a_ring_used :
  assert property (@(posedge clk) disable iff (!rst_n)
      ring_rd_en |-> {2'b0, ring_blk[1:0], 1'b0} < 5'(ring_layers));

  a_hstore_rel :
  assert property (@(posedge clk) disable iff (!rst_n) hstore_rel |-> !hstore_empty);

  a_close_room :
  assert property (@(posedge clk) disable iff (!rst_n) close_valid |-> !close_full || close_pop);

  // Bank handshake, producer side
  a_acq_idle :
  assert property (@(posedge clk) disable iff (!rst_n) acq_req |-> !held);

  a_gnt_requested :
  assert property (@(posedge clk) disable iff (!rst_n) acq_gnt |-> acq_req);

  a_gnt_held :
  assert property (@(posedge clk) disable iff (!rst_n) acq_gnt && !lost |=> held);

  a_rel_held :
  assert property (@(posedge clk) disable iff (!rst_n) bank_rel |-> held && !lost);

  a_write_held :
  assert property (@(posedge clk) disable iff (!rst_n) (wr_en || meta_en) |-> held);

  a_lost_drops :
  assert property (@(posedge clk) disable iff (!rst_n) lost |=> !held);

  a_no_write_after_loss :
  assert property (@(posedge clk) disable iff (!rst_n) lost |=> !(wr_en || meta_en));

  // Granules in flight
  a_meta_alone :
  assert property (@(posedge clk) disable iff (!rst_n) meta_en |-> !wr_en);

  a_ready_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (entry_ready & ~entry_busy) == '0);

endmodule
