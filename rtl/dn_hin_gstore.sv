// Two-granule estimate store

module dn_hin_gstore
  import dn_pkg::*;
#(
    parameter  int NANT   = 32,
    parameter  int NLAYER = 8,
    localparam int BEATS  = (NANT * NLAYER) / BEAT_LANES,
    localparam int BEAT_W = (BEATS > 1) ? $clog2(BEATS) : 1
) (
    input logic clk,
    input logic rst_n,

    // Masked beats of the granule being received
    input logic                 wr_en,
    input logic                 wr_first,
    input logic [   BEAT_W-1:0] wr_beat,
    input logic [AXIS_IN_W-1:0] wr_data,

    // Granule complete with the beat written in the same cycle
    input logic         push,
    input dn_gran_hdr_t push_hdr,

    dn_gstore_if.hin gstore_bus
);

  localparam int ENTRIES = NANT * NLAYER;
  localparam int LIDX_W = (NLAYER > 1) ? $clog2(NLAYER) : 1;

  typedef logic [ENTRIES-1:0][CPLX_W-1:0] granule_t;

  granule_t store[2];
  dn_gran_hdr_t hdr_q[2];
  logic wr_buf;
  logic rd_buf;
  logic [1:0] ready_count;
  logic [SMP_W-2:0] bits_acc;
  logic [SMP_W-2:0] bits_beat;
  logic [SMP_W-2:0] bits_final;
  logic [HEXP_W-1:0] shift_final;

  // Collect magnitude bits of every component
  always_comb begin
    bits_beat = '0;
    for (int lane = 0; lane < BEAT_LANES; lane++) begin
      for (int part = 0; part < 2; part++) begin
        logic [SMP_W-1:0] value;
        value = wr_data[CPLX_W*lane+SMP_W*part+:SMP_W];
        bits_beat = bits_beat | (value[SMP_W-2:0] ^ {(SMP_W - 1) {value[SMP_W-1]}});
      end
    end
    bits_final = wr_first ? bits_beat : (bits_acc | bits_beat);
  end

  // Convert to the block exponent (15 minus bit length)
  always_comb begin
    shift_final = HEXP_W'(SMP_W - 1);
    for (int bit_index = 0; bit_index < SMP_W - 1; bit_index++) begin
      if (bits_final[bit_index]) begin
        shift_final = HEXP_W'(SMP_W - 2 - bit_index);
      end
    end
  end

  // Write beats and the header
  always_ff @(posedge clk) begin
    if (wr_en) begin
      store[wr_buf][BEAT_LANES*wr_beat+:BEAT_LANES] <= wr_data;
      bits_acc <= bits_final;
    end
    if (push) begin
      hdr_q[wr_buf] <= push_hdr;
      hdr_q[wr_buf].hexp <= shift_final;
    end
  end

  // Track the buffers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_buf <= 1'b0;
      rd_buf <= 1'b0;
      ready_count <= '0;
    end else begin
      if (push) begin
        wr_buf <= ~wr_buf;
      end
      if (gstore_bus.take) begin
        rd_buf <= ~rd_buf;
      end
      ready_count <= ready_count + 2'(push) - 2'(gstore_bus.take);
    end
  end

  assign gstore_bus.valid = (ready_count != 2'd0);
  assign gstore_bus.hdr   = hdr_q[rd_buf];

  // Read two normalized columns
  function automatic logic [NANT-1:0][CPLX_W-1:0] column(
      input granule_t granule, input logic [LIDX_W-1:0] layer, input logic [HEXP_W-1:0] shift);
    logic [NANT-1:0][CPLX_W-1:0] result;
    for (int ant = 0; ant < NANT; ant++) begin
      logic [CPLX_W-1:0] entry;
      entry = (int'(layer) < NLAYER) ? granule[ant*NLAYER+int'(layer)] : '0;
      result[ant] = {entry[CPLX_W-1:SMP_W] << shift, entry[SMP_W-1:0] << shift};
    end
    return result;
  endfunction

  always_ff @(posedge clk) begin
    gstore_bus.col_a <= column(store[rd_buf], gstore_bus.col_a_idx, hdr_q[rd_buf].hexp);
    gstore_bus.col_b <= column(store[rd_buf], gstore_bus.col_b_idx, hdr_q[rd_buf].hexp);
  end

endmodule
