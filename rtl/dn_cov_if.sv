// Covariance store, written by the estimate intake and read by the covariance inverter

interface dn_cov_if #(
    parameter int NANT = 32,
    parameter int NRB_MAX = 273
);
  import dn_pkg::*;

  localparam int STORE_DEPTH = cov_groups_max(NRB_MAX);
  localparam int SLOT_IDX_W = $clog2(STORE_DEPTH);
  localparam int BEATS = cov_beats(NANT);
  localparam int BEAT_IDX_W = $clog2(BEATS);

  // Raw beats of the entry being taken, header beat first
  logic wr_en;
  logic [SLOT_IDX_W-1:0] wr_slot;
  logic [BEAT_IDX_W-1:0] wr_beat;
  logic [AXIS_IN_W-1:0] wr_data;

  // Entry complete, or a run of missing groups, in list order, each taking one store slot
  logic push;
  logic [SLOT_IDX_W-1:0] push_slot;
  dn_cov_hdr_t hdr;

  // Oldest store slot freed
  logic rel;

  modport hin(
      output wr_en,
      output wr_slot,
      output wr_beat,
      output wr_data,
      output push,
      output push_slot,
      output hdr,
      input rel
  );

  modport cinv(
      input wr_en,
      input wr_slot,
      input wr_beat,
      input wr_data,
      input push,
      input push_slot,
      input hdr,
      output rel
  );
endinterface
