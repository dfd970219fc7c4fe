// Covariance column intake

module dn_cinv_xcol
  import dn_pkg::*;
  import dn_cinv_pkg::*;
#(
    parameter  int NANT   = 32,
    localparam int COL_W  = $clog2(NANT),
    localparam int BEAT_W = $clog2(cov_beats(NANT))
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   fetch,
    input  logic                                   fetch_hdr,
    input  logic        [    COL_W-1:0]            fetch_col,
    input  logic signed [    CSH_W-1:0]            csh,
    input  logic        [  NOISE_W-1:0]            noise_var,
    input  logic        [     NANT-1:0]            ant_mask,
    output logic                                   rd_en,
    output logic        [   BEAT_W-1:0]            rd_beat,
    input  logic        [AXIS_IN_W-1:0]            rd_data,
    output logic                                   last_read,
    output logic                                   x_valid,
    output logic        [     NANT-1:0][CPX_W-1:0] x_col
);

  localparam int ENT_W = $clog2(cov_entries(NANT) + 1);
  localparam int SHIFT_W = 10;
  localparam int LANE_SHIFT = $clog2(BEAT_LANES);

  typedef enum logic [1:0] {
    XS_IDLE  = 2'd0,
    XS_HDR   = 2'd1,
    XS_BEATS = 2'd2,
    XS_WAIT  = 2'd3
  } dn_xcol_state_e;

  dn_xcol_state_e state_q;
  logic [COL_W-1:0] col_q;
  logic [BEAT_W-1:0] beat_q;
  logic [BEAT_W-1:0] last_beat_q;
  logic [NANT-1:0][BEAT_W-1:0] lane_beat_q;
  logic [NANT-1:0][3:0] lane_pick_q;
  logic [NANT-1:0] lane_upper_q;
  logic [NANT-1:0][DEXP_W-1:0] dexp_q;
  logic [NANT-1:0][CPLX_W-1:0] raw_q;
  logic [NANT-1:0][SHIFT_W-1:0] shift_q;
  logic signed [SHIFT_W-1:0] diag_shift_q;
  logic signed [2*HALF_W-1:0] noise_term_q;
  logic hdr_back_q;
  logic row_back_q;
  logic last_back_q;
  logic [BEAT_W-1:0] back_beat_q;
  logic convert_q;
  logic finish_q;
  logic signed [2*HALF_W-1:0] diag_term_q;
  logic [ENT_W-1:0] row_start;

  // Entry index of (col, col), the first of the upper row
  always_comb begin
    row_start = ENT_W'(int'(fetch_col) * NANT - ((int'(fetch_col) * (int'(fetch_col) - 1)) >> 1));
  end

  // Read sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= XS_IDLE;
      x_valid <= 1'b0;
    end else begin
      if (fetch) begin
        x_valid <= 1'b0;
      end else if (finish_q) begin
        x_valid <= 1'b1;
      end
      unique case (state_q)
        XS_IDLE: begin
          if (fetch) begin
            state_q <= fetch_hdr ? XS_HDR : XS_BEATS;
          end
        end
        XS_HDR: begin
          state_q <= XS_BEATS;
        end
        XS_BEATS: begin
          if (beat_q == last_beat_q) begin
            state_q <= XS_WAIT;
          end
        end
        XS_WAIT: begin
          if (finish_q) begin
            state_q <= XS_IDLE;
          end
        end
        default: state_q <= XS_IDLE;
      endcase
    end
  end

  // Beat range and lane positions of the row
  always_ff @(posedge clk) begin
    if (fetch) begin
      col_q <= fetch_col;
      beat_q <= BEAT_W'(1 + (int'(row_start) >> LANE_SHIFT));
      last_beat_q <= BEAT_W'(1 + ((int'(row_start) + NANT - int'(fetch_col) - 1) >> LANE_SHIFT));
      for (int i = 0; i < NANT; i++) begin
        lane_beat_q[i]  <= BEAT_W'(1 + ((int'(row_start) + i - int'(fetch_col)) >> LANE_SHIFT));
        lane_pick_q[i]  <= 4'(int'(row_start) + i - int'(fetch_col));
        lane_upper_q[i] <= i >= int'(fetch_col);
      end
    end else if (state_q == XS_BEATS) begin
      beat_q <= beat_q + 1'b1;
    end
  end

  assign rd_en = state_q == XS_HDR || state_q == XS_BEATS;
  assign rd_beat = (state_q == XS_HDR) ? '0 : beat_q;
  assign last_read = state_q == XS_BEATS && beat_q == last_beat_q && int'(col_q) == NANT - 1;

  // Track the read returning in each cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hdr_back_q  <= 1'b0;
      row_back_q  <= 1'b0;
      last_back_q <= 1'b0;
      convert_q   <= 1'b0;
    end else begin
      hdr_back_q  <= state_q == XS_HDR;
      row_back_q  <= state_q == XS_BEATS;
      last_back_q <= state_q == XS_BEATS && beat_q == last_beat_q;
      convert_q   <= last_back_q;
    end
  end

  always_ff @(posedge clk) begin
    back_beat_q <= beat_q;
  end

  // Capture exponents, then the row with the shift of each lane
  always_ff @(posedge clk) begin
    if (hdr_back_q) begin
      for (int k = 0; k < NANT; k++) begin
        dexp_q[k] <= rd_data[16*k+:DEXP_W];
      end
    end
    if (row_back_q) begin
      for (int i = 0; i < NANT; i++) begin
        if (lane_beat_q[i] == back_beat_q) begin
          raw_q[i] <= rd_data[CPLX_W*int'(lane_pick_q[i])+:CPLX_W];
        end
        shift_q[i] <= SHIFT_W'(int'(csh) - int'($signed(dexp_q[col_q])) - int'($signed(dexp_q[i])));
      end
      diag_shift_q <= SHIFT_W'(int'(csh) - 2 * int'($signed(dexp_q[col_q])));
    end
  end

  // Noise load at the group shift. A shift is never below -21 for a shift c formed as the
  // intake forms it, so the clamps at -30 and 48 bits change no result.
  always_ff @(posedge clk) begin
    noise_term_q <= (2 * HALF_W)'(sat(rhaz(64'($signed({1'b0, noise_var})),
                                           (int'(csh) < -30) ? -30 : int'(csh)), 2 * HALF_W));
  end

  // One raw entry at a shift: rounded right by at most 17 bits, where every 16-bit value is
  // already 0, or shifted left by at most 24, where every nonzero value already saturates
  function automatic logic signed [HALF_W-1:0] convert(input logic signed [SMP_W-1:0] x,
                                                       input logic signed [SHIFT_W-1:0] shift);
    logic signed [SMP_W+HALF_W:0] wide;
    int right;
    int left;
    if (shift > 0) begin
      right = (int'(shift) > 17) ? 17 : int'(shift);
      wide  = (SMP_W + HALF_W + 1)'(x) + ((SMP_W + HALF_W + 1)'(1) <<< (right - 1));
      if (x < 0) begin
        wide = wide - 1;
      end
      wide = wide >>> right;
    end else begin
      left = (-int'(shift) > HALF_W) ? HALF_W : -int'(shift);
      wide = (SMP_W + HALF_W + 1)'(x) <<< left;
    end
    return HALF_W'(sat(64'(wide), HALF_W));
  endfunction

  // Convert the row into column col of the working matrix, then add the load to its diagonal
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      finish_q <= 1'b0;
    end else begin
      finish_q <= convert_q;
    end
  end

  always_ff @(posedge clk) begin
    if (convert_q) begin
      for (int i = 0; i < NANT; i++) begin
        logic signed [HALF_W-1:0] re;
        logic signed [HALF_W-1:0] im;
        re = convert(raw_q[i][SMP_W-1:0], shift_q[i]);
        im = convert(raw_q[i][CPLX_W-1:SMP_W], shift_q[i]);
        if (!lane_upper_q[i] || !ant_mask[i] || !ant_mask[col_q]) begin
          x_col[i] <= '0;
        end else begin
          x_col[i] <= {-im, re};
        end
      end
      diag_term_q <= (2 * HALF_W)'(rhaz(
          64'($signed(
              raw_q[col_q][SMP_W-1:0]
          )),
          (int'(diag_shift_q) < -30) ? -30 : int'(diag_shift_q)
      ));
    end
    if (finish_q) begin
      if (ant_mask[col_q]) begin
        x_col[col_q] <= pack(sat(64'(diag_term_q) + 64'(noise_term_q), HALF_W), 64'sd0);
      end else begin
        x_col[col_q] <= pack(64'sd1 <<< 22, 64'sd0);
      end
    end
  end

endmodule
