// Weight bank producer port

interface dn_wbank_wr_if #(
    parameter int NANT = 32,
    parameter int NLAYER = 8,
    parameter int EQ_ANT_PER_CYCLE = 16
);
  import dn_pkg::*;

  localparam int WORDS = NANT / EQ_ANT_PER_CYCLE;
  localparam int WORD_IDX_W = (WORDS > 1) ? $clog2(WORDS) : 1;

  // Producer acquire, release as READY, and loss of the bank by expiry
  logic acq_req;
  logic [SLOT_W-1:0] acq_slot;
  logic [EPOCH_W-1:0] acq_epoch;
  logic acq_gnt;
  logic acq_bank;
  logic rel;
  logic lost;

  // Weight word writes into the held bank
  logic wr_en;
  logic [GIDX_W-1:0] wr_gidx;
  logic [WORD_IDX_W-1:0] wr_word;
  logic [NLAYER-1:0][EQ_ANT_PER_CYCLE-1:0][2*WGT_W-1:0] wr_wgt;

  // Per-granule exponents, SINR and flags, which also mark the granule present
  logic meta_en;
  logic [GIDX_W-1:0] meta_gidx;
  logic [NLAYER-1:0][WEXP_W-1:0] meta_wexp;
  logic [NLAYER-1:0][SINR_W-1:0] meta_sinr;
  logic [FLAG_W-1:0] meta_flags;

  modport filt(
      output acq_req,
      output acq_slot,
      output acq_epoch,
      input acq_gnt,
      input acq_bank,
      output rel,
      input lost,
      output wr_en,
      output wr_gidx,
      output wr_word,
      output wr_wgt,
      output meta_en,
      output meta_gidx,
      output meta_wexp,
      output meta_sinr,
      output meta_flags
  );

  modport bank(
      input acq_req,
      input acq_slot,
      input acq_epoch,
      output acq_gnt,
      output acq_bank,
      input rel,
      output lost,
      input wr_en,
      input wr_gidx,
      input wr_word,
      input wr_wgt,
      input meta_en,
      input meta_gidx,
      input meta_wexp,
      input meta_sinr,
      input meta_flags
  );
endinterface
