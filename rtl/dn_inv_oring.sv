// Inverter output ring

module dn_inv_oring
  import dn_pkg::*;
  import dn_inv_pkg::*;
#(
    parameter  int PB = 4,
    localparam int NB = PB * (PB + 1) / 2
) (
    input logic clk,
    input logic rst_n,

    // Block writes from the last steps
    input logic    [     NB-1:0] wr_en,
    input logic    [RSLOT_W-1:0] wr_slot,
    input dn_blk_t [     NB-1:0] wr_blk,

    // Granule complete, with its header
    input logic                        done,
    input logic          [RSLOT_W-1:0] done_slot,
    input dn_gran_hdr_t                done_hdr,
    input dn_gram_info_t               done_info,

    // Filter side
    output logic                                  avail,
    output dn_gran_hdr_t                          head_hdr,
    output dn_gram_info_t                         head_info,
    input  logic                                  rd_en,
    input  logic          [       3:0]            rd_blk,
    output logic          [       3:0][ENT_W-1:0] rd_data,
    output logic signed   [BEXP_W-1:0]            rd_exp,
    input  logic                                  rel,

    output logic [RSLOT_W:0] ready_count
);

  localparam int META_W = $bits(dn_gran_hdr_t) + $bits(dn_gram_info_t);
  localparam int LANE_W = (NB > 1) ? $clog2(NB) : 1;

  function automatic int lane_of(int r, int c);
    return r * PB - (r * (r - 1)) / 2 + (c - r);
  endfunction

  logic [RSLOT_W-1:0] head_q;
  logic [RSLOT_W:0] ready_q;
  logic meta_rd;
  logic avail_q;
  dn_blk_t [NB-1:0] lane_data;
  logic [LANE_W-1:0] lane_q;
  logic lower_q;
  logic diag_q;
  logic none_q;

  // Read the head slot every cycle, so the macro wrapper keeps no copy of the
  // lanes. The filter takes the data only in the cycle after its read.
  for (genvar b = 0; b < NB; b++) begin : g_lane
    dn_ram_1r1w #(
        .WIDTH(BLK_W),
        .DEPTH(IRING_DEPTH)
    ) u_ram (
        .clk    (clk),
        .wr_en  (wr_en[b]),
        .wr_addr(wr_slot),
        .wr_data(wr_blk[b]),
        .rd_en  (1'b1),
        .rd_addr(head_q),
        .rd_data(lane_data[b])
    );
  end

  dn_ram_1r1w #(
      .WIDTH(META_W),
      .DEPTH(IRING_DEPTH)
  ) u_meta (
      .clk    (clk),
      .wr_en  (done),
      .wr_addr(done_slot),
      .wr_data({done_hdr, done_info}),
      .rd_en  (meta_rd),
      .rd_addr(rel ? head_q + 1'b1 : head_q),
      .rd_data({head_hdr, head_info})
  );

  // Fetch the next head's header as the current one is released, so avail
  // stays high across granules that are already complete
  assign meta_rd = (rel && ready_q > (RSLOT_W + 1)'(1)) || (!avail_q && !rel && ready_q != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_q  <= '0;
      ready_q <= '0;
      avail_q <= 1'b0;
    end else begin
      head_q  <= head_q + RSLOT_W'(rel);
      ready_q <= ready_q + (RSLOT_W + 1)'(done) - (RSLOT_W + 1)'(rel);
      avail_q <= meta_rd || (avail_q && !rel);
    end
  end

  // Lower blocks read the mirrored upper block, conjugate transposed
  always_ff @(posedge clk) begin
    if (rd_en) begin
      int r;
      int c;
      r = int'(rd_blk[3:2]);
      c = int'(rd_blk[1:0]);
      none_q  <= (r >= PB) || (c >= PB);
      lower_q <= r > c;
      diag_q  <= r == c;
      if (r >= PB || c >= PB) begin
        lane_q <= '0;
      end else begin
        lane_q <= LANE_W'((r > c) ? lane_of(c, r) : lane_of(r, c));
      end
    end
  end

  always_comb begin
    dn_blk_t b;
    b = lane_data[lane_q];
    if (diag_q) begin
      b.ent[2] = {-b.ent[1][ENT_W-1:MANT_W], b.ent[1][MANT_W-1:0]};
    end
    if (lower_q) begin
      rd_data[0] = {-b.ent[0][ENT_W-1:MANT_W], b.ent[0][MANT_W-1:0]};
      rd_data[1] = {-b.ent[2][ENT_W-1:MANT_W], b.ent[2][MANT_W-1:0]};
      rd_data[2] = {-b.ent[1][ENT_W-1:MANT_W], b.ent[1][MANT_W-1:0]};
      rd_data[3] = {-b.ent[3][ENT_W-1:MANT_W], b.ent[3][MANT_W-1:0]};
    end else begin
      rd_data = b.ent;
    end
    rd_exp = b.exp;
    if (none_q) begin
      rd_data = '0;
      rd_exp  = BEXP_MIN;
    end
  end

  assign avail = avail_q;
  assign ready_count = ready_q;

endmodule
