// Filter pass three, unbiased weights into bank words

module dn_filt_pass3
  import dn_pkg::*;
#(
    parameter int NLAYER = 8,
    parameter int GROUP = 1,
    parameter int NGROUP = 32,
    parameter int ROWS = 8,
    parameter int NENTRY = 8,
    parameter int EQ_ANT_PER_CYCLE = 16,
    parameter int NANT = 32,
    parameter int EXP_W = 14,
    localparam int ENTRY_W = $clog2(NENTRY),
    localparam int PARTS = NLAYER / ROWS,
    localparam int ROW_ADDR_W = $clog2(NENTRY * NGROUP * PARTS),
    localparam int GMROW_W = GROUP * ROWS * 2 * MANT_W,
    localparam int WORDS = NANT / EQ_ANT_PER_CYCLE,
    localparam int WORD_IDX_W = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input logic clk,
    input logic rst_n,

    // Entries whose gains are known, and the one taken
    input  logic [ NENTRY-1:0]                          ready,
    input  logic [ NENTRY-1:0][NLAYER-1:0][RECIP_W-1:0] gain_recip,
    input  logic [ NENTRY-1:0][NLAYER-1:0][  EXP_W-1:0] weight_shift,
    output logic                                        take,
    output logic [ENTRY_W-1:0]                          take_entry,

    // Normalized rows from pass two
    output logic                  gm_rd_en,
    output logic [ROW_ADDR_W-1:0] gm_rd_addr,
    input  logic [   GMROW_W-1:0] gm_rd_data,

    // Bank words, then the granule end in a cycle of its own
    output logic                                                     word_valid,
    output logic [   ENTRY_W-1:0]                                    word_entry,
    output logic [WORD_IDX_W-1:0]                                    word_idx,
    output logic [    NLAYER-1:0][EQ_ANT_PER_CYCLE-1:0][2*WGT_W-1:0] word,
    output logic                                                     meta_valid,
    output logic [   ENTRY_W-1:0]                                    meta_entry
);

  localparam int GROUP_IDX_W = (NGROUP > 1) ? $clog2(NGROUP) : 1;
  localparam int GROUPS_PER_WORD = EQ_ANT_PER_CYCLE / GROUP;
  localparam int LANES = GROUP * ROWS * 2;
  localparam int PART_W = (PARTS > 1) ? $clog2(PARTS) : 1;
  localparam int WP_W = MANT_W + RECIP_W;
  localparam int RE = 0;
  localparam int IM = 1;

  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic [ENTRY_W-1:0] entry;
    logic [GROUP_IDX_W-1:0] group;
    logic [PART_W-1:0] part;
  } tag_t;

  logic active_q;
  logic [GROUP_IDX_W-1:0] count_q;
  logic [PART_W-1:0] part_q;
  logic [ENTRY_W-1:0] entry_q;
  tag_t issue;
  tag_t tag_q[4];
  logic [NLAYER-1:0][RECIP_W-1:0] recip_q;
  logic [NLAYER-1:0][EXP_W-1:0] wshift_a_q;
  logic [NLAYER-1:0][EXP_W-1:0] wshift_b_q;
  logic [LANES-1:0][WP_W-1:0] wp_q;
  logic [LANES-1:0][EXP_W-1:0] wp_shift;
  logic [LANES-1:0][WGT_W-1:0] wm;
  logic [NLAYER-1:0][EQ_ANT_PER_CYCLE-1:0][2*WGT_W-1:0] word_q;
  logic word_write_q;
  logic word_last_q;
  logic [ENTRY_W-1:0] word_entry_q;
  logic [WORD_IDX_W-1:0] word_idx_q;
  logic meta_valid_q;
  logic [ENTRY_W-1:0] meta_entry_q;

  assign issue = '{
          valid: active_q,
          first: count_q == '0,
          last: (count_q == GROUP_IDX_W'(NGROUP - 1)) && (int'(part_q) == PARTS - 1),
          entry: entry_q,
          group: count_q,
          part: part_q
      };

  assign take = rst_n && !active_q && ready[entry_q];
  assign take_entry = entry_q;
  assign gm_rd_en = issue.valid;
  assign gm_rd_addr = (ROW_ADDR_W'(entry_q) * ROW_ADDR_W'(NGROUP) + ROW_ADDR_W'(count_q)) *
      ROW_ADDR_W'(PARTS) + ROW_ADDR_W'(part_q);

  // Issue the groups of each entry. A take comes only after a cycle without issue, which leaves
  // the meta write a cycle of its own.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      count_q  <= '0;
      part_q   <= '0;
      entry_q  <= '0;
      for (int i = 0; i < 4; i++) begin
        tag_q[i] <= '0;
      end
      word_write_q <= 1'b0;
      word_last_q  <= 1'b0;
      meta_valid_q <= 1'b0;
    end else begin
      if (take) begin
        active_q <= 1'b1;
        count_q  <= '0;
        part_q   <= '0;
      end else if (active_q) begin
        if (int'(part_q) == PARTS - 1) begin
          part_q  <= '0;
          count_q <= count_q + GROUP_IDX_W'(1);
        end else begin
          part_q <= part_q + PART_W'(1);
        end
        if (issue.last) begin
          active_q <= 1'b0;
          entry_q  <= entry_q + ENTRY_W'(1);
        end
      end
      tag_q[0] <= issue;
      for (int i = 1; i < 4; i++) begin
        tag_q[i] <= tag_q[i-1];
      end
      word_write_q <= tag_q[3].valid &&
          ((int'(tag_q[3].group) % GROUPS_PER_WORD) == GROUPS_PER_WORD - 1) &&
          (int'(tag_q[3].part) == PARTS - 1);
      word_last_q <= tag_q[3].valid && tag_q[3].last;
      meta_valid_q <= word_last_q;
    end
  end

  // Select the reciprocal and weight shift of the issuing entry ahead of their stages
  always_ff @(posedge clk) begin
    recip_q <= gain_recip[entry_q];
    wshift_a_q <= weight_shift[entry_q];
    wshift_b_q <= wshift_a_q;
  end

  // Multiply Gm by the gain reciprocal
  always_ff @(posedge clk) begin
    for (int n = 0; n < LANES; n++) begin
      logic signed [MANT_W-1:0] value;
      value = gm_rd_data[n*MANT_W+:MANT_W];
      wp_q[n] <= $signed(value) * $signed({1'b0, recip_q[int'(tag_q[0].part)*ROWS+(n/2)%ROWS]});
    end
  end

  always_comb begin
    for (int n = 0; n < LANES; n++) begin
      wp_shift[n] = wshift_b_q[int'(tag_q[1].part)*ROWS+(n/2)%ROWS];
    end
  end

  dn_filt_round #(
      .COUNT  (LANES),
      .IN_W   (WP_W),
      .OUT_W  (WGT_W),
      .SHIFT_W(EXP_W)
  ) u_round_weight (
      .clk(clk),
      .in_value(wp_q),
      .in_shift(wp_shift),
      .out_value(wm)
  );

  // Gather groups into one bank word
  always_ff @(posedge clk) begin
    if (tag_q[3].valid) begin
      for (int a = 0; a < GROUP; a++) begin
        for (int l = 0; l < NLAYER; l++) begin
          int position;
          int lane;
          position = (int'(tag_q[3].group) % GROUPS_PER_WORD) * GROUP + a;
          lane = (a * ROWS + l % ROWS) * 2;
          if ((l / ROWS) == int'(tag_q[3].part)) begin
            word_q[l][position] <= {wm[lane+IM], wm[lane+RE]};
          end
        end
      end
      word_idx_q   <= WORD_IDX_W'(int'(tag_q[3].group) / GROUPS_PER_WORD);
      word_entry_q <= tag_q[3].entry;
    end
    meta_entry_q <= word_entry_q;
  end

  assign word_valid = word_write_q;
  assign word_entry = word_entry_q;
  assign word_idx = word_idx_q;
  assign word = word_q;
  assign meta_valid = meta_valid_q;
  assign meta_entry = meta_entry_q;

endmodule
