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
    input logic hstore_overwrite,
    input logic hstore_wr_en,
    input logic white_wr_en,
    input logic white_wr_ready,
    input logic close_valid,
    input logic [SLOT_W-1:0] close_slot,
    input logic close_full,
    input logic close_pop,
    input logic close_any,
    input logic boundary,
    input logic [SLOT_W-1:0] cur_slot,
    input logic held,
    input logic acq_req,
    input logic acq_gnt,
    input logic lost,
    input logic bank_rel,
    input logic wr_en,
    input logic meta_en,
    input logic [FLAG_W-1:0] meta_flags,
    input logic [NLAYER_LIMIT-1:0][SINR_W-1:0] meta_sinr,
    input logic meta_missing,
    input logic singular_event,
    input logic comp_start,
    input logic comp_busy,
    input logic gain_due,
    input logic gain_irc,
    input logic gain_bi_ready,
    input logic [NENTRY-1:0] entry_busy,
    input logic [NENTRY-1:0] entry_ready,

    input logic start_other_slot,
    input logic abandon_overrun,
    input logic due_overflow,

    input logic gran_start,
    input logic start_clear,
    input logic acquire_clear,
    input logic slot_last_write,
    input logic release_clear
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

  // No write lands in a complete slot that pass one has not released
  a_hstore_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n) !hstore_overwrite);

  // The whitened port of the H store is ready exactly while the ingress is idle
  a_white_ready :
  assert property (@(posedge clk) disable iff (!rst_n) white_wr_ready == !hstore_wr_en);

  c_white_stall :
  cover property (@(posedge clk) disable iff (!rst_n) white_wr_en && !white_wr_ready);

  c_white_write :
  cover property (@(posedge clk) disable iff (!rst_n) white_wr_en && white_wr_ready);

  // IRC gain: a start finds the numerator unit free, and Bi is ready before pass two ends, so
  // the gain stage keeps the MMSE timing
  a_comp_free :
  assert property (@(posedge clk) disable iff (!rst_n) comp_start |-> !comp_busy);

  a_comp_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) gain_due && gain_irc |-> gain_bi_ready);

  // A granule of a missing group carries COV_MISSING alone and no SINR, and is not counted as
  // near-singular
  a_missing_meta :
  assert property (@(posedge clk) disable iff (!rst_n)
      meta_en && meta_missing |-> meta_flags == FLAG_W'(1 << FLAG_COV_MISSING) && meta_sinr == '0);

  a_missing_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      meta_en && !meta_missing |-> !meta_flags[FLAG_COV_MISSING]);

  a_singular_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      singular_event == (meta_en && meta_flags[FLAG_NEAR_SINGULAR]));

  a_close_room :
  assert property (@(posedge clk) disable iff (!rst_n) close_valid |-> !close_full || close_pop);

  // Keep a copy of the close queue with the expiry of each slot, tested on arrival and at every
  // boundary as the Interface chapter defines it
  localparam int SHADOW_DEPTH = 4;
  logic [SHADOW_DEPTH-1:0][SLOT_W-1:0] shadow_slot_q;
  logic [SHADOW_DEPTH-1:0] shadow_expired_q;
  logic [1:0] shadow_rd_q;
  logic [1:0] shadow_wr_q;
  logic [SLOT_W-1:0] shadow_head_age;
  logic shadow_head_expired;

  assign shadow_head_age = cur_slot - shadow_slot_q[shadow_rd_q];
  assign shadow_head_expired = shadow_expired_q[shadow_rd_q]
      || (boundary && (shadow_head_age > SLOT_W'(1)));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_rd_q <= '0;
      shadow_wr_q <= '0;
      shadow_expired_q <= '0;
    end else begin
      for (int i = 0; i < SHADOW_DEPTH; i++) begin
        if (boundary && ((cur_slot - shadow_slot_q[i]) > SLOT_W'(1))) begin
          shadow_expired_q[i] <= 1'b1;
        end
      end
      if (close_valid) begin
        shadow_slot_q[shadow_wr_q] <= close_slot;
        shadow_expired_q[shadow_wr_q] <= (cur_slot - close_slot) > SLOT_W'(1);
        shadow_wr_q <= shadow_wr_q + 2'd1;
      end
      if (close_pop) begin
        shadow_rd_q <= shadow_rd_q + 2'd1;
      end
    end
  end

  // No acquire is made for a queued close whose slot has expired
  a_acq_not_expired :
  assert property (@(posedge clk) disable iff (!rst_n) acq_req && close_any |-> !shadow_head_expired)
  else $error("dn_filt_chk: acquire made for a close whose slot has expired");

  c_expired_pop :
  cover property (@(posedge clk) disable iff (!rst_n) close_pop && close_any && shadow_head_expired
      && !held);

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

  // Check that granules follow the close order, by slot number and by count
  a_start_head_slot :
  assert property (@(posedge clk) disable iff (!rst_n) !start_other_slot)
  else $error("dn_filt_chk: granule started for a close of another slot number");

  a_abandon_count :
  assert property (@(posedge clk) disable iff (!rst_n) !abandon_overrun)
  else $error("dn_filt_chk: more granules dropped than the abandoned close counts");

  a_due_room :
  assert property (@(posedge clk) disable iff (!rst_n) !due_overflow)
  else $error("dn_filt_chk: granules due from abandoned slots overflow their count");

  // Granules in flight
  a_meta_alone :
  assert property (@(posedge clk) disable iff (!rst_n) meta_en |-> !wr_en);

  a_ready_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (entry_ready & ~entry_busy) == '0);

  // Start the head granule in the cycle it becomes available when the filter is idle and holds
  // the bank of its slot, and one cycle later when it is granted the bank in that cycle. The
  // second is the last cycle of IRING_HANDOFF, whose inverter side dn_inv_chk times.
  a_start_on_avail :
  assert property (@(posedge clk) disable iff (!rst_n) ring_avail && !$past(
      ring_avail
  ) && start_clear |-> gran_start)
  else $error("dn_filt_chk: idle filter did not start the granule at the ring head");

  a_start_on_grant :
  assert property (@(posedge clk) disable iff (!rst_n) ring_avail && !$past(
      ring_avail
  ) && acquire_clear |-> !gran_start ##1 gran_start)
  else $error("dn_filt_chk: idle filter did not start the granule the cycle after its bank grant");

  c_start_on_grant :
  cover property (@(posedge clk) disable iff (!rst_n) ring_avail && !$past(
      ring_avail
  ) && acquire_clear);

  c_start_on_avail :
  cover property (@(posedge clk) disable iff (!rst_n) ring_avail && !$past(
      ring_avail
  ) && start_clear);

  // Release the bank of a closed slot exactly WBANK_READY_CYCLES - 1 cycles after its last
  // write, when nothing else is loading. The bank reads READY one cycle after the release,
  // which dn_wbank_chk checks.
  int cycle;
  int release_due;
  int releases_timed;
  int starts_timed;
  int grants_timed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      starts_timed <= 0;
      grants_timed <= 0;
    end else if (ring_avail && !$past(ring_avail)) begin
      starts_timed <= starts_timed + int'(start_clear);
      grants_timed <= grants_timed + int'(acquire_clear);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      release_due <= -1;
      releases_timed <= 0;
    end else begin
      cycle <= cycle + 1;
      if (release_due >= 0 && !release_clear) begin
        release_due <= -1;
      end else if (release_due >= 0 && cycle < release_due) begin
        assert (!bank_rel)
        else $error("dn_filt_chk: bank released before WBANK_READY_CYCLES - 1");
      end else if (release_due >= 0) begin
        assert (bank_rel)
        else
          $error(
              "dn_filt_chk: bank not released %0d cycles after the last write, WBANK_READY_CYCLES - 1",
              WBANK_READY_CYCLES - 1
          );
        release_due <= -1;
        releases_timed <= releases_timed + 1;
      end
      if (slot_last_write) begin
        release_due <= cycle + WBANK_READY_CYCLES - 1;
      end
    end
  end

  // Release the output ring slot of a granule exactly Ld(L) - FILT_FREE_LEAD after its start
  int free_due;
  int frees_timed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_due <= -1;
      frees_timed <= 0;
    end else begin
      if (ring_rel && free_due >= 0) begin
        assert (cycle == free_due)
        else
          $error(
              "dn_filt_chk: output ring slot released %0d cycles from its due cycle, Ld(L) - FILT_FREE_LEAD",
              cycle - free_due
          );
        free_due <= -1;
        frees_timed <= frees_timed + 1;
      end
      if (gran_start) begin
        free_due <= cycle + filt_load_cycles(int'(ring_layers)) - FILT_FREE_LEAD;
      end
    end
  end

  final
    $display(
        "dn_filt_chk: %0d idle starts at the ring head, %0d after a bank grant, %0d bank releases and %0d output ring releases timed",
        starts_timed,
        grants_timed,
        releases_timed,
        frees_timed
    );

  c_release_timed :
  cover property (@(posedge clk) disable iff (!rst_n) slot_last_write);

endmodule
