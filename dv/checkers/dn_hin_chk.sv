// Estimate ingress checker

module dn_hin_chk
  import dn_pkg::*;
#(
    parameter int BEATS = 16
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

    input logic opening,
    input logic open_clear,
    input logic gran_done,
    input logic push_pending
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
