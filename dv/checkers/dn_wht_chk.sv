// Whitening unit checker

module dn_wht_chk
  import dn_pkg::*;
#(
    parameter int NANT = 32,
    parameter int NLAYER = 8,
    parameter int WHT_MACS = 256,
    parameter int HS_SLOT_W = 7,
    parameter int BEAT_IDX_W = 4,
    parameter int CLOSE_W = 2,
    localparam int RSLOT_W = $clog2(QRING_DEPTH),
    localparam int LIDX_W = (NLAYER > 1) ? $clog2(NLAYER) : 1
) (
    input logic clk,
    input logic rst_n,

    // Ring
    input logic commit,
    input logic [RSLOT_W-1:0] commit_slot,
    input logic [SLOT_W-1:0] commit_tag,
    input logic [GIDX_W-1:0] commit_pos,
    input logic release_head,
    input logic [RSLOT_W:0] ring_count,
    input logic [RSLOT_W-1:0] head_idx,
    input logic stage_use,
    input logic [RSLOT_W-1:0] stage_idx,
    input logic issue_use,
    input logic [RSLOT_W-1:0] issue_idx,

    // Granules in and out
    input logic hin_valid,
    input dn_gran_hdr_t hin_hdr,
    input logic hin_take,
    input logic [LIDX_W-1:0] hin_col_a_idx,
    input logic [LIDX_W-1:0] hin_col_b_idx,
    input logic [NANT-1:0][CPLX_W-1:0] hin_col_a,
    input logic [NANT-1:0][CPLX_W-1:0] hin_col_b,
    input logic gram_valid,
    input dn_gran_hdr_t gram_hdr,
    input logic gram_take,
    input logic [LIDX_W-1:0] gram_col_a_idx,
    input logic [LIDX_W-1:0] gram_col_b_idx,
    input logic [NANT-1:0][CPLX_W-1:0] gram_col_a,
    input logic [NANT-1:0][CPLX_W-1:0] gram_col_b,
    input logic through,
    input logic through_q,
    input logic fetch_start,
    input logic mac_start,
    input logic fetch_last,

    // H store writes
    input logic b_wr_en,
    input logic b_wr_ready,
    input logic [HS_SLOT_W-1:0] b_wr_slot,
    input logic [BEAT_IDX_W-1:0] b_wr_beat,
    input logic [AXIS_IN_W-1:0] b_wr_data,

    // Closes
    input logic close_valid,
    input logic [SLOT_W-1:0] close_slot,
    input logic close_pop,
    input logic [CLOSE_W:0] close_used
);

  localparam int CLOSE_DEPTH = 2 ** CLOSE_W;

  // Ring occupancy and order
  a_commit_room :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> ring_count
      < (RSLOT_W + 1)'(QRING_DEPTH));

  a_commit_tail :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> commit_slot
      == RSLOT_W'(head_idx + ring_count));

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ring_count <= (RSLOT_W + 1)'(QRING_DEPTH));

  // Count slot numbers on past 255 by the closes and commits, so that a slot whose number
  // comes round again after a pause in traffic still orders after the old one
  logic order_valid;
  int order_slot;
  logic [GIDX_W-1:0] order_pos;
  int near_slot;
  int commit_slot_count;
  int close_slot_count;

  function automatic int count_on(int near, logic [SLOT_W-1:0] slot);
    logic [SLOT_W-1:0] step;
    step = slot - SLOT_W'(near);
    return near + int'($signed(step));
  endfunction

  assign commit_slot_count = count_on(near_slot, commit_tag);
  assign close_slot_count  = count_on(near_slot, close_slot);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_valid <= 1'b0;
      order_slot  <= 0;
      order_pos   <= '0;
      near_slot   <= 0;
    end else if (commit) begin
      order_valid <= 1'b1;
      order_slot  <= commit_slot_count;
      order_pos   <= commit_pos;
      near_slot   <= commit_slot_count;
    end else if (close_valid) begin
      near_slot <= close_slot_count;
    end
  end

  a_commit_list_order :
  assert property (@(posedge clk) disable iff (!rst_n) commit && order_valid |->
      (commit_slot_count > order_slot)
      || (commit_slot_count == order_slot && commit_pos > order_pos));

  // Release only committed entries that no granule in the array still reads
  a_release_committed :
  assert property (@(posedge clk) disable iff (!rst_n) release_head |-> ring_count != '0);

  a_release_unused :
  assert property (@(posedge clk) disable iff (!rst_n) release_head |-> !(stage_use
      && stage_idx == head_idx) && !(issue_use && issue_idx == head_idx));

  // Takes
  a_hin_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) hin_take |-> hin_valid);

  a_gram_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) gram_take |-> gram_valid);

  a_irc_take_finished :
  assert property (@(posedge clk) disable iff (!rst_n) hin_take && hin_hdr.irc |-> fetch_last);

  a_gram_head_stable :
  assert property (@(posedge clk) disable iff (!rst_n) gram_valid && !gram_take |=> gram_valid
      && $stable(
      gram_hdr
  ));

  // MMSE pass-through equivalence
  a_through_valid :
  assert property (@(posedge clk) disable iff (!rst_n) through && !hin_hdr.irc |-> gram_valid
      == hin_valid && gram_hdr == hin_hdr && hin_take == gram_take);

  a_through_reads :
  assert property (@(posedge clk) disable iff (!rst_n) through && !hin_hdr.irc |-> hin_col_a_idx
      == gram_col_a_idx && hin_col_b_idx == gram_col_b_idx);

  a_through_data :
  assert property (@(posedge clk) disable iff (!rst_n) through_q |-> gram_col_a == hin_col_a
      && gram_col_b == hin_col_b);

  a_irc_held :
  assert property (@(posedge clk) disable iff (!rst_n) through && hin_hdr.irc |-> !gram_valid);

  // H store write handshake
  a_hstore_hold :
  assert property (@(posedge clk) disable iff (!rst_n) b_wr_en && !b_wr_ready |=> b_wr_en
      && $stable(
      b_wr_slot
  ) && $stable(
      b_wr_beat
  ) && $stable(
      b_wr_data
  ));

  // Close queue room
  a_close_room :
  assert property (@(posedge clk) disable iff (!rst_n) close_valid |-> close_used
      < (CLOSE_W + 1)'(CLOSE_DEPTH) || close_pop)
  else $fatal(1, "dn_wht: close queue overflow");

  // Time an IRC granule that starts in an empty unit up to its offer to the Gram unit
  localparam int LATENCY = wht_latency(NANT, NLAYER, WHT_MACS);

  int cycle;
  int start_cycle;
  bit timing;
  int latencies_timed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timing <= 1'b0;
      latencies_timed <= 0;
    end else if (!timing) begin
      if (fetch_start && through) begin
        timing <= 1'b1;
        start_cycle <= cycle;
      end
    end else if (gram_valid) begin
      timing <= 1'b0;
      latencies_timed <= latencies_timed + 1;
      a_latency :
      assert (cycle - start_cycle == LATENCY)
      else
        $error(
            "dn_wht: IRC granule offered %0d cycles after its start, wht_latency is %0d",
            cycle - start_cycle,
            LATENCY
        );
    end
  end

  // Space the MAC passes at least wht_interval apart
  localparam int INTERVAL = wht_interval(NANT, NLAYER, WHT_MACS);

  bit start_seen;
  int last_start;
  int intervals_met;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_seen <= 1'b0;
      intervals_met <= 0;
    end else if (mac_start) begin
      start_seen <= 1'b1;
      last_start <= cycle;
      if (start_seen) begin
        a_interval :
        assert (cycle - last_start >= INTERVAL)
        else
          $error(
              "dn_wht: MAC passes started %0d cycles apart, wht_interval is %0d",
              cycle - last_start,
              INTERVAL
          );
        if (cycle - last_start == INTERVAL) begin
          intervals_met <= intervals_met + 1;
        end
      end
    end
  end

  final
    $display(
        "dn_wht_chk: %0d IRC granules timed against wht_latency, %0d MAC passes at wht_interval",
        latencies_timed,
        intervals_met
    );

endmodule
