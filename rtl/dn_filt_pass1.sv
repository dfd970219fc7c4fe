// Filter pass one, G rows and row shifts

module dn_filt_pass1
  import dn_pkg::*;
#(
    parameter int NLAYER = 8,
    parameter int GROUP = 1,
    parameter int NGROUP = 32,
    parameter int ROWS = 8,
    parameter int TERMS = 8,
    parameter int NENTRY = 8,
    parameter int GW_W = 44,
    parameter int EXP_W = 14,
    localparam int ENTRY_W = $clog2(NENTRY),
    localparam int GROUP_IDX_W = (NGROUP > 1) ? $clog2(NGROUP) : 1,
    localparam int BEATS = (NGROUP * GROUP * NLAYER) / BEAT_LANES,
    localparam int BEAT_IDX_W = (BEATS > 1) ? $clog2(BEATS) : 1,
    localparam int PARTS = NLAYER / ROWS,
    localparam int HROW_ADDR_W = $clog2(NENTRY * NGROUP),
    localparam int ROW_ADDR_W = $clog2(NENTRY * NGROUP * PARTS),
    localparam int HROW_W = GROUP * NLAYER * 2 * SMP_W,
    localparam int ROW_W = GROUP * ROWS * 2 * GW_W
) (
    input logic clk,
    input logic rst_n,

    // Granule start, with the inverse that stays valid for one cycle after it
    input  logic                                            start,
    input  logic [ENTRY_W-1:0]                              start_entry,
    input  logic [LAYER_W-1:0]                              start_layers,
    input  logic [ HEXP_W-1:0]                              start_hexp,
    input  logic [ NLAYER-1:0][NLAYER-1:0][1:0][MANT_W-1:0] start_mi,
    output logic                                            idle,
    output logic                                            mi_taken,

    // H store reads
    output logic                  hstore_rd_en,
    output logic [BEAT_IDX_W-1:0] hstore_beat,
    output logic                  hstore_done,
    input  logic [ AXIS_IN_W-1:0] hstore_rd_data,

    // Rows for pass two
    input  logic                   row_rd_en,
    input  logic [ ROW_ADDR_W-1:0] row_rd_addr,
    input  logic [HROW_ADDR_W-1:0] h_rd_addr,
    output logic [     HROW_W-1:0] h_rd_data,
    output logic [      ROW_W-1:0] gw_rd_data,

    // Row shift of each layer, once per granule
    output logic                          shift_valid,
    output logic [ENTRY_W-1:0]            shift_entry,
    output logic [ NLAYER-1:0][EXP_W-1:0] shift
);

  localparam int GROUP_LANES = GROUP * NLAYER;
  localparam int GROUPS_PER_BEAT = BEAT_LANES / GROUP_LANES;
  localparam bit STRADDLE = (BEAT_LANES % GROUP_LANES) != 0;
  localparam int LANE_W = $clog2(BEAT_LANES);
  localparam int WINDOW_LANES = STRADDLE ? 2 * BEAT_LANES : BEAT_LANES;
  localparam int OFFSET_W = $clog2(WINDOW_LANES);
  localparam int HENTRY_W = $clog2(BEATS * BEAT_LANES);
  localparam int LEN_W = 7;
  localparam int STEPS = NLAYER / TERMS;
  localparam bit NARROW = (ROWS < NLAYER) || (TERMS < NLAYER);
  localparam int PART_W = (PARTS > 1) ? $clog2(PARTS) : 1;
  localparam int STEP_W = (STEPS > 1) ? $clog2(STEPS) : 1;
  localparam int RE = 0;
  localparam int IM = 1;

  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic [ENTRY_W-1:0] entry;
    logic [GROUP_IDX_W-1:0] group;
    logic [PART_W-1:0] part;
    logic [STEP_W-1:0] step;
  } tag_t;

  typedef logic [GROUP-1:0][NLAYER-1:0][1:0][SMP_W-1:0] hgroup_t;
  typedef logic [GROUP-1:0][ROWS-1:0][1:0][GW_W-1:0] rowgroup_t;

  function automatic logic [ROW_ADDR_W-1:0] row_addr(input logic [ENTRY_W-1:0] entry,
                                                     input logic [GROUP_IDX_W-1:0] group,
                                                     input logic [PART_W-1:0] part);
    return (ROW_ADDR_W'(entry) * ROW_ADDR_W'(NGROUP) + ROW_ADDR_W'(group)) * ROW_ADDR_W'(PARTS) +
        ROW_ADDR_W'(part);
  endfunction

  function automatic logic [HROW_ADDR_W-1:0] hrow_addr(input logic [ENTRY_W-1:0] entry,
                                                       input logic [GROUP_IDX_W-1:0] group);
    return HROW_ADDR_W'(entry) * HROW_ADDR_W'(NGROUP) + HROW_ADDR_W'(group);
  endfunction

  logic active_q;
  logic take_q;
  logic [GROUP_IDX_W-1:0] count_q;
  logic [PART_W-1:0] part_q;
  logic [STEP_W-1:0] step_q;
  logic group_end;
  logic [ENTRY_W-1:0] entry_q;
  logic [LAYER_W-1:0] layers_q;
  logic [HEXP_W-1:0] hexp_q;
  logic [NLAYER-1:0][NLAYER-1:0][1:0][MANT_W-1:0] mi_q;
  tag_t issue;
  tag_t tag_q[7];
  hgroup_t hgroup_q;
  logic gw_valid;
  rowgroup_t gw;

  // A group ends with the last term step of its last row block
  assign group_end = (int'(part_q) == PARTS - 1) && (int'(step_q) == STEPS - 1);

  assign issue = '{
          valid: active_q,
          first: count_q == '0,
          last: (count_q == GROUP_IDX_W'(NGROUP - 1)) && group_end,
          entry: entry_q,
          group: count_q,
          part: part_q,
          step: step_q
      };

  assign idle = !active_q && !take_q;
  assign mi_taken = take_q;
  assign hstore_rd_en = issue.valid;
  assign hstore_done = issue.valid && issue.last;

  // Issue every antenna group of one granule
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      take_q   <= 1'b0;
      count_q  <= '0;
      part_q   <= '0;
      step_q   <= '0;
      entry_q  <= '0;
      for (int i = 0; i < 7; i++) begin
        tag_q[i] <= '0;
      end
    end else begin
      take_q <= start;
      if (start) begin
        active_q <= 1'b1;
        count_q  <= '0;
        part_q   <= '0;
        step_q   <= '0;
        entry_q  <= start_entry;
      end else if (active_q) begin
        if (int'(step_q) == STEPS - 1) begin
          step_q <= '0;
          part_q <= (int'(part_q) == PARTS - 1) ? '0 : part_q + PART_W'(1);
        end else begin
          step_q <= step_q + STEP_W'(1);
        end
        if (group_end) begin
          count_q <= count_q + GROUP_IDX_W'(1);
        end
        if (issue.last) begin
          active_q <= 1'b0;
        end
      end
      tag_q[0] <= issue;
      for (int i = 1; i < 7; i++) begin
        tag_q[i] <= tag_q[i-1];
      end
    end
  end

  // Take the inverse one cycle after the start. The row array reads it two cycles after each
  // issue, so the previous granule's last group still sees the old copy.
  always_ff @(posedge clk) begin
    if (start) begin
      layers_q <= start_layers;
      hexp_q   <= start_hexp;
    end
    if (take_q) begin
      mi_q <= start_mi;
    end
  end

  // Find the H store beat of each group
  logic [WINDOW_LANES-1:0][CPLX_W-1:0] window;
  logic [OFFSET_W-1:0] offset;

  if (!STRADDLE) begin : g_whole_beat
    // Split the group count into beat and group within the beat
    localparam int BEAT_SHIFT = $clog2(GROUPS_PER_BEAT);
    localparam int LANE_SHIFT = $clog2(GROUP_LANES);

    assign hstore_beat = BEAT_IDX_W'(int'(count_q) >> BEAT_SHIFT);
    assign window = hstore_rd_data;
    assign offset = OFFSET_W'((int'(tag_q[0].group) & (GROUPS_PER_BEAT - 1)) << LANE_SHIFT);
  end else begin : g_split_beat
    // A group that runs over a beat boundary reads the beat holding its last entry and takes
    // its first entries from the previous read. Groups issue back to back and group 0 starts a
    // beat, so the previous read always holds the beat it starts in. Every step of a group
    // reads the same beat.
    logic [ HENTRY_W-1:0] last_q;
    logic [AXIS_IN_W-1:0] previous_q;
    logic [ OFFSET_W-1:0] offset_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        last_q <= HENTRY_W'(GROUP_LANES - 1);
      end else if (start) begin
        last_q <= HENTRY_W'(GROUP_LANES - 1);
      end else if (active_q && group_end) begin
        last_q <= last_q + HENTRY_W'(GROUP_LANES);
      end
    end

    assign hstore_beat = BEAT_IDX_W'(last_q >> LANE_W);

    always_ff @(posedge clk) begin
      offset_q   <= OFFSET_W'(BEAT_LANES + 1 - GROUP_LANES) + OFFSET_W'(last_q[LANE_W-1:0]);
      previous_q <= hstore_rd_data;
    end

    assign window = {hstore_rd_data, previous_q};
    assign offset = offset_q;
  end

  // Select the group, apply the block exponent, clear unused layers. The group is held over
  // its steps.
  always_ff @(posedge clk) begin
    if ((tag_q[0].part == '0) && (tag_q[0].step == '0)) begin
      for (int a = 0; a < GROUP; a++) begin
        for (int l = 0; l < NLAYER; l++) begin
          logic [CPLX_W-1:0] entry;
          entry = window[int'(offset)+a*NLAYER+l];
          if (LAYER_W'(l) < layers_q) begin
            hgroup_q[a][l][RE] <= entry[SMP_W-1:0] << hexp_q;
            hgroup_q[a][l][IM] <= entry[CPLX_W-1:SMP_W] << hexp_q;
          end else begin
            hgroup_q[a][l] <= '0;
          end
        end
      end
    end
  end

  if (!NARROW) begin : g_wide
    dn_filt_row #(
        .NLAYER(NLAYER),
        .GROUP (GROUP),
        .GW_W  (GW_W)
    ) u_row_mac (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(tag_q[1].valid),
        .mi(mi_q),
        .h(hgroup_q),
        .out_valid(gw_valid),
        .gw(gw)
    );
  end else begin : g_narrow
    logic [ROWS-1:0][TERMS-1:0][1:0][MANT_W-1:0] mi_step_q;
    logic [TERMS-1:0][1:0][SMP_W-1:0] h_step;

    // Select the inverse entries of the step a cycle ahead, beside the H group
    always_ff @(posedge clk) begin
      for (int r = 0; r < ROWS; r++) begin
        for (int j = 0; j < TERMS; j++) begin
          mi_step_q[r][j] <= mi_q[int'(tag_q[0].part)*ROWS+r][int'(tag_q[0].step)*TERMS+j];
        end
      end
    end

    always_comb begin
      for (int j = 0; j < TERMS; j++) begin
        h_step[j] = hgroup_q[0][int'(tag_q[1].step)*TERMS+j];
      end
    end

    dn_filt_mac #(
        .ROWS (ROWS),
        .TERMS(TERMS),
        .GW_W (GW_W)
    ) u_mac (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(tag_q[1].valid),
        .in_first(tag_q[1].step == '0),
        .in_last(int'(tag_q[1].step) == STEPS - 1),
        .mi(mi_step_q),
        .h(h_step),
        .out_valid(gw_valid),
        .gw(gw)
    );
  end

  // Keep the prepared H beside the rows, so the H store frees after pass one
  localparam int HCOPY_DEPTH = filt_buffer_depth(NENTRY * NGROUP, HROW_W, NARROW);
  localparam int HCOPY_ADDR_W = $clog2(HCOPY_DEPTH);

  dn_ram_1r1w #(
      .WIDTH(HROW_W),
      .DEPTH(HCOPY_DEPTH)
  ) u_hcopy (
      .clk(clk),
      .wr_en(tag_q[1].valid && (tag_q[1].part == '0) && (tag_q[1].step == '0)),
      .wr_addr(HCOPY_ADDR_W'(hrow_addr(tag_q[1].entry, tag_q[1].group))),
      .wr_data(HROW_W'(hgroup_q)),
      .rd_en(row_rd_en),
      .rd_addr(HCOPY_ADDR_W'(h_rd_addr)),
      .rd_data(h_rd_data)
  );

  dn_ram_1r1w #(
      .WIDTH(ROW_W),
      .DEPTH(NENTRY * NGROUP * PARTS)
  ) u_gw (
      .clk(clk),
      .wr_en(gw_valid),
      .wr_addr(row_addr(tag_q[5].entry, tag_q[5].group, tag_q[5].part)),
      .wr_data(ROW_W'(gw)),
      .rd_en(row_rd_en),
      .rd_addr(row_rd_addr),
      .rd_data(gw_rd_data)
  );

  // Row shift sg = bitlen(max) - 23, zero for an empty row. The magnitudes of a row are merged
  // by OR, which has the bit length of the row maximum without a comparator tree.
  logic [ROWS-1:0][GW_W-1:0] abs_or_q;
  logic [NLAYER-1:0][GW_W-1:0] row_or_q;
  logic [NLAYER-1:0][GW_W-1:0] final_or_q;
  logic [NLAYER-1:0][LEN_W-1:0] length_q;
  logic final_valid_q;
  logic length_valid_q;
  logic shift_valid_q;
  logic [ENTRY_W-1:0] final_entry_q;
  logic [ENTRY_W-1:0] length_entry_q;
  logic [ENTRY_W-1:0] shift_entry_q;
  logic [NLAYER-1:0][EXP_W-1:0] shift_q;

  // Merge the magnitudes of one group
  always_ff @(posedge clk) begin
    for (int l = 0; l < ROWS; l++) begin
      logic [GW_W-1:0] merged;
      merged = '0;
      for (int a = 0; a < GROUP; a++) begin
        for (int p = 0; p < 2; p++) begin
          logic signed [GW_W-1:0] value;
          value  = $signed(gw[a][l][p]);
          merged = merged | (value[GW_W-1] ? GW_W'(-value) : GW_W'(value));
        end
      end
      abs_or_q[l] <= merged;
    end
  end

  // Merge over the granule, then find the length and the shift in their own stages
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      final_valid_q  <= 1'b0;
      length_valid_q <= 1'b0;
      shift_valid_q  <= 1'b0;
    end else begin
      final_valid_q  <= tag_q[6].valid && tag_q[6].last;
      length_valid_q <= final_valid_q;
      shift_valid_q  <= length_valid_q;
    end
    for (int l = 0; l < NLAYER; l++) begin
      logic [GW_W-1:0] merged;
      merged = (tag_q[6].first ? '0 : row_or_q[l]) | abs_or_q[l%ROWS];
      if ((l / ROWS) == int'(tag_q[6].part)) begin
        if (tag_q[6].valid && (int'(tag_q[6].step) == STEPS - 1)) begin
          row_or_q[l] <= merged;
        end
        final_or_q[l] <= merged;
      end else begin
        final_or_q[l] <= row_or_q[l];
      end
    end
    final_entry_q <= tag_q[6].entry;
    for (int l = 0; l < NLAYER; l++) begin
      length_q[l] <= bit_length(64'(final_or_q[l]));
      shift_q[l]  <= (length_q[l] == '0) ? '0 : EXP_W'(length_q[l]) - EXP_W'(MANT_W - 1);
    end
    length_entry_q <= final_entry_q;
    shift_entry_q  <= length_entry_q;
  end

  assign shift_valid = shift_valid_q;
  assign shift_entry = shift_entry_q;
  assign shift = shift_q;

endmodule
