// Symbol buffer checker

module dn_rx_chk
  import dn_pkg::*;
#(
    parameter int DEPTH = 3276,
    parameter int PTR_W = 12,
    parameter int CNT_W = 12
) (
    input logic clk,
    input logic rst_n,

    input logic s_tready,

    input logic re_valid,
    input logic re_ready,
    input logic re_last,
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
    input logic [CNT_W-1:0] held
);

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

endmodule
