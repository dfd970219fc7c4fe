// Inverter input ring storage

module dn_inv_aring
  import dn_pkg::*;
  import dn_inv_pkg::*;
#(
    parameter  int PB = 4,
    localparam int NB = PB * (PB + 1) / 2
) (
    input logic clk,
    input logic rst_n,

    // Entry writes and commits from the Gram unit
    input logic                        wr_en,
    input logic          [RSLOT_W-1:0] wr_slot,
    input logic          [        5:0] wr_entry,
    input logic          [  ENT_W-1:0] wr_data,
    input logic                        commit,
    input dn_gran_hdr_t                commit_hdr,
    input dn_gram_info_t               commit_info,

    // Operand read, blocks in upper-triangle order one cycle after the slot
    input  logic    [RSLOT_W-1:0] rd_slot,
    output dn_blk_t [     NB-1:0] rd_blk,
    output logic    [FLOOR_W-1:0] rd_floor,

    // Header read, one cycle after the slot
    input  logic          [RSLOT_W-1:0] meta_rd_slot,
    output dn_gran_hdr_t                meta_hdr,
    output dn_gram_info_t               meta_info
);

  localparam int META_W = $bits(dn_gran_hdr_t) + $bits(dn_gram_info_t);

  // Stored entries, four per upper block less the mirrored one of each diagonal block
  localparam int NENT = 4 * NB - PB;
  localparam int ROW_W = NENT * ENT_W + FLOOR_W;

  // Upper-triangle block number of block (r, c), r <= c
  function automatic int lane_of(int r, int c);
    return r * PB - (r * (r - 1)) / 2 + (c - r);
  endfunction

  // Stored entry number of entry e of upper block (r, c)
  function automatic int entry_of(int r, int c, int e);
    int n;
    n = 4 * lane_of(r, c) - r - ((c > r) ? 1 : 0);
    return (r == c && e == 3) ? n + 2 : n + e;
  endfunction

  logic [NENT-1:0][ENT_W-1:0] stage_q;
  logic [FLOOR_W-1:0] floor_q;
  logic row_wr_q;
  logic [RSLOT_W-1:0] row_slot_q;
  logic [ROW_W-1:0] row;

  // Gather a granule's entries, then write them as one ring row in the cycle
  // after the commit. The Gram unit writes one granule at a time, so the next
  // granule's first entry can land in the same cycle as that row write.
  for (genvar r = 0; r < PB; r++) begin : g_row
    for (genvar c = r; c < PB; c++) begin : g_col
      for (genvar e = 0; e < 4; e++) begin : g_ent
        if (r != c || e != 2) begin : g_stage
          logic entry_wr;
          assign entry_wr = wr_en && int'(wr_entry[5:4]) == r && int'(wr_entry[2:1]) == c
              && wr_entry[3] == e[1] && wr_entry[0] == e[0];
          always_ff @(posedge clk) begin
            if (entry_wr) begin
              stage_q[entry_of(r, c, e)] <= wr_data;
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_wr_q <= 1'b0;
    end else begin
      row_wr_q <= commit;
    end
  end

  always_ff @(posedge clk) begin
    if (commit) begin
      row_slot_q <= wr_slot;
      floor_q <= commit_hdr.det_floor;
    end
  end

  // Read every cycle, so the macro wrapper keeps no copy of the row. The fetch
  // takes the row only in the cycle after its issue.
  dn_ram_1r1w #(
      .WIDTH(ROW_W),
      .DEPTH(IRING_DEPTH)
  ) u_rows (
      .clk    (clk),
      .wr_en  (row_wr_q),
      .wr_addr(row_slot_q),
      .wr_data({floor_q, stage_q}),
      .rd_en  (1'b1),
      .rd_addr(rd_slot),
      .rd_data(row)
  );

  // Unpack blocks, with entry (1,0) of a diagonal block as the conjugate of entry (0,1)
  for (genvar r = 0; r < PB; r++) begin : g_blk_row
    for (genvar c = r; c < PB; c++) begin : g_blk_col
      logic [3:0][ENT_W-1:0] data;
      for (genvar e = 0; e < 4; e++) begin : g_ent
        if (r != c || e != 2) begin : g_stored
          assign data[e] = row[entry_of(r, c, e)*ENT_W+:ENT_W];
        end else begin : g_mirror
          assign data[e] = {-data[1][ENT_W-1:MANT_W], data[1][MANT_W-1:0]};
        end
      end
      assign rd_blk[lane_of(r, c)].ent = data;
      assign rd_blk[lane_of(r, c)].exp = '0;
    end
  end

  assign rd_floor = row[ROW_W-1-:FLOOR_W];

  dn_ram_1r1w #(
      .WIDTH(META_W),
      .DEPTH(IRING_DEPTH)
  ) u_meta (
      .clk    (clk),
      .wr_en  (commit),
      .wr_addr(wr_slot),
      .wr_data({commit_hdr, commit_info}),
      .rd_en  (1'b1),
      .rd_addr(meta_rd_slot),
      .rd_data({meta_hdr, meta_info})
  );

endmodule
