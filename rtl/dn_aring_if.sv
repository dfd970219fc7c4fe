// Inverter input ring, written by the Gram unit

interface dn_aring_if;
  import dn_pkg::*;

  localparam int RING_DEPTH = 64;
  localparam int RSLOT_W = $clog2(RING_DEPTH);
  localparam int ENTRY_W = 6;

  // Entry writes, row index in the upper three bits
  logic wr_en;
  logic [RSLOT_W-1:0] wr_slot;
  logic [ENTRY_W-1:0] wr_entry;
  logic [2*MANT_W-1:0] wr_data;

  // Granule complete in ring slot wr_slot
  logic commit;
  dn_gran_hdr_t hdr;
  dn_gram_info_t info;

  // One ring slot freed
  logic rel;

  modport gram(
      output wr_en,
      output wr_slot,
      output wr_entry,
      output wr_data,
      output commit,
      output hdr,
      output info,
      input rel
  );

  modport inv(
      input wr_en,
      input wr_slot,
      input wr_entry,
      input wr_data,
      input commit,
      input hdr,
      input info,
      output rel
  );
endinterface
