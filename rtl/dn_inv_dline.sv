// Inverter fixed-delay line

module dn_inv_dline #(
    parameter int WIDTH  = 32,
    parameter int DELAY  = 2,
    parameter int TICK_W = 7
) (
    input  logic              clk,
    input  logic [TICK_W-1:0] tick,
    input  logic              wr_en,
    input  logic [ WIDTH-1:0] wr_data,
    output logic [ WIDTH-1:0] rd_data
);

  localparam int ADDR_W = (DELAY > 2) ? $clog2(DELAY) : 1;
  localparam int DEPTH = 2 ** ADDR_W;

  if (DELAY < 1 || ADDR_W > TICK_W) begin : g_delay_check
    $error("dn_inv_dline: delay %0d does not fit a %0d-bit tick", DELAY, TICK_W);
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

    // Read the word written DELAY cycles before the read data is due. The
    // address never equals the one written in the same cycle, because DELAY
    // is at least two and at most DEPTH.
    assign wr_addr = tick[ADDR_W-1:0];
    assign rd_addr = wr_addr - ADDR_W'(DELAY - 1);

    if (ADDR_W < TICK_W) begin : g_tick_high
      logic unused_tick;
      assign unused_tick = ^tick[TICK_W-1:ADDR_W];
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
