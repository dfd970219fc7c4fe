// Filter H store

module dn_filt_hstore
  import dn_pkg::*;
#(
    parameter int NANT = 32,
    parameter int NLAYER = 8,
    localparam int BEATS = (NANT * NLAYER) / BEAT_LANES,
    localparam int BEAT_IDX_W = (BEATS > 1) ? $clog2(BEATS) : 1
) (
    input logic clk,
    input logic rst_n,

    dn_hstore_if.filt hstore_bus,

    // Reads and release of the head slot by pass one
    input  logic                  rd_en,
    input  logic [BEAT_IDX_W-1:0] rd_beat,
    output logic [ AXIS_IN_W-1:0] rd_data,
    input  logic                  rel,
    output logic                  head_full
);

  localparam int HSTORE_DEPTH = 96;
  localparam int HSLOT_W = $clog2(HSTORE_DEPTH);
  localparam int HRAM_DEPTH = HSTORE_DEPTH * BEATS;
  localparam int HRAM_ADDR_W = $clog2(HRAM_DEPTH);

  logic [HSLOT_W-1:0] hslot_q;
  logic [HSTORE_DEPTH-1:0] hslot_full_q;
  logic hram_wr_en;
  logic [HSLOT_W-1:0] hram_wr_slot;
  logic [BEAT_IDX_W-1:0] hram_wr_beat;
  logic [AXIS_IN_W-1:0] hram_wr_data;
  logic [HRAM_ADDR_W-1:0] hram_wr_addr;
  logic [HRAM_ADDR_W-1:0] hram_rd_addr;
  logic hram_last_beat;
  logic white_write;

  // Let whitened beats in whenever the ingress does not write. An ingress write never waits.
  assign hstore_bus.b_wr_ready = !hstore_bus.wr_en;
  assign white_write = hstore_bus.b_wr_en && hstore_bus.b_wr_ready;
  assign hram_wr_en = hstore_bus.wr_en || white_write;
  assign hram_wr_slot = hstore_bus.wr_en ? hstore_bus.wr_slot : hstore_bus.b_wr_slot;
  assign hram_wr_beat = hstore_bus.wr_en ? hstore_bus.wr_beat : hstore_bus.b_wr_beat;
  assign hram_wr_data = hstore_bus.wr_en ? hstore_bus.wr_data : hstore_bus.b_wr_data;

  assign hram_wr_addr = HRAM_ADDR_W'(hram_wr_slot) * HRAM_ADDR_W'(BEATS) +
      HRAM_ADDR_W'(hram_wr_beat);
  assign hram_rd_addr = HRAM_ADDR_W'(hslot_q) * HRAM_ADDR_W'(BEATS) + HRAM_ADDR_W'(rd_beat);
  assign hram_last_beat = hram_wr_en && (hram_wr_beat == BEAT_IDX_W'(BEATS - 1));

  dn_ram_1r1w #(
      .WIDTH(AXIS_IN_W),
      .DEPTH(HRAM_DEPTH)
  ) u_ram (
      .clk(clk),
      .wr_en(hram_wr_en),
      .wr_addr(hram_wr_addr),
      .wr_data(hram_wr_data),
      .rd_en(rd_en),
      .rd_addr(hram_rd_addr),
      .rd_data(rd_data)
  );

  // Mark each slot complete at its last beat and walk the ring in slot order. An IRC granule's
  // slot is written by the whitening unit alone and can complete after later MMSE slots, so
  // pass one waits for the head slot itself rather than for a count of complete granules.
  assign head_full = hslot_full_q[hslot_q];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hslot_q <= '0;
      hslot_full_q <= '0;
    end else begin
      if (hram_last_beat) begin
        hslot_full_q[hram_wr_slot] <= 1'b1;
      end
      if (rel) begin
        hslot_full_q[hslot_q] <= 1'b0;
        hslot_q <= (hslot_q == HSLOT_W'(HSTORE_DEPTH - 1)) ? '0 : hslot_q + HSLOT_W'(1);
      end
    end
  end

  assign hstore_bus.rel = rel;

endmodule
