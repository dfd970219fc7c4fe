// Normalized granule store, read by the Gram unit

interface dn_gstore_if #(
    parameter int NANT = 32,
    parameter int NLAYER = 8
);
  import dn_pkg::*;

  localparam int LIDX_W = $clog2(NLAYER);

  // Head granule of the store
  logic valid;
  dn_gran_hdr_t hdr;

  // Column reads, data one cycle after the address
  logic [LIDX_W-1:0] col_a_idx;
  logic [LIDX_W-1:0] col_b_idx;
  logic [NANT-1:0][CPLX_W-1:0] col_a;
  logic [NANT-1:0][CPLX_W-1:0] col_b;

  // Head granule consumed
  logic take;

  modport hin(output valid, output hdr, input col_a_idx, input col_b_idx, output col_a, output col_b, input take);

  modport gram(input valid, input hdr, output col_a_idx, output col_b_idx, input col_a, input col_b, output take);
endinterface
