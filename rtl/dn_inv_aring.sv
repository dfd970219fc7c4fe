// Inverter input ring storage

module dn_inv_aring
  import dn_pkg::*;
  import dn_inv_pkg::*;
#(
    parameter  int PB = 4,
    localparam int NB = PB * (PB + 1) / 2
) (
    input logic clk,

    // Entry writes and commits from the Gram unit
    input logic                        wr_en,
    input logic          [RSLOT_W-1:0] wr_slot,
    input logic          [        5:0] wr_entry,
    input logic          [  ENT_W-1:0] wr_data,
    input logic                        commit,
    input dn_gran_hdr_t                commit_hdr,
    input dn_gram_info_t               commit_info,

    // Operand read at issue, blocks in upper-triangle order
    input  logic                  rd_en,
    input  logic    [RSLOT_W-1:0] rd_slot,
    output dn_blk_t [     NB-1:0] rd_blk,
    output logic    [FLOOR_W-1:0] rd_floor,

    // Header read for the output ring
    input  logic                        meta_rd_en,
    input  logic          [RSLOT_W-1:0] meta_rd_slot,
    output dn_gran_hdr_t                meta_hdr,
    output dn_gram_info_t               meta_info
);

  localparam int META_W = $bits(dn_gran_hdr_t) + $bits(dn_gram_info_t);

  // Upper-triangle block number of block (r, c), r <= c
  function automatic int lane_of(int r, int c);
    return r * PB - (r * (r - 1)) / 2 + (c - r);
  endfunction

  // One RAM per entry of every upper block. Entry (1,0) of a diagonal block
  // is never written and reads back as the conjugate of entry (0,1).
  for (genvar r = 0; r < PB; r++) begin : g_row
    for (genvar c = r; c < PB; c++) begin : g_col
      logic [ENT_W-1:0] data[4];
      for (genvar e = 0; e < 4; e++) begin : g_ent
        if (r != c || e != 2) begin : g_ram
          logic entry_wr;
          assign entry_wr = wr_en && int'(wr_entry[5:4]) == r && int'(wr_entry[2:1]) == c
              && wr_entry[3] == e[1] && wr_entry[0] == e[0];
          dn_ram_1r1w #(
              .WIDTH(ENT_W),
              .DEPTH(IRING_DEPTH)
          ) u_ram (
              .clk    (clk),
              .wr_en  (entry_wr),
              .wr_addr(wr_slot),
              .wr_data(wr_data),
              .rd_en  (rd_en),
              .rd_addr(rd_slot),
              .rd_data(data[e])
          );
        end
      end
      if (r == c) begin : g_mirror
        assign data[2] = {-data[1][ENT_W-1:MANT_W], data[1][MANT_W-1:0]};
      end
      assign rd_blk[lane_of(r, c)].ent = {data[3], data[2], data[1], data[0]};
      assign rd_blk[lane_of(r, c)].exp = '0;
    end
  end

  dn_ram_1r1w #(
      .WIDTH(FLOOR_W),
      .DEPTH(IRING_DEPTH)
  ) u_floor (
      .clk    (clk),
      .wr_en  (commit),
      .wr_addr(wr_slot),
      .wr_data(commit_hdr.det_floor),
      .rd_en  (rd_en),
      .rd_addr(rd_slot),
      .rd_data(rd_floor)
  );

  dn_ram_1r1w #(
      .WIDTH(META_W),
      .DEPTH(IRING_DEPTH)
  ) u_meta (
      .clk    (clk),
      .wr_en  (commit),
      .wr_addr(wr_slot),
      .wr_data({commit_hdr, commit_info}),
      .rd_en  (meta_rd_en),
      .rd_addr(meta_rd_slot),
      .rd_data({meta_hdr, meta_info})
  );

endmodule
