// Covariance inverse ring, written by the covariance inverter and read by the whitening unit

interface dn_qring_if #(
    parameter int NANT = 32
);
  import dn_pkg::*;

  localparam int RSLOT_W = $clog2(QRING_DEPTH);
  localparam int COL_W = $clog2(NANT);

  // Column j of the upper triangle of Q, lane i holding entry (i, j) for i <= j
  logic wr_en;
  logic [RSLOT_W-1:0] wr_slot;
  logic [COL_W-1:0] wr_col;
  logic [NANT-1:0][2*MANT_W-1:0] wr_data;

  // Group complete in ring slot wr_slot, with no column writes for a missing group
  logic commit;
  dn_qring_hdr_t hdr;

  // Oldest ring slot freed
  logic rel;

  modport cinv(
      output wr_en,
      output wr_slot,
      output wr_col,
      output wr_data,
      output commit,
      output hdr,
      input rel
  );

  modport wht(
      input wr_en,
      input wr_slot,
      input wr_col,
      input wr_data,
      input commit,
      input hdr,
      output rel
  );
endinterface
