// Covariance inverter sweep issue

module dn_cinv_issue
  import dn_cinv_pkg::*;
#(
    parameter  int NANT    = 32,
    parameter  int TERMS   = 1,
    parameter  int CTX     = 2,
    localparam int COL_W   = $clog2(NANT),
    localparam int COUNT_W = COL_W + 1,
    localparam int CTX_W   = $clog2(CTX),
    localparam int GROUP_W = $clog2(NANT / TERMS)
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic          [    CTX-1:0]              req,
    input  logic          [  CTX_W-1:0]              oldest,
    input  logic          [    CTX-1:0][  COL_W-1:0] req_first_k,
    input  logic          [    CTX-1:0][COUNT_W-1:0] req_count,
    input  dn_sweep_cfg_t [    CTX-1:0]              req_cfg,
    output logic          [    CTX-1:0]              grant,
    output logic                                     issue,
    output logic          [  CTX_W-1:0]              issue_tag,
    output logic          [GROUP_W-1:0]              issue_group,
    output logic                                     issue_first,
    output logic                                     issue_last,
    output logic          [  TERMS-1:0]              issue_kill,
    output dn_sweep_cfg_t                            issue_cfg
);

  localparam int TERM_SHIFT = $clog2(TERMS);

  // One sweep at a time, issued back to back
  logic active_q;
  logic [CTX_W-1:0] tag_q;
  logic [GROUP_W-1:0] group_q;
  logic [COUNT_W-1:0] left_q;
  logic first_q;
  logic signed [COUNT_W:0] low_q;
  logic signed [COUNT_W:0] high_q;
  dn_sweep_cfg_t cfg_q;
  logic ready;
  logic take;
  logic [CTX_W-1:0] pick;
  logic [COL_W-1:0] first_k;
  logic [COUNT_W-1:0] count;
  logic signed [COUNT_W:0] last_k;

  assign ready = !active_q || left_q == 1;

  // Pick the oldest context that asks
  always_comb begin
    take = 1'b0;
    pick = oldest;
    for (int k = CTX - 1; k >= 0; k--) begin
      if (req[CTX_W'(int'(oldest)+k)]) begin
        take = ready;
        pick = CTX_W'(int'(oldest) + k);
      end
    end
    for (int c = 0; c < CTX; c++) begin
      grant[c] = take && pick == CTX_W'(c);
    end
  end

  assign first_k = req_first_k[pick];
  assign count   = req_count[pick];
  assign last_k  = $signed((COUNT_W + 1)'(first_k)) + $signed((COUNT_W + 1)'(count)) - 1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else if (take) begin
      active_q <= 1'b1;
    end else if (left_q == 1) begin
      active_q <= 1'b0;
    end
  end

  // An empty sweep issues one group with every term cleared
  always_ff @(posedge clk) begin
    if (take) begin
      tag_q <= pick;
      group_q <= GROUP_W'(first_k >> TERM_SHIFT);
      left_q <= (count == 0) ? COUNT_W'(1) :
          COUNT_W'((int'(last_k) >> TERM_SHIFT) - (int'(first_k) >> TERM_SHIFT) + 1);
      low_q <= $signed((COUNT_W + 1)'(first_k));
      high_q <= last_k;
      first_q <= 1'b1;
      cfg_q <= req_cfg[pick];
    end else if (active_q) begin
      group_q <= group_q + 1'b1;
      left_q  <= left_q - 1'b1;
      first_q <= 1'b0;
    end
  end

  // Issue the selected sweep, clearing the terms outside it
  assign issue = active_q;
  assign issue_tag = tag_q;
  assign issue_group = group_q;
  assign issue_first = first_q;
  assign issue_last = left_q == 1;
  assign issue_cfg = cfg_q;

  always_comb begin
    for (int b = 0; b < TERMS; b++) begin
      int k;
      k = int'(issue_group) * TERMS + b;
      issue_kill[b] = k < int'(low_q) || k > int'(high_q);
    end
  end

endmodule
