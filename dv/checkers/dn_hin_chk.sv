// Estimate ingress checker

module dn_hin_chk
  import dn_pkg::*;
#(
    parameter int BEATS = 16,
    parameter int COV_DEPTH = 80,
    localparam int COV_SLOT_W = $clog2(COV_DEPTH)
) (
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
    input logic front_take,
    input logic front_valid,

    input logic opening,
    input logic open_clear,
    input logic gran_done,
    input logic push_pending,

    input logic cov_wr_en,
    input logic [COV_SLOT_W-1:0] cov_wr_slot,
    input logic cov_push,
    input logic [COV_SLOT_W-1:0] cov_push_slot,
    // The checker reads the list fields of the push header only
    /* verilator lint_off UNUSEDSIGNAL */
    input dn_cov_hdr_t cov_hdr,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic cov_rel,
    input logic [COV_SLOT_W:0] cov_held,
    input logic cov_pushes_waiting,
    input logic cov_run_req,
    input logic cov_run_room,
    input logic cov_gran_accept,
    input logic cov_closing,
    input logic [2:0] cov_runq_count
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

  // A boundary can close an open intake and expire a waiting slot in one step
  a_missing_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ev_missing <= CTR_INC_W'(2 * NRB_LIMIT));

  // A held beat is judged once, so taking it with no new beat empties the register
  a_held_once :
  assert property (@(posedge clk) disable iff (!rst_n) front_take && !(tvalid && tready) |=>
      !front_valid)
  else $error("dn_hin_chk: held estimate beat kept after it was taken");

  // Covariance store slots are pushed in ring order and freed only when held
  logic [COV_SLOT_W-1:0] cov_expect_slot;
  logic [COV_SLOT_W-1:0] cov_free_slot;
  logic [  COV_SLOT_W:0] cov_pushed;
  logic [ COV_DEPTH-1:0] cov_occupied;

  function automatic logic [COV_SLOT_W-1:0] cov_next(input logic [COV_SLOT_W-1:0] slot);
    return (slot == COV_SLOT_W'(COV_DEPTH - 1)) ? '0 : slot + 1'b1;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n || abort_start) begin
      cov_expect_slot <= '0;
      cov_free_slot <= '0;
      cov_pushed <= '0;
      cov_occupied <= '0;
    end else begin
      if (cov_push) begin
        cov_expect_slot <= cov_next(cov_expect_slot);
        cov_occupied[cov_push_slot] <= 1'b1;
      end
      if (cov_rel) begin
        cov_free_slot <= cov_next(cov_free_slot);
        cov_occupied[cov_free_slot] <= 1'b0;
      end
      cov_pushed <= cov_pushed + (COV_SLOT_W + 1)'(cov_push) - (COV_SLOT_W + 1)'(cov_rel);
    end
  end

  a_cov_push_order :
  assert property (@(posedge clk) disable iff (!rst_n || abort_start) cov_push |->
      cov_push_slot == cov_expect_slot)
  else
    $error(
        "dn_hin_chk: push into store slot %0d, expected %0d, %p",
        cov_push_slot,
        cov_expect_slot,
        cov_hdr
    );

  a_cov_held_bound :
  assert property (@(posedge clk) disable iff (!rst_n) cov_held <= (COV_SLOT_W + 1)'(COV_DEPTH));

  a_cov_rel_held :
  assert property (@(posedge clk) disable iff (!rst_n || abort_start) cov_rel |-> cov_pushed != '0);

  a_cov_pushed_bound :
  assert property (@(posedge clk) disable iff (!rst_n || abort_start) cov_pushed <= cov_held);

  // Beats never overwrite a pushed entry that the inverter still holds
  a_cov_write_slot :
  assert property (@(posedge clk) disable iff (!rst_n || abort_start) cov_wr_en |->
      !cov_occupied[cov_wr_slot]);

  a_cov_push_free :
  assert property (@(posedge clk) disable iff (!rst_n || abort_start) cov_push |->
      !cov_occupied[cov_push_slot]);

  a_cov_push_run :
  assert property (@(posedge clk) disable iff (!rst_n) cov_push |-> cov_hdr.run != '0
      && (cov_hdr.missing || cov_hdr.run == GIDX_W'(1)));

  // Pushes of a slot cover its list from group 0 without a gap
  logic [SLOT_W-1:0] last_slot;
  logic [EPOCH_W-1:0] last_epoch;
  logic [GIDX_W:0] last_end;

  always_ff @(posedge clk) begin
    if (cov_push) begin
      last_slot  <= cov_hdr.slot;
      last_epoch <= cov_hdr.epoch;
      last_end   <= (GIDX_W + 1)'(cov_hdr.cov_pos) + (GIDX_W + 1)'(cov_hdr.run);
    end
  end

  a_cov_push_list :
  assert property (@(posedge clk) disable iff (!rst_n) cov_push |-> cov_hdr.cov_pos == '0
      || (cov_hdr.slot == last_slot && cov_hdr.epoch == last_epoch
      && (GIDX_W + 1)'(cov_hdr.cov_pos) == last_end))
  else
    $error(
        "dn_hin_chk: push of slot %0d group %0d after slot %0d up to group %0d",
        cov_hdr.slot,
        cov_hdr.cov_pos,
        last_slot,
        last_end
    );

  // A missing run is queued only with room in the queue
  a_cov_run_room :
  assert property (@(posedge clk) disable iff (!rst_n) cov_run_req |-> cov_run_room)
  else $error("dn_hin: missing run queue overflow");

  // Runs come only from accepted granules, which wait for room, and never from a close
  a_cov_run_source :
  assert property (@(posedge clk) disable iff (!rst_n) cov_run_req |-> cov_gran_accept
      && !cov_closing)
  else $error("dn_hin: missing run queued outside an accepted granule's judgment");

  a_cov_runq_bound :
  assert property (@(posedge clk) disable iff (!rst_n) cov_runq_count <= 3'd4)
  else $error("dn_hin: %0d missing runs queued, the queue holds 4", cov_runq_count);

  c_cov_runq_full :
  cover property (@(posedge clk) disable iff (!rst_n) cov_runq_count == 3'd4);

  c_cov_store_full :
  cover property (@(posedge clk) disable iff (!rst_n) cov_held == (COV_SLOT_W + 1)'(COV_DEPTH));

  c_cov_run_waits :
  cover property (@(posedge clk) disable iff (!rst_n) cov_pushes_waiting && !cov_push
      && cov_held == (COV_SLOT_W + 1)'(COV_DEPTH));

  c_cov_missing_push :
  cover property (@(posedge clk) disable iff (!rst_n) cov_push && cov_hdr.missing);

  a_abort_cov_empty :
  assert property (@(posedge clk) disable iff (!rst_n) abort_start |=> cov_held == '0
      && !cov_pushes_waiting && !cov_wr_en && !cov_push);

  // Intake and granule store timing of the cycle estimate
  int cycle;
  int open_from;
  bit open_timed;
  int last_beat;
  int offer_due;
  int opens_timed;
  int offers_timed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
    end
  end

  // Take a first beat exactly HIN_OPEN_CYCLES cycles after its intake starts to open, when
  // nothing else holds it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_timed  <= 1'b0;
      opens_timed <= 0;
    end else if (!open_timed) begin
      if (opening) begin
        open_timed <= 1'b1;
        open_from  <= cycle;
      end
    end else if (!open_clear) begin
      open_timed <= 1'b0;
    end else if (cycle == open_from + HIN_OPEN_CYCLES) begin
      open_timed  <= 1'b0;
      opens_timed <= opens_timed + 1;
      assert (front_take)
      else
        $error(
            "dn_hin_chk: first beat not taken %0d cycles after its intake opened, HIN_OPEN_CYCLES",
            HIN_OPEN_CYCLES
        );
    end else begin
      assert (!front_take)
      else
        $error(
            "dn_hin_chk: first beat taken %0d cycles after its intake opened, HIN_OPEN_CYCLES is %0d",
            cycle - open_from,
            HIN_OPEN_CYCLES
        );
    end
  end

  // Offer a granule that enters an empty store exactly HIN_READ_DELAY cycles after its last
  // beat. A granule of one beat waits for its intake decision, so only longer ones are timed.
  always_ff @(posedge clk) begin
    if (!rst_n || abort_start) begin
      offer_due <= -1;
      if (!rst_n) begin
        offers_timed <= 0;
      end
    end else begin
      if (tvalid && tready && tlast) begin
        last_beat <= cycle;
      end
      if (gran_done && (BEATS > 1) && !gs_valid && !push_pending) begin
        assert (last_beat == cycle - 1)
        else $error("dn_hin_chk: last beat of a granule held in the front register");
        offer_due <= last_beat + HIN_READ_DELAY;
      end
      if (offer_due >= 0 && cycle >= offer_due - 1) begin
        if (cycle == offer_due - 1) begin
          assert (!gs_valid)
          else $error("dn_hin_chk: granule offered before HIN_READ_DELAY");
        end else begin
          assert (gs_valid)
          else
            $error(
                "dn_hin_chk: granule not offered %0d cycles after its last beat, HIN_READ_DELAY",
                HIN_READ_DELAY
            );
          offer_due <= -1;
          offers_timed <= offers_timed + 1;
        end
      end
    end
  end

  final
    $display(
        "dn_hin_chk: %0d intake openings timed against HIN_OPEN_CYCLES, %0d granules against HIN_READ_DELAY",
        opens_timed,
        offers_timed
    );

  c_open_timed :
  cover property (@(posedge clk) disable iff (!rst_n)
      open_timed && open_clear && front_take && cycle == open_from + HIN_OPEN_CYCLES);
  c_offer_timed :
  cover property (@(posedge clk) disable iff (!rst_n) offer_due >= 0 && cycle == offer_due);

endmodule
