// Covariance inverter core checks

module dn_cinv_core_chk
  import dn_pkg::*;
#(
    parameter int NANT = 32,
    parameter int CINV_MACS = 128,
    localparam int COL_W = $clog2(NANT),
    localparam int BEAT_W = $clog2(cov_beats(NANT))
) (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic start_ready,
    input logic rd_en,
    input logic [BEAT_W-1:0] rd_beat,
    input logic raw_done,
    input logic q_wr_en,
    input logic [COL_W-1:0] q_wr_col,
    input logic q_done,
    input logic signed [QEXP_W-1:0] q_qexp,
    input logic q_singular
);

  localparam int LATENCY = cinv_latency(NANT, CINV_MACS);
  localparam int CONTEXTS = cinv_contexts(NANT, CINV_MACS);
  localparam int TERMS = cinv_terms(NANT, CINV_MACS);

  // A group in a loaded core waits for the reads and issues of every older group in flight, and
  // at each of its sweeps for one sweep already issuing. A read takes at most ceil(NANT / 16) + 7
  // cycles a column.
  localparam int READS = NANT * ((NANT + BEAT_LANES - 1) / BEAT_LANES + 7);
  localparam int SPAN = LATENCY + (CONTEXTS - 1) * (cinv_work(
      NANT, CINV_MACS
  ) + READS) + (3 * NANT + 1) * (NANT / TERMS);

  // Groups started and not done, started with raw reads open, and the next column
  int open;
  int raw_open;
  int next_col;
  int timer;
  bit timing;
  int timed;
  int cycle;
  bit waiting;
  int interval_max;
  int interval_min;
  int intervals;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open <= 0;
      raw_open <= 0;
      next_col <= 0;
      timing <= 1'b0;
      timer <= 0;
    end else begin
      open <= open + int'(start && start_ready) - int'(q_done);
      raw_open <= raw_open + int'(start && start_ready) - int'(raw_done);
      if (q_wr_en) begin
        next_col <= (int'(q_wr_col) == NANT - 1) ? 0 : int'(q_wr_col) + 1;
      end
      timer <= timer + 1;
      if (start && start_ready && open == 0) begin
        timing <= 1'b1;
        timer  <= 1;
      end else if (q_done || (start && start_ready)) begin
        timing <= 1'b0;
      end
    end
  end

  // Count the groups timed
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timed <= 0;
    end else if (q_done && timing && timer == LATENCY) begin
      timed <= timed + 1;
    end
  end

  // Spans from each start that waited for start_ready back to the start a full set of contexts
  // earlier, whose context it takes
  int started;
  int start_cycle[CONTEXTS];
  int span;

  assign span = cycle - start_cycle[started%CONTEXTS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      started <= 0;
      waiting <= 1'b0;
      interval_max <= 0;
      interval_min <= 0;
      intervals <= 0;
    end else begin
      cycle   <= cycle + 1;
      waiting <= start && !start_ready;
      if (start && start_ready) begin
        started <= started + 1;
        start_cycle[started%CONTEXTS] <= cycle;
        if (waiting && started >= CONTEXTS) begin
          intervals <= intervals + 1;
          if (span > interval_max) interval_max <= span;
          if (intervals == 0 || span < interval_min) interval_min <= span;
        end
      end
    end
  end

  final begin
    $display(
        "dn_cinv_core_chk: %0d waiting starts, %0d to %0d cycles after the start %0d earlier, bound %0d",
        intervals, interval_min, interval_max, CONTEXTS, SPAN);
    $display("dn_cinv_core_chk: %0d groups timed against cinv_latency %0d", timed, LATENCY);
  end

  // Control outputs are never unknown
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {start_ready, rd_en, raw_done, q_wr_en, q_done}
  ))
  else $error("dn_cinv_core_chk: unknown control output");

  // Reads stay inside the entry of a started group
  a_read_beat :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> int'(rd_beat) < cov_beats(NANT))
  else $error("dn_cinv_core_chk: read of beat %0d", rd_beat);

  a_read_open :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en || raw_done |-> raw_open > 0)
  else $error("dn_cinv_core_chk: raw read or release with no group open");

  // Columns in order, and q_done in the cycle after the last
  a_col_order :
  assert property (@(posedge clk) disable iff (!rst_n) q_wr_en |-> int'(q_wr_col) == next_col)
  else $error("dn_cinv_core_chk: column %0d written, %0d expected", q_wr_col, next_col);

  a_col_group :
  assert property (@(posedge clk) disable iff (!rst_n) q_wr_en || q_done |-> open > 0)
  else $error("dn_cinv_core_chk: inverse output with no group open");

  a_done_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      q_wr_en && int'(q_wr_col) == NANT - 1 |=> q_done)
  else $error("dn_cinv_core_chk: no q_done after the last column");

  a_done_alone :
  assert property (@(posedge clk) disable iff (!rst_n) q_done |-> $past(
      q_wr_en && int'(q_wr_col) == NANT - 1
  ))
  else $error("dn_cinv_core_chk: q_done without a last column before it");

  a_result_known :
  assert property (@(posedge clk) disable iff (!rst_n) q_done |-> !$isunknown({q_qexp, q_singular}))
  else $error("dn_cinv_core_chk: unknown qexp or flag at q_done");

  // A group that starts in an idle core, with no group after it before its end, ends exactly
  // cinv_latency cycles later
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) timing && q_done |-> timer == LATENCY)
  else
    $error(
        "dn_cinv_core_chk: q_done %0d cycles after the start, cinv_latency is %0d", timer, LATENCY
    );

  a_latency_late :
  assert property (@(posedge clk) disable iff (!rst_n) timing |-> timer <= LATENCY)
  else $error("dn_cinv_core_chk: no q_done %0d cycles after the start", LATENCY);

  // A start that waited comes no later than SPAN after the start whose context it takes
  a_interval :
  assert property (@(posedge clk) disable iff (!rst_n)
      start && start_ready && waiting && started >= CONTEXTS |-> span <= SPAN)
  else
    $error(
        "dn_cinv_core_chk: start %0d cycles after the start %0d earlier, bound %0d",
        span,
        CONTEXTS,
        SPAN
    );

  // Start right after a group, and a raw release before the last column
  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) q_done ##1 (start && start_ready));

  c_raw_release :
  cover property (@(posedge clk) disable iff (!rst_n) raw_done);

endmodule
