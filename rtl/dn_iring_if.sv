// Inverter output ring, read by the filter

interface dn_iring_if;
  import dn_pkg::*;

  localparam int BLK_IDX_W = 4;
  localparam int RD_LAT = 1;

  // Head granule of the ring
  logic avail;
  dn_gran_hdr_t hdr;
  dn_gram_info_t info;

  // Block reads, row block in the upper two bits
  logic rd_en;
  logic [BLK_IDX_W-1:0] rd_blk;
  logic [3:0][2*MANT_W-1:0] rd_data;
  logic signed [BEXP_W-1:0] rd_exp;

  // Head granule consumed
  logic rel;

  modport inv(output avail, output hdr, output info, input rd_en, input rd_blk, output rd_data, output rd_exp, input rel);

  modport filt(input avail, input hdr, input info, output rd_en, output rd_blk, input rd_data, input rd_exp, output rel);
endinterface
