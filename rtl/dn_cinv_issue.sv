// Covariance inverter sweep issue

module dn_cinv_issue
  import dn_cinv_pkg::*;
#(
    parameter  int NANT    = 32,
    parameter  int TERMS   = 1,
    localparam int COL_W   = $clog2(NANT),
    localparam int COUNT_W = COL_W + 1,
    localparam int GROUP_W = $clog2(NANT / TERMS)
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic          [        1:0]              start,
    input  logic          [        1:0][  COL_W-1:0] start_first_k,
    input  logic          [        1:0][COUNT_W-1:0] start_count,
    input  dn_sweep_cfg_t [        1:0]              start_cfg,
    output logic          [        1:0]              ready,
    output logic                                     issue,
    output logic                                     issue_tag,
    output logic          [GROUP_W-1:0]              issue_group,
    output logic                                     issue_first,
    output logic                                     issue_last,
    output logic          [  TERMS-1:0]              issue_kill,
    output dn_sweep_cfg_t                            issue_cfg
);

  localparam int TERM_SHIFT = $clog2(TERMS);

  // One context for each phase, the first taking every cycle it has work for
  logic [1:0] active_q;
  logic [1:0][GROUP_W-1:0] group_q;
  logic [1:0][COUNT_W-1:0] left_q;
  logic [1:0] first_q;
  logic signed [1:0][COUNT_W:0] low_q;
  logic signed [1:0][COUNT_W:0] high_q;
  dn_sweep_cfg_t [1:0] cfg_q;
  logic [1:0] issuing;

  assign issuing[0] = active_q[0];
  assign issuing[1] = active_q[1] && !active_q[0];

  for (genvar c = 0; c < 2; c++) begin : g_context
    logic signed [COUNT_W:0] last_k;

    assign ready[c] = !active_q[c] || (issuing[c] && left_q[c] == 1);
    assign last_k = $signed(
        (COUNT_W + 1)'(start_first_k[c])
    ) + $signed(
        (COUNT_W + 1)'(start_count[c])
    ) - 1;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        active_q[c] <= 1'b0;
      end else if (start[c] && ready[c]) begin
        active_q[c] <= 1'b1;
      end else if (issuing[c] && left_q[c] == 1) begin
        active_q[c] <= 1'b0;
      end
    end

    // An empty sweep issues one group with every term cleared
    always_ff @(posedge clk) begin
      if (start[c] && ready[c]) begin
        group_q[c] <= GROUP_W'(start_first_k[c] >> TERM_SHIFT);
        left_q[c] <= (start_count[c] == 0) ? COUNT_W'(1) :
            COUNT_W'((int'(last_k) >> TERM_SHIFT) - (int'(start_first_k[c]) >> TERM_SHIFT) + 1);
        low_q[c] <= $signed((COUNT_W + 1)'(start_first_k[c]));
        high_q[c] <= last_k;
        first_q[c] <= 1'b1;
        cfg_q[c] <= start_cfg[c];
      end else if (issuing[c]) begin
        group_q[c] <= group_q[c] + 1'b1;
        left_q[c]  <= left_q[c] - 1'b1;
        first_q[c] <= 1'b0;
      end
    end
  end

  // Issue from the selected context, clearing the terms outside its sweep
  assign issue = |active_q;
  assign issue_tag = !active_q[0];
  assign issue_group = group_q[issue_tag];
  assign issue_first = first_q[issue_tag];
  assign issue_last = left_q[issue_tag] == 1;
  assign issue_cfg = cfg_q[issue_tag];

  always_comb begin
    for (int b = 0; b < TERMS; b++) begin
      int k;
      k = int'(issue_group) * TERMS + b;
      issue_kill[b] = k < int'($signed(low_q[issue_tag])) || k > int'($signed(high_q[issue_tag]));
    end
  end

endmodule
