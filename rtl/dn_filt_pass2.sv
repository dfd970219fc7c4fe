// Filter pass two, normalized rows and gain sums

module dn_filt_pass2
  import dn_pkg::*;
#(
    parameter int NLAYER = 8,
    parameter int GROUP = 1,
    parameter int NGROUP = 32,
    parameter int ROWS = 8,
    parameter int NENTRY = 8,
    parameter int GW_W = 44,
    parameter int BW_W = 46,
    parameter int EXP_W = 14,
    localparam int ENTRY_W = $clog2(NENTRY),
    localparam int PARTS = NLAYER / ROWS,
    localparam int HROW_ADDR_W = $clog2(NENTRY * NGROUP),
    localparam int ROW_ADDR_W = $clog2(NENTRY * NGROUP * PARTS),
    localparam int HROW_W = GROUP * NLAYER * 2 * SMP_W,
    localparam int ROW_W = GROUP * ROWS * 2 * GW_W,
    localparam int GMROW_W = GROUP * ROWS * 2 * MANT_W
) (
    input logic clk,
    input logic rst_n,

    // Entries whose row shifts are known, and the one taken
    input  logic [ NENTRY-1:0]                        ready,
    input  logic [ NENTRY-1:0][NLAYER-1:0][EXP_W-1:0] row_shift,
    output logic                                      take,
    output logic [ENTRY_W-1:0]                        take_entry,

    // Rows from pass one
    output logic                   row_rd_en,
    output logic [ ROW_ADDR_W-1:0] row_rd_addr,
    output logic [HROW_ADDR_W-1:0] h_rd_addr,
    input  logic [     HROW_W-1:0] h_rd_data,
    input  logic [      ROW_W-1:0] gw_rd_data,

    // Normalized rows for pass three
    input  logic                  gm_rd_en,
    input  logic [ROW_ADDR_W-1:0] gm_rd_addr,
    output logic [   GMROW_W-1:0] gm_rd_data,

    // Gain sum and largest row magnitude of each layer, once per granule
    output logic                           sum_valid,
    output logic [ENTRY_W-1:0]             sum_entry,
    output logic [ NLAYER-1:0][  BW_W-1:0] sum_bw,
    output logic [ NLAYER-1:0][MANT_W-1:0] sum_gmax
);

  localparam int GROUP_IDX_W = (NGROUP > 1) ? $clog2(NGROUP) : 1;
  localparam int LANES = GROUP * ROWS * 2;
  localparam int PART_W = (PARTS > 1) ? $clog2(PARTS) : 1;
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

  typedef logic [GROUP-1:0][NLAYER-1:0][1:0][SMP_W-1:0] hgroup_t;
  typedef logic [GROUP-1:0][ROWS-1:0][1:0][SMP_W-1:0] hrows_t;
  typedef logic [GROUP-1:0][ROWS-1:0][1:0][MANT_W-1:0] gmgroup_t;

  function automatic logic [ROW_ADDR_W-1:0] row_addr(input logic [ENTRY_W-1:0] entry,
                                                     input logic [GROUP_IDX_W-1:0] group,
                                                     input logic [PART_W-1:0] part);
    return (ROW_ADDR_W'(entry) * ROW_ADDR_W'(NGROUP) + ROW_ADDR_W'(group)) * ROW_ADDR_W'(PARTS) +
        ROW_ADDR_W'(part);
  endfunction

  logic active_q;
  logic [GROUP_IDX_W-1:0] count_q;
  logic [PART_W-1:0] part_q;
  logic [ENTRY_W-1:0] entry_q;
  tag_t issue;
  tag_t tag_q[5];
  logic [NLAYER-1:0][EXP_W-1:0] shift_q;
  hgroup_t h2a_q;
  hrows_t h2_q;
  gmgroup_t gm;
  logic [LANES-1:0][GW_W-1:0] gm_in;
  logic [LANES-1:0][EXP_W-1:0] gm_shift;
  logic [LANES-1:0][MANT_W-1:0] gm_out;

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
  assign row_rd_en = issue.valid;
  assign row_rd_addr = row_addr(entry_q, count_q, part_q);
  assign h_rd_addr = HROW_ADDR_W'(entry_q) * HROW_ADDR_W'(NGROUP) + HROW_ADDR_W'(count_q);

  // Issue the groups of each entry in turn
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      count_q  <= '0;
      part_q   <= '0;
      entry_q  <= '0;
      for (int i = 0; i < 5; i++) begin
        tag_q[i] <= '0;
      end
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
      for (int i = 1; i < 5; i++) begin
        tag_q[i] <= tag_q[i-1];
      end
    end
  end

  // Select the row shifts of the issuing entry a cycle ahead of the rounding
  always_ff @(posedge clk) begin
    shift_q <= row_shift[entry_q];
    h2a_q   <= h_rd_data;
    for (int a = 0; a < GROUP; a++) begin
      for (int l = 0; l < ROWS; l++) begin
        h2_q[a][l] <= h2a_q[a][int'(tag_q[1].part)*ROWS+l];
      end
    end
  end

  // Round Gw to 24 bits by each row shift
  always_comb begin
    for (int n = 0; n < LANES; n++) begin
      gm_in[n] = gw_rd_data[n*GW_W+:GW_W];
      gm_shift[n] = shift_q[int'(tag_q[0].part)*ROWS+(n/2)%ROWS];
    end
  end

  dn_filt_round #(
      .COUNT  (LANES),
      .IN_W   (GW_W),
      .OUT_W  (MANT_W),
      .SHIFT_W(EXP_W)
  ) u_round_row (
      .clk(clk),
      .in_value(gm_in),
      .in_shift(gm_shift),
      .out_value(gm_out)
  );

  assign gm = gmgroup_t'(gm_out);

  localparam int GM_DEPTH = filt_buffer_depth(NENTRY * NGROUP * PARTS, GMROW_W, ROWS < NLAYER);
  localparam int GM_ADDR_W = $clog2(GM_DEPTH);

  dn_ram_1r1w #(
      .WIDTH(GMROW_W),
      .DEPTH(GM_DEPTH)
  ) u_gm (
      .clk(clk),
      .wr_en(tag_q[2].valid),
      .wr_addr(GM_ADDR_W'(row_addr(tag_q[2].entry, tag_q[2].group, tag_q[2].part))),
      .wr_data(GMROW_W'(gm)),
      .rd_en(gm_rd_en),
      .rd_addr(GM_ADDR_W'(gm_rd_addr)),
      .rd_data(gm_rd_data)
  );

  // Gain products re(Gm) re(Hn) and im(Gm) im(Hn), then their sums
  logic signed [MANT_W+SMP_W-1:0] gprod_q[GROUP][ROWS][2];
  logic signed [BW_W-1:0] gsum_q[ROWS];
  logic [ROWS-1:0][MANT_W-1:0] gmax_q;
  logic [NLAYER-1:0][MANT_W-1:0] gmax_acc_q;
  logic [NLAYER-1:0][BW_W-1:0] bw_acc_q;
  logic sum_valid_q;
  logic [ENTRY_W-1:0] sum_entry_q;
  logic [NLAYER-1:0][BW_W-1:0] sum_bw_q;

  always_ff @(posedge clk) begin
    for (int a = 0; a < GROUP; a++) begin
      for (int l = 0; l < ROWS; l++) begin
        gprod_q[a][l][RE] <= $signed(gm[a][l][RE]) * $signed(h2_q[a][l][RE]);
        gprod_q[a][l][IM] <= $signed(gm[a][l][IM]) * $signed(h2_q[a][l][IM]);
      end
    end
    for (int l = 0; l < ROWS; l++) begin
      logic [MANT_W-1:0] largest;
      largest = '0;
      for (int a = 0; a < GROUP; a++) begin
        for (int p = 0; p < 2; p++) begin
          logic signed [MANT_W-1:0] value;
          logic [MANT_W-1:0] magnitude;
          value = $signed(gm[a][l][p]);
          magnitude = value[MANT_W-1] ? MANT_W'(-value) : MANT_W'(value);
          if (magnitude > largest) begin
            largest = magnitude;
          end
        end
      end
      gmax_q[l] <= largest;
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < ROWS; l++) begin
      logic signed [BW_W-1:0] sum;
      sum = '0;
      for (int a = 0; a < GROUP; a++) begin
        sum = sum + BW_W'(gprod_q[a][l][RE]) - BW_W'(gprod_q[a][l][IM]);
      end
      gsum_q[l] <= sum;
    end
  end

  // Accumulate over the granule and hand the totals over after its last group
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sum_valid_q <= 1'b0;
    end else begin
      sum_valid_q <= tag_q[4].valid && tag_q[4].last;
    end
    for (int l = 0; l < NLAYER; l++) begin
      if (tag_q[3].valid && ((l / ROWS) == int'(tag_q[3].part)) &&
          (tag_q[3].first || (gmax_q[l%ROWS] > gmax_acc_q[l]))) begin
        gmax_acc_q[l] <= gmax_q[l%ROWS];
      end
    end
    for (int l = 0; l < NLAYER; l++) begin
      logic [BW_W-1:0] total;
      total = (tag_q[4].first ? '0 : bw_acc_q[l]) + gsum_q[l%ROWS];
      if ((l / ROWS) == int'(tag_q[4].part)) begin
        if (tag_q[4].valid) begin
          bw_acc_q[l] <= total;
        end
        sum_bw_q[l] <= total;
      end else begin
        sum_bw_q[l] <= bw_acc_q[l];
      end
    end
    sum_entry_q <= tag_q[4].entry;
  end

  // The row maximum settles one stage before the sum and holds until the next first group
  always_ff @(posedge clk) begin
    sum_gmax <= gmax_acc_q;
  end

  assign sum_valid = sum_valid_q;
  assign sum_entry = sum_entry_q;
  assign sum_bw = sum_bw_q;

endmodule
