// Inverter fixed-delay line

module dn_inv_dline #(
    parameter int WIDTH   = 32,
    parameter int DELAY   = 2,
    parameter int SPACING = 1,
    parameter int TICK_W  = 7
) (
    input  logic              clk,
    input  logic [TICK_W-1:0] tick,
    input  logic              wr_en,
    input  logic [ WIDTH-1:0] wr_data,
    output logic [ WIDTH-1:0] rd_data
);

  // Writes come at least SPACING cycles apart, so one word serves SPACING
  // ticks. A word is written again only after its read, which needs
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

  if (DELAY < 1 || ADDR_W + SHIFT > TICK_W || SPACING != 2 ** SHIFT) begin : g_delay_check
    $error(
        "dn_inv_dline: delay %0d at spacing %0d does not fit a %0d-bit tick", DELAY, SPACING, TICK_W
    );
  end

  if (DELAY == 1) begin : g_reg
    logic unused_tick;
    assign unused_tick = ^{tick, wr_en};
    always_ff @(posedge clk) begin
      rd_data <= wr_data;
    end
  end else begin : g_ram
    logic [ADDR_W-1:0] wr_addr;
    logic [ADDR_W-1:0] rd_addr;

    logic [TICK_W-1:0] rd_tick;

    // Read the word written DELAY cycles before the read data is due
    assign rd_tick = tick - TICK_W'(DELAY - 1);
    assign wr_addr = tick[SHIFT+:ADDR_W];
    assign rd_addr = rd_tick[SHIFT+:ADDR_W];

    if (ADDR_W + SHIFT < TICK_W || SHIFT > 0) begin : g_tick_unused
      logic unused_tick;
      assign unused_tick = ^{tick, rd_tick};
    end

    dn_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_ram (
        .clk    (clk),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data),
        .rd_en  (1'b1),
        .rd_addr(rd_addr),
        .rd_data(rd_data)
    );
  end

endmodule
