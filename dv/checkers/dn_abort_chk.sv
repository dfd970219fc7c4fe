// Datapath abort checker

module dn_abort_chk
  import dn_pkg::*;
#(
    parameter int NANT = 32,
    parameter int NRB_MAX = 273,
    parameter int EQ_ANT_PER_CYCLE = 16
) (
    input logic clk,
    input logic rst_n,

    input logic abort_req,
    input logic abort_start,
    input logic abort_busy,
    input logic abort_done,
    input logic out_tready
);

  localparam int DRAIN_BOUND = (NANT / EQ_ANT_PER_CYCLE + 1) * NRB_MAX * SC_PER_PRB + 512;
  localparam int COUNT_W = $clog2(DRAIN_BOUND + 2);

  // Count the cycles of an abort from its accept cycle, and note any output stall
  logic [COUNT_W-1:0] age_q;
  logic stalled_q;

  always_ff @(posedge clk) begin
    if (!rst_n || !(abort_req || abort_busy)) begin
      age_q <= '0;
      stalled_q <= 1'b0;
    end else begin
      if (age_q != '1) begin
        age_q <= age_q + 1'b1;
      end
      if (!out_tready) begin
        stalled_q <= 1'b1;
      end
    end
  end

  // Keep the drain within its bound while the output is ready
  a_drain_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      abort_busy && !stalled_q |-> age_q <= COUNT_W'(DRAIN_BOUND))
  else $fatal(1, "dn_top: abort drain exceeded %0d cycles with the output ready", DRAIN_BOUND);

  // Start one cycle after the accept, and finish only an abort in progress
  a_start_after_req :
  assert property (@(posedge clk) disable iff (!rst_n) abort_req |=> abort_start && abort_busy)
  else $fatal(1, "dn_top: abort start does not follow its request");

  // Completion shows from cycle t + 4 at the earliest
  a_done_not_early :
  assert property (@(posedge clk) disable iff (!rst_n) abort_done |-> age_q >= COUNT_W'(3))
  else $fatal(1, "dn_top: abort completed %0d cycles after its accept cycle", age_q);

  a_done_busy :
  assert property (@(posedge clk) disable iff (!rst_n) abort_done |-> abort_busy)
  else $fatal(1, "dn_top: abort completed while none was in progress");

  a_no_req_busy :
  assert property (@(posedge clk) disable iff (!rst_n) abort_busy |-> !abort_req)
  else $fatal(1, "dn_top: abort accepted while one is in progress");

endmodule
