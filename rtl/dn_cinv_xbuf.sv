// Covariance column buffer

module dn_cinv_xbuf
  import dn_pkg::*;
  import dn_cinv_pkg::*;
#(
    parameter  int NANT    = 32,
    parameter  int CTX     = 2,
    localparam int COL_W   = $clog2(NANT),
    localparam int COUNT_W = COL_W + 1,
    localparam int CTX_W   = $clog2(CTX),
    localparam int BEAT_W  = $clog2(cov_beats(NANT))
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     take_start,
    input  logic        [    CTX_W-1:0]              newest,
    input  logic signed [      CTX-1:0][  CSH_W-1:0] csh,
    input  logic        [      CTX-1:0][NOISE_W-1:0] noise_var,
    input  logic        [      CTX-1:0][   NANT-1:0] ant_mask,
    output logic                                     rd_en,
    output logic        [   BEAT_W-1:0]              rd_beat,
    input  logic        [AXIS_IN_W-1:0]              rd_data,
    output logic                                     last_read,
    output logic        [      CTX-1:0][COUNT_W-1:0] x_count,
    input  logic                                     x_rd_en,
    input  logic        [    CTX_W-1:0]              x_rd_tag,
    input  logic        [    COL_W-1:0]              x_rd_col,
    output logic        [     NANT-1:0][  CPX_W-1:0] x_rd_data
);

  typedef enum logic {
    XR_IDLE = 1'b0,
    XR_WAIT = 1'b1
  } dn_cinv_xread_e;

  dn_cinv_xread_e xread_q;
  logic [CTX_W-1:0] xread_ctx_q;
  logic [COL_W-1:0] xread_col_q;
  logic [CTX_W:0] xread_open_q;
  logic xread_more;
  logic x_fetch;
  logic x_fetch_hdr;
  logic [COL_W-1:0] x_fetch_col;
  logic x_valid;
  logic x_store;
  logic [NANT-1:0][CPX_W-1:0] x_col;

  // Read a group at a time, the first column with the header beat. The covariance store reads
  // only the oldest group that is not read out, so reads of groups never interleave.
  assign xread_more = xread_open_q != '0 || take_start;
  assign x_store = xread_q == XR_WAIT && x_valid;
  assign x_fetch = (xread_q == XR_IDLE && xread_more) || (x_store && int'(xread_col_q) != NANT - 1);
  assign x_fetch_hdr = xread_q == XR_IDLE;
  assign x_fetch_col = (xread_q == XR_IDLE) ? '0 : xread_col_q + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      xread_q <= XR_IDLE;
      xread_ctx_q <= '0;
      xread_col_q <= '0;
      xread_open_q <= '0;
    end else begin
      xread_open_q <= xread_open_q + (CTX_W + 1)'(take_start) -
          (CTX_W + 1)'(xread_q == XR_IDLE && xread_more);
      if (xread_q == XR_IDLE && xread_more) begin
        xread_q <= XR_WAIT;
        xread_col_q <= '0;
      end else if (x_store) begin
        if (int'(xread_col_q) == NANT - 1) begin
          xread_q <= XR_IDLE;
          xread_ctx_q <= xread_ctx_q + 1'b1;
        end else begin
          xread_col_q <= xread_col_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      x_count <= '0;
    end else begin
      for (int c = 0; c < CTX; c++) begin
        if (take_start && newest == CTX_W'(c)) begin
          x_count[c] <= '0;
        end else if (x_store && xread_ctx_q == CTX_W'(c)) begin
          x_count[c] <= COUNT_W'(xread_col_q) + 1'b1;
        end
      end
    end
  end

  dn_cinv_xcol #(
      .NANT(NANT)
  ) u_xcol (
      .clk      (clk),
      .rst_n    (rst_n),
      .fetch    (x_fetch),
      .fetch_hdr(x_fetch_hdr),
      .fetch_col(x_fetch_col),
      .csh      (csh[xread_ctx_q]),
      .noise_var(noise_var[xread_ctx_q]),
      .ant_mask (ant_mask[xread_ctx_q]),
      .rd_en    (rd_en),
      .rd_beat  (rd_beat),
      .rd_data  (rd_data),
      .last_read(last_read),
      .x_valid  (x_valid),
      .x_col    (x_col)
  );

  dn_ram_1r1w #(
      .WIDTH(NANT * CPX_W),
      .DEPTH(CTX << COL_W)
  ) u_x_ram (
      .clk    (clk),
      .wr_en  (x_store),
      .wr_addr({xread_ctx_q, xread_col_q}),
      .wr_data(x_col),
      .rd_en  (x_rd_en),
      .rd_addr({x_rd_tag, x_rd_col}),
      .rd_data(x_rd_data)
  );

endmodule
