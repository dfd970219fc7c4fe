// Inverter fixed-delay line

module dn_inv_dline #(
    parameter int WIDTH   = 32,
    parameter int DELAY   = 2,
    parameter int SPACING = 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             wr_en,
    input  logic [WIDTH-1:0] wr_data,
    output logic [WIDTH-1:0] rd_data
);

  // Writes come at least SPACING cycles apart, so one word serves SPACING
  // cycles. A word is written again only after its read, which needs
  // (DELAY + SPACING - 1) / SPACING words, rounded up.
  localparam int SHIFT = $clog2(SPACING);
  localparam int WORDS = (DELAY + 2 * SPACING - 2) / SPACING;
  localparam int NEED_W = (WORDS > 2) ? $clog2(WORDS) : 1;

  // The layout flow keeps an array of up to 4,096 bits in flops. A wide line
  // that would just fit is given 32 words instead, the depth of the smallest
  // register-file macro, so that it costs macros and not flops.
  localparam int FLOP_LIMIT = 4096;
  localparam int MACRO_ADDR_W = 5;
  localparam bit TO_MACRO = (WIDTH << NEED_W) <= FLOP_LIMIT && (WIDTH << MACRO_ADDR_W) > FLOP_LIMIT
      && NEED_W < MACRO_ADDR_W;
  localparam int ADDR_W = TO_MACRO ? MACRO_ADDR_W : NEED_W;
  localparam int DEPTH = 2 ** ADDR_W;
  localparam int COUNT_W = ADDR_W + SHIFT;

  if (DELAY < 1 || SPACING != 2 ** SHIFT) begin : g_delay_check
    $error("dn_inv_dline: delay %0d at spacing %0d is not supported", DELAY, SPACING);
  end

  if (DELAY == 1) begin : g_reg
    logic unused_inputs;
    assign unused_inputs = ^{rst_n, wr_en};
    always_ff @(posedge clk) begin
      rd_data <= wr_data;
    end
  end else if (DELAY <= SPACING) begin : g_hold
    // The next write comes no sooner than the read, so one register holds the word
    logic unused_reset;
    assign unused_reset = rst_n;
    always_ff @(posedge clk) begin
      if (wr_en) begin
        rd_data <= wr_data;
      end
    end
  end else begin : g_ram
    logic [COUNT_W-1:0] wr_count_q;
    logic [COUNT_W-1:0] rd_count_q;

    // Count both ends locally. Each line keeps its own pair of counters, reset
    // together with the other lines, so that no shared cycle counter fans out
    // into the address decode of every line. The read end trails the write
    // end by DELAY - 1 cycles, so a word is read the cycle before it is due.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        wr_count_q <= '0;
        rd_count_q <= COUNT_W'(-(DELAY - 1));
      end else begin
        wr_count_q <= wr_count_q + 1'b1;
        rd_count_q <= rd_count_q + 1'b1;
      end
    end

    if (SHIFT > 0) begin : g_count_unused
      logic unused_count;
      assign unused_count = ^{wr_count_q[SHIFT-1:0], rd_count_q[SHIFT-1:0]};
    end

    dn_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_ram (
        .clk    (clk),
        .wr_en  (wr_en),
        .wr_addr(wr_count_q[SHIFT+:ADDR_W]),
        .wr_data(wr_data),
        .rd_en  (1'b1),
        .rd_addr(rd_count_q[SHIFT+:ADDR_W]),
        .rd_data(rd_data)
    );
  end

endmodule
