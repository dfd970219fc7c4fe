// Covariance inverse ring

module dn_wht_ring
  import dn_pkg::*;
#(
    parameter  int NANT    = 32,
    localparam int RSLOT_W = $clog2(QRING_DEPTH),
    localparam int COL_W   = (NANT > 1) ? $clog2(NANT) : 1
) (
    input logic clk,
    input logic rst_n,

    dn_qring_if.wht qring_bus,

    // Oldest entry freed in this cycle
    input logic release_head,

    // Committed entries, oldest at head_idx
    output logic [RSLOT_W:0] ring_count,
    output logic [RSLOT_W-1:0] head_idx,
    output dn_qring_hdr_t ring_hdr[QRING_DEPTH],

    // Row k of Qf, bank b holding the entry of column (b - k) mod NANT
    input logic rd_en,
    input logic [RSLOT_W-1:0] rd_slot,
    input logic [COL_W-1:0] rd_row,
    output logic [NANT-1:0][2*MANT_W-1:0] rd_data
);

  localparam int ADDR_W = RSLOT_W + COL_W;
  localparam int DEPTH = QRING_DEPTH << COL_W;

  // Write stage
  logic wr_valid;
  logic [RSLOT_W-1:0] wr_slot_q;
  logic [COL_W-1:0] wr_col_q;
  logic [NANT-1:0][2*MANT_W-1:0] wr_data_q;
  logic commit_q;
  dn_qring_hdr_t commit_hdr_q;
  logic [RSLOT_W-1:0] commit_slot_q;
  logic [NANT-1:0][2*MANT_W-1:0] wr_skewed;
  logic [NANT-1:0] wr_lane_en;

  // Register the column write and the commit together, so that a commit never overtakes the
  // last column of its group
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_valid <= 1'b0;
      commit_q <= 1'b0;
    end else begin
      wr_valid <= qring_bus.wr_en;
      commit_q <= qring_bus.commit;
    end
  end

  always_ff @(posedge clk) begin
    if (qring_bus.wr_en) begin
      wr_slot_q <= qring_bus.wr_slot;
      wr_col_q  <= qring_bus.wr_col;
      wr_data_q <= qring_bus.wr_data;
    end
    if (qring_bus.commit) begin
      commit_hdr_q  <= qring_bus.hdr;
      commit_slot_q <= qring_bus.wr_slot;
    end
  end

  // Skew the column across the banks. Entry (i, j) goes to bank (i + j) mod NANT at column
  // address j, so that every row and every column of Qf reads one entry from each bank.
  always_comb begin
    for (int bank = 0; bank < NANT; bank++) begin
      int lane;
      lane = bank - int'(wr_col_q);
      if (lane < 0) begin
        lane = lane + NANT;
      end
      wr_skewed[bank]  = wr_data_q[lane];
      wr_lane_en[bank] = (lane <= int'(wr_col_q));
    end
  end

  // Bank addresses of the read row
  logic [NANT-1:0][ADDR_W-1:0] rd_addr;

  always_comb begin
    for (int bank = 0; bank < NANT; bank++) begin
      int col;
      col = bank - int'(rd_row);
      if (col < 0) begin
        col = col + NANT;
      end
      rd_addr[bank] = {rd_slot, (col > int'(rd_row)) ? COL_W'(col) : rd_row};
    end
  end

  for (genvar bank = 0; bank < NANT; bank++) begin : g_bank
    dn_ram_1r1w #(
        .WIDTH(2 * MANT_W),
        .DEPTH(DEPTH)
    ) u_ram (
        .clk(clk),
        .wr_en(wr_valid && wr_lane_en[bank]),
        .wr_addr({wr_slot_q, wr_col_q}),
        .wr_data(wr_skewed[bank]),
        .rd_en(rd_en),
        .rd_addr(rd_addr[bank]),
        .rd_data(rd_data[bank])
    );
  end

  // Track committed entries
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_count <= '0;
      head_idx   <= '0;
    end else begin
      ring_count <= ring_count + (RSLOT_W + 1)'(commit_q) - (RSLOT_W + 1)'(release_head);
      if (release_head) begin
        head_idx <= head_idx + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (commit_q) begin
      ring_hdr[commit_slot_q] <= commit_hdr_q;
    end
  end

  assign qring_bus.rel = release_head;

endmodule
