// Symbol buffer checker

module dn_rx_chk
  import dn_pkg::*;
#(
    parameter int DEPTH = 3276,
    parameter int PTR_W = 12,
    parameter int CNT_W = 12,
    parameter int TS_W = 20,
    parameter int BEATS = 2,
    localparam int BEAT_IDX_W = (BEATS > 1) ? $clog2(BEATS) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic s_tready,

    input logic re_valid,
    input logic re_ready,
    input logic re_last,
    input logic [BEAT_IDX_W-1:0] re_beat,
    input logic [AXIS_IN_W-1:0] re_data,
    input logic [FLAG_W-1:0] re_flags,
    input logic re_bank,
    input logic [SLOT_W-1:0] re_slot,
    input logic [EPOCH_W-1:0] re_epoch,
    input logic [GIDX_W-1:0] re_gidx,
    input logic re_alloc_last,
    input logic abort_start,

    input logic wr_en,
    input logic rd_go,
    input logic [PTR_W-1:0] wptr,
    input logic [PTR_W-1:0] rptr,
    input logic [CNT_W-1:0] ram_count,
    input logic [CNT_W-1:0] held,
    input logic space,

    input logic re_done,
    input logic [3:0] stage_valid,
    input logic t3_valid,
    input logic t3_store,
    input logic t3_stale,
    input logic [TS_W-1:0] t3_deadline,
    input logic [TS_W-1:0] now,
    input logic uncovered,
    input logic head_valid
);

  // An RE past its deadline that is the oldest in the block leaves within this many cycles
  // of the output being ready. formal/dn_rxbuf proves it at one and two beats per RE. This
  // checker learns the deadline in the third tagging stage, so it may start counting later
  // than the proof does.
  localparam int LEAVE_BOUND = 4 + BEATS;

  // Keep the sample input closed in reset
  a_reset_tready :
  assert property (@(posedge clk) !rst_n |-> !s_tready)
  else $fatal(1, "dn_rx: s_axis_smp_tready high in reset");

  // Hold an offered RE beat until it is taken
  a_re_held :
  assert property (@(posedge clk) disable iff (!rst_n) re_valid && !re_ready |=> re_valid)
  else $fatal(1, "dn_rx: RE beat withdrawn");

  a_re_stable :
  assert property (@(posedge clk) disable iff (!rst_n) re_valid && !re_ready |=> $stable(
      re_data
  ) && $stable(
      re_slot
  ) && $stable(
      re_epoch
  ) && $stable(
      re_gidx
  ) && $stable(
      re_alloc_last
  ) && $stable(
      re_last
  ))
  else $fatal(1, "dn_rx: RE beat changed while stalled");

  // Only an abort start may turn an offered RE into an aborted one
  a_re_decision_stable :
  assert property (@(posedge clk) disable iff (!rst_n) re_valid && !re_ready |=> abort_start || (
      $stable(
      re_flags
  ) && $stable(
      re_bank
  )))
  else $fatal(1, "dn_rx: release decision changed while stalled");

  a_re_abort_flags :
  assert property (@(posedge clk) disable iff (!rst_n) re_valid && !re_ready ##1 abort_start
      && !$stable(
      re_flags
  ) |-> re_flags[FLAG_ABORTED])
  else $fatal(1, "dn_rx: stalled RE changed without being aborted");

  // Never overrun or underrun the buffer
  a_no_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> ram_count < CNT_W'(DEPTH))
  else $fatal(1, "dn_rx: write into a full buffer");

  a_no_underrun :
  assert property (@(posedge clk) disable iff (!rst_n) rd_go |-> ram_count != '0)
  else $fatal(1, "dn_rx: read from an empty buffer");

  a_held_bound :
  assert property (@(posedge clk) disable iff (!rst_n) held <= CNT_W'(DEPTH))
  else $fatal(1, "dn_rx: more REs held than the buffer holds");

  // Keep the pointers, occupancy and input flow control consistent
  logic [  PTR_W:0] wptr_sum;
  logic [PTR_W-1:0] wptr_expect;

  assign wptr_sum = (PTR_W + 1)'(rptr) + (PTR_W + 1)'(ram_count);
  assign wptr_expect = PTR_W'((wptr_sum >= (PTR_W + 1)'(DEPTH)) ? wptr_sum - (PTR_W + 1)'(DEPTH)
      : wptr_sum);

  a_ptr_count :
  assert property (@(posedge clk) disable iff (!rst_n) rptr < PTR_W'(DEPTH) && wptr == wptr_expect)
  else $fatal(1, "dn_rx: pointers disagree with the occupancy");

  logic [CNT_W:0] stage_count;

  assign stage_count = (CNT_W + 1)'($countones(stage_valid));

  a_held_stages :
  assert property (@(posedge clk) disable iff (!rst_n)
      (CNT_W + 1)'(held) == stage_count + (CNT_W + 1)'(ram_count))
  else $fatal(1, "dn_rx: held count disagrees with the tagging stages and the RAM");

  a_space :
  assert property (@(posedge clk) disable iff (!rst_n) space == (held < CNT_W'(DEPTH)))
  else $fatal(1, "dn_rx: input space flag disagrees with the held count");

  // Offer only a loaded output register, and its beats in order
  logic [BEAT_IDX_W-1:0] out_beat_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_beat_q <= '0;
    end else if (re_valid && re_ready) begin
      out_beat_q <= re_last ? '0 : out_beat_q + 1'b1;
    end
  end

  a_offer_head :
  assert property (@(posedge clk) disable iff (!rst_n) re_valid |-> head_valid)
  else $fatal(1, "dn_rx: RE offered with the output register empty");

  a_beat_order :
  assert property (@(posedge clk) disable iff (!rst_n) re_valid |-> re_beat == out_beat_q)
  else $fatal(1, "dn_rx: RE beats out of order");

  // Carry a sequence tag through a shadow of the buffer
  logic [31:0] seq_mem[DEPTH];
  logic [31:0] wr_seq_q;
  logic [31:0] rd_seq_q;
  logic [31:0] head_seq_q;
  logic [31:0] out_seq_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_seq_q  <= '0;
      rd_seq_q  <= '0;
      out_seq_q <= '0;
    end else begin
      if (wr_en) begin
        seq_mem[wptr] <= wr_seq_q;
        wr_seq_q <= wr_seq_q + 1;
      end
      if (rd_go) begin
        head_seq_q <= seq_mem[rptr];
        rd_seq_q   <= rd_seq_q + 1;
      end
      if (re_valid && re_ready && re_last) begin
        out_seq_q <= out_seq_q + 1;
      end
    end
  end

  a_read_order :
  assert property (@(posedge clk) disable iff (!rst_n) rd_go |-> seq_mem[rptr] == rd_seq_q)
  else $fatal(1, "dn_rx: buffer read out of order");

  a_out_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      re_valid && re_ready && re_last |-> head_seq_q == out_seq_q)
  else $fatal(1, "dn_rx: RE left out of order");

  // Account for every RE: in the tagging stages, consumed as uncovered, stored or left
  logic [63:0] done_q;
  logic [63:0] uncovered_q;
  logic [63:0] left_q;
  logic [63:0] stored_q;
  logic leave;

  assign leave = re_valid && re_ready && re_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_q <= '0;
      uncovered_q <= '0;
      left_q <= '0;
      stored_q <= '0;
    end else begin
      done_q <= done_q + 64'(re_done);
      uncovered_q <= uncovered_q + 64'(uncovered);
      left_q <= left_q + 64'(leave);
      stored_q <= stored_q + 64'(wr_en);
    end
  end

  a_no_loss :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_q == stored_q + uncovered_q + 64'($countones(
      stage_valid
  )))
  else $fatal(1, "dn_rx: RE lost or duplicated in tagging");

  a_stored_left :
  assert property (@(posedge clk) disable iff (!rst_n)
      stored_q - left_q == 64'(ram_count) + 64'(head_valid))
  else $fatal(1, "dn_rx: stored RE lost or duplicated in the buffer");

  // Follow the deadline of every RE that will be stored, in arrival order, rebuilt from the
  // stamps on a 64-bit cycle count. An RE of a symbol begun a budget before it is already due.
  localparam int TRACK = 4096;
  localparam int TRACK_W = $clog2(TRACK);

  logic [63:0] cycle_q;
  logic [63:0] due_mem[TRACK];
  logic [TRACK_W-1:0] due_ptr_q;
  logic [TRACK_W-1:0] old_ptr_q;
  logic [TRACK_W:0] tagged_q;
  logic [TS_W-1:0] due_gap;
  logic oldest_due;
  int wait_q;

  assign due_gap = now - t3_deadline;
  assign oldest_due = (tagged_q != '0) && (cycle_q >= due_mem[old_ptr_q]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle_q <= '0;
      due_ptr_q <= '0;
      old_ptr_q <= '0;
      tagged_q <= '0;
      wait_q <= 0;
    end else begin
      cycle_q <= cycle_q + 1;
      if (t3_valid && t3_store) begin
        due_mem[due_ptr_q] <= t3_stale ? cycle_q : cycle_q - 64'(signed'(due_gap));
        due_ptr_q <= due_ptr_q + 1'b1;
      end
      if (leave) begin
        old_ptr_q <= old_ptr_q + 1'b1;
      end
      tagged_q <= tagged_q + (TRACK_W + 1)'(t3_valid && t3_store) - (TRACK_W + 1)'(leave);
      if (leave || !re_ready || !oldest_due) begin
        wait_q <= 0;
      end else begin
        wait_q <= wait_q + 1;
      end
    end
  end

  a_leave_bound :
  assert property (@(posedge clk) disable iff (!rst_n) wait_q <= LEAVE_BOUND)
  else $fatal(1, "dn_rx: RE held past its deadline with the output ready");

endmodule
