// Equalizer checker

module dn_eq_chk
  import dn_pkg::*;
#(
    parameter int FIFO_DEPTH = 32,
    parameter int FIFO_CNT_W = 6,
    parameter int RD_LAT = 2,
    parameter int ROUND_PASSES = 2,
    parameter int STEP_W = 1,
    parameter int WORD_IDX_W = 1
) (
    input logic clk,
    input logic rst_n,

    input logic eqo_valid,
    input logic eqo_ready,
    input logic [AXIS_OUT_W-1:0] eqo_data,
    input dn_out_user_t eqo_user,
    input logic eqo_last,

    input logic fifo_wr,
    input logic fifo_rd,
    input logic [FIFO_CNT_W-1:0] fifo_ram_count,
    input logic [FIFO_CNT_W-1:0] fifo_count,
    input logic [FIFO_CNT_W-1:0] inflight,

    input logic [1:0][1:0] state,
    input logic [1:0] held,
    input logic acq_req,
    input logic acq_bank,
    input logic acq_gnt,
    input logic rel,
    input logic rel_bank,
    input logic rd_en,
    input logic rd_bank,
    input logic [WORD_IDX_W-1:0] rd_word,
    input logic [STEP_W-1:0] step,
    input logic acc_done,
    input logic abort_start
);

  // Offer nothing after a reset edge
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !eqo_valid)
  else $fatal(1, "dn_eq: output valid after a reset edge");

  // Hold a stalled output beat
  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n) eqo_valid && !eqo_ready |=> eqo_valid)
  else $fatal(1, "dn_eq: output beat withdrawn");

  // The beat offered when an abort starts may turn into an aborted one, and nothing else
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n) eqo_valid && !eqo_ready |=> $stable(
      eqo_last
  ) && (($stable(
      eqo_data
  ) && $stable(
      eqo_user
  )) || (abort_start && (eqo_data == '0) && eqo_user.flags[FLAG_ABORTED])))
  else $fatal(1, "dn_eq: output beat changed while stalled");

  // Zero every RE that leaves with a zeroing flag, COV_MISSING among them
  localparam logic [FLAG_W-1:0] ZERO_FLAGS = FLAG_W'((1 << FLAG_EST_MISSING)
      | (1 << FLAG_EPOCH_MISMATCH) | (1 << FLAG_LATE) | (1 << FLAG_UNKNOWN_SLOT)
      | (1 << FLAG_ABORTED) | (1 << FLAG_TRUNCATED) | (1 << FLAG_COV_MISSING));

  a_flag_zeroed :
  assert property (@(posedge clk) disable iff (!rst_n)
      eqo_valid && ((eqo_user.flags & ZERO_FLAGS) != '0) |-> (eqo_data == '0)
      && (eqo_user.sinr == '0))
  else $fatal(1, "dn_eq: RE with a zeroing flag left with data or SINR");

  // Keep the output FIFO within its depth
  a_fifo_overrun :
  assert property (@(posedge clk) disable iff (!rst_n)
      fifo_wr |-> (fifo_ram_count < FIFO_CNT_W'(FIFO_DEPTH)) || fifo_rd)
  else $fatal(1, "dn_eq: write into a full output FIFO");

  a_fifo_underrun :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_rd |-> fifo_ram_count != '0)
  else $fatal(1, "dn_eq: read from an empty output FIFO");

  a_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      (FIFO_CNT_W + 1)'(inflight) + (FIFO_CNT_W + 1)'(fifo_count) <= (FIFO_CNT_W + 1)'(FIFO_DEPTH))
  else $fatal(1, "dn_eq: more REs in flight than the output FIFO holds");

  // Read and release only a held bank, acquire only a ready one
  a_read_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_en |-> held[rd_bank] || (acq_gnt && (acq_bank == rd_bank)))
  else $fatal(1, "dn_eq: weight read from a bank not held");

  a_release_held :
  assert property (@(posedge clk) disable iff (!rst_n) rel |-> held[rel_bank])
  else $fatal(1, "dn_eq: release of a bank not held");

  a_acquire_ready :
  assert property (@(posedge clk) disable iff (!rst_n) acq_req |-> state[acq_bank] == BANK_READY)
  else $fatal(1, "dn_eq: acquire of a bank that is not ready");

  // Remember reads whose weights have not returned
  logic [RD_LAT-1:0] pend_q;
  logic [RD_LAT-1:0] pend_bank_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pend_q <= '0;
    end else begin
      pend_q <= {pend_q[RD_LAT-2:0], rd_en};
    end
    pend_bank_q <= {pend_bank_q[RD_LAT-2:0], rd_bank};
  end

  a_release_after_reads :
  assert property (@(posedge clk) disable iff (!rst_n)
      rel |-> !((pend_q[0] && (pend_bank_q[0] == rel_bank))
                || (pend_q[RD_LAT-1] && (pend_bank_q[RD_LAT-1] == rel_bank))))
  else $fatal(1, "dn_eq: bank released with a read outstanding");

  a_release_not_read :
  assert property (@(posedge clk) disable iff (!rst_n) rel |-> !(rd_en && (rd_bank == rel_bank)))
  else $fatal(1, "dn_eq: bank released in the cycle it is read");

  // Read the same weight word in every layer step of a group
  a_step_word :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en && (step != '0) |-> $past(
      rd_en
  ) && (rd_word == $past(
      rd_word
  )))
  else $fatal(1, "dn_eq: layer step read a different weight word");

  // Finish REs no closer than the shared rounders take them
  localparam int SINCE_W = $clog2(ROUND_PASSES + 1) + 1;

  logic [SINCE_W-1:0] since_done_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_done_q <= SINCE_W'(ROUND_PASSES);
    end else if (acc_done) begin
      since_done_q <= SINCE_W'(1);
    end else if (since_done_q < SINCE_W'(ROUND_PASSES)) begin
      since_done_q <= since_done_q + 1'b1;
    end
  end

  a_round_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      acc_done |-> since_done_q >= SINCE_W'(ROUND_PASSES))
  else $fatal(1, "dn_eq: RE finished before the rounders took the last one");

endmodule
