// Weight bank consumer port and bank status

interface dn_bank_if #(
    parameter int NANT = 32,
    parameter int NLAYER = 8,
    parameter int EQ_ANT_PER_CYCLE = 16
);
  import dn_pkg::*;

  localparam int NBANK = 2;
  localparam int WORDS = NANT / EQ_ANT_PER_CYCLE;
  localparam int WORD_IDX_W = (WORDS > 1) ? $clog2(WORDS) : 1;
  localparam int RD_LAT = 2;

  // Bank status
  logic [NBANK-1:0][1:0] state;
  logic [NBANK-1:0][SLOT_W-1:0] slot;
  logic [NBANK-1:0][EPOCH_W-1:0] epoch;
  logic [NBANK-1:0] expired;

  // Consumer acquire and release
  logic acq_req;
  logic acq_bank;
  logic acq_gnt;
  logic rel;
  logic rel_bank;

  // Weight reads, data RD_LAT cycles after the address
  logic rd_en;
  logic rd_bank;
  logic [GIDX_W-1:0] rd_gidx;
  logic [WORD_IDX_W-1:0] rd_word;
  logic [NLAYER-1:0][EQ_ANT_PER_CYCLE-1:0][2*WGT_W-1:0] rd_wgt;
  logic [NLAYER-1:0][WEXP_W-1:0] rd_wexp;
  logic [NLAYER-1:0][SINR_W-1:0] rd_sinr;
  logic [FLAG_W-1:0] rd_flags;
  logic rd_present;

  modport bank(
      output state,
      output slot,
      output epoch,
      output expired,
      input acq_req,
      input acq_bank,
      output acq_gnt,
      input rel,
      input rel_bank,
      input rd_en,
      input rd_bank,
      input rd_gidx,
      input rd_word,
      output rd_wgt,
      output rd_wexp,
      output rd_sinr,
      output rd_flags,
      output rd_present
  );

  modport eq(
      input state,
      input slot,
      input epoch,
      input expired,
      output acq_req,
      output acq_bank,
      input acq_gnt,
      output rel,
      output rel_bank,
      output rd_en,
      output rd_bank,
      output rd_gidx,
      output rd_word,
      input rd_wgt,
      input rd_wexp,
      input rd_sinr,
      input rd_flags,
      input rd_present
  );

  modport status(input state, input slot, input epoch, input expired);
endinterface
