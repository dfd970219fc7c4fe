// One-read one-write RAM wrapper for ASAP7

module dn_ram_1r1w #(
    parameter  int WIDTH  = 32,
    parameter  int DEPTH  = 64,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data
);

  // Largest array left in flops, as the flow allows
  localparam int FLOP_BITS = 4096;

  // Register-file macro shapes, indexed as in the instance case below
  localparam int NSHAPE = 3;
  localparam int SHAPE_DEPTH[NSHAPE] = '{128, 64, 32};
  localparam int SHAPE_WIDTH[NSHAPE] = '{64, 64, 46};

  function automatic int macro_count(input int shape);
    int rows = (DEPTH + SHAPE_DEPTH[shape] - 1) / SHAPE_DEPTH[shape];
    int cols = (WIDTH + SHAPE_WIDTH[shape] - 1) / SHAPE_WIDTH[shape];
    return rows * cols;
  endfunction

  // Pick the shape with the fewest macros, then the fewest unused bits
  function automatic int best_shape();
    int best = 0;
    for (int shape = 1; shape < NSHAPE; shape++) begin
      int count = macro_count(shape);
      int best_count = macro_count(best);
      int size = SHAPE_DEPTH[shape] * SHAPE_WIDTH[shape];
      int best_size = SHAPE_DEPTH[best] * SHAPE_WIDTH[best];
      if (count < best_count || (count == best_count && size < best_size)) begin
        best = shape;
      end
    end
    return best;
  endfunction

  localparam int SHAPE = best_shape();
  localparam int MACRO_DEPTH = SHAPE_DEPTH[SHAPE];
  localparam int MACRO_WIDTH = SHAPE_WIDTH[SHAPE];
  localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  if (WIDTH * DEPTH <= FLOP_BITS) begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem[wr_addr] <= wr_data;
      end
      if (rd_en) begin
        rd_data <= mem[rd_addr];
      end
    end

  end else begin : g_macros

    logic [MACRO_ADDR_W+ROW_W-1:0] wide_wr_addr;
    logic [MACRO_ADDR_W+ROW_W-1:0] wide_rd_addr;
    logic [ROW_W-1:0] wr_row;
    logic [ROW_W-1:0] rd_row;
    logic [ROW_W-1:0] rd_row_q;
    logic [COLS*MACRO_WIDTH-1:0] wide_wr_data;
    logic [COLS*MACRO_WIDTH-1:0] row_rdata[ROWS];
    logic [WIDTH-1:0] macro_rdata;
    logic [WIDTH-1:0] held_rdata;
    logic read_q;

    // Split each address into macro row and word
    assign wide_wr_addr = (MACRO_ADDR_W + ROW_W)'(wr_addr);
    assign wide_rd_addr = (MACRO_ADDR_W + ROW_W)'(rd_addr);
    assign wr_row = (ROWS > 1) ? wide_wr_addr[MACRO_ADDR_W+:ROW_W] : '0;
    assign rd_row = (ROWS > 1) ? wide_rd_addr[MACRO_ADDR_W+:ROW_W] : '0;
    assign wide_wr_data = (COLS * MACRO_WIDTH)'(wr_data);

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic row_write;
      logic row_read;
      assign row_write = wr_en && (wr_row == ROW_W'(r));
      assign row_read  = rd_en && (rd_row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        logic [MACRO_WIDTH-1:0] word_in;
        logic [MACRO_WIDTH-1:0] word_out;
        assign word_in = wide_wr_data[c*MACRO_WIDTH+:MACRO_WIDTH];
        assign row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH] = word_out;

        case (SHAPE)
          0: begin : g_macro
            fakeregfile_128x64 u_macro (
                .rclk(clk),
                .wclk(clk),
                .ren_in(row_read),
                .wen_in(row_write),
                .raddr_in(wide_rd_addr[MACRO_ADDR_W-1:0]),
                .waddr_in(wide_wr_addr[MACRO_ADDR_W-1:0]),
                .wdata_in(word_in),
                .wmask_in('1),
                .rdata_out(word_out)
            );
          end
          1: begin : g_macro
            fakeregfile_64x64 u_macro (
                .rclk(clk),
                .wclk(clk),
                .ren_in(row_read),
                .wen_in(row_write),
                .raddr_in(wide_rd_addr[MACRO_ADDR_W-1:0]),
                .waddr_in(wide_wr_addr[MACRO_ADDR_W-1:0]),
                .wdata_in(word_in),
                .wmask_in('1),
                .rdata_out(word_out)
            );
          end
          default:
          begin : g_macro
            fakeregfile_32x46 u_macro (
                .rclk(clk),
                .wclk(clk),
                .ren_in(row_read),
                .wen_in(row_write),
                .raddr_in(wide_rd_addr[MACRO_ADDR_W-1:0]),
                .waddr_in(wide_wr_addr[MACRO_ADDR_W-1:0]),
                .wdata_in(word_in),
                .wmask_in('1),
                .rdata_out(word_out)
            );
          end
        endcase
      end
    end

    // Hold the macro output after a read, as the flop version does
    always_ff @(posedge clk) begin
      read_q <= rd_en;
      if (rd_en) begin
        rd_row_q <= rd_row;
      end
      if (read_q) begin
        held_rdata <= macro_rdata;
      end
    end

    assign macro_rdata = row_rdata[rd_row_q][WIDTH-1:0];
    assign rd_data = read_q ? macro_rdata : held_rdata;

  end

endmodule
