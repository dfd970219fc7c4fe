// One-port RAM wrapper for ASAP7

module dn_ram_1p #(
    parameter  int WIDTH  = 32,
    parameter  int DEPTH  = 64,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  // Largest array left in flops, as the flow allows
  localparam int FLOP_BITS = 4096;

  // One-port macro shapes, indexed as in the instance case below
  localparam int NSHAPE = 6;
  localparam int SHAPE_DEPTH[NSHAPE] = '{256, 256, 128, 2048, 64, 256};
  localparam int SHAPE_WIDTH[NSHAPE] = '{32, 34, 64, 39, 256, 256};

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
      if (en) begin
        if (we) begin
          mem[addr] <= wdata;
        end else begin
          rdata <= mem[addr];
        end
      end
    end

  end else begin : g_macros

    logic [MACRO_ADDR_W+ROW_W-1:0] wide_addr;
    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [ROW_W-1:0] row;
    logic [ROW_W-1:0] row_q;
    logic [COLS*MACRO_WIDTH-1:0] wide_wdata;
    logic [COLS*MACRO_WIDTH-1:0] row_rdata[ROWS];
    logic [WIDTH-1:0] macro_rdata;
    logic [WIDTH-1:0] held_rdata;
    logic read_q;

    // Split the address into macro row and word
    assign wide_addr = (MACRO_ADDR_W + ROW_W)'(addr);
    assign macro_addr = wide_addr[MACRO_ADDR_W-1:0];
    assign row = (ROWS > 1) ? wide_addr[MACRO_ADDR_W+:ROW_W] : '0;
    assign wide_wdata = (COLS * MACRO_WIDTH)'(wdata);

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic row_enable;
      assign row_enable = en && (row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        logic [MACRO_WIDTH-1:0] word_in;
        logic [MACRO_WIDTH-1:0] word_out;
        assign word_in = wide_wdata[c*MACRO_WIDTH+:MACRO_WIDTH];
        assign row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH] = word_out;

        case (SHAPE)
          0: begin : g_macro
            fakeram7_256x32 u_macro (
                .clk(clk),
                .ce_in(row_enable),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(word_in),
                .rd_out(word_out)
            );
          end
          1: begin : g_macro
            fakeram7_256x34 u_macro (
                .clk(clk),
                .ce_in(row_enable),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(word_in),
                .rd_out(word_out)
            );
          end
          2: begin : g_macro
            fakeram7_128x64 u_macro (
                .clk(clk),
                .ce_in(row_enable),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(word_in),
                .rd_out(word_out)
            );
          end
          3: begin : g_macro
            fakeram7_2048x39 u_macro (
                .clk(clk),
                .ce_in(row_enable),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(word_in),
                .rd_out(word_out)
            );
          end
          4: begin : g_macro
            fakeram7_64x256 u_macro (
                .clk(clk),
                .ce_in(row_enable),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(word_in),
                .rd_out(word_out)
            );
          end
          default:
          begin : g_macro
            fakeram7_256x256 u_macro (
                .clk(clk),
                .ce_in(row_enable),
                .we_in(we),
                .addr_in(macro_addr),
                .wd_in(word_in),
                .rd_out(word_out)
            );
          end
        endcase
      end
    end

    // The macro output is only valid in the cycle after a read, so hold it
    // here to keep the wrapper's read data stable until the next read.
    always_ff @(posedge clk) begin
      read_q <= en && !we;
      if (en && !we) begin
        row_q <= row;
      end
      if (read_q) begin
        held_rdata <= macro_rdata;
      end
    end

    assign macro_rdata = row_rdata[row_q][WIDTH-1:0];
    assign rdata = read_q ? macro_rdata : held_rdata;

  end

endmodule
