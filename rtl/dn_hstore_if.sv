// H store ring, written by ingress and read by the filter

interface dn_hstore_if #(
    parameter int NANT = 32,
    parameter int NLAYER = 8
);
  import dn_pkg::*;

  localparam int HSTORE_DEPTH = 96;
  localparam int SLOT_IDX_W = $clog2(HSTORE_DEPTH);
  localparam int BEATS = (NANT * NLAYER) / BEAT_LANES;
  localparam int BEAT_IDX_W = (BEATS > 1) ? $clog2(BEATS) : 1;

  // Masked raw estimate beats
  logic wr_en;
  logic [SLOT_IDX_W-1:0] wr_slot;
  logic [BEAT_IDX_W-1:0] wr_beat;
  logic [AXIS_IN_W-1:0] wr_data;

  // Whitened beats of IRC granules, taken when no ingress beat is written
  logic b_wr_en;
  logic b_wr_ready;
  logic [SLOT_IDX_W-1:0] b_wr_slot;
  logic [BEAT_IDX_W-1:0] b_wr_beat;
  logic [AXIS_IN_W-1:0] b_wr_data;

  // One granule slot freed by the filter
  logic rel;

  modport hin(output wr_en, output wr_slot, output wr_beat, output wr_data, input rel);

  modport wht(output b_wr_en, input b_wr_ready, output b_wr_slot, output b_wr_beat, output b_wr_data);

  modport filt(
      input wr_en,
      input wr_slot,
      input wr_beat,
      input wr_data,
      input b_wr_en,
      output b_wr_ready,
      input b_wr_slot,
      input b_wr_beat,
      input b_wr_data,
      output rel
  );
endinterface
