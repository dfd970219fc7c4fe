// Block-recursive Hermitian inverter

module dn_inv
  import dn_pkg::*;
  import dn_inv_pkg::*;
#(
    parameter int NLAYER = 8,
    parameter int INV_II = 1
) (
    input logic clk,
    input logic rst_n,

    dn_aring_if.inv  aring_bus,
    dn_iring_if.inv  iring_bus,
    dn_close_if.user close_bus
);

  localparam int PB = (NLAYER <= 2) ? 1 : ((NLAYER <= 4) ? 2 : 4);
  localparam int NB = PB * (PB + 1) / 2;

  // The output ring answers a block read on the next cycle
  if (iring_bus.RD_LAT != 1) begin : g_rd_lat_check
    $error("dn_inv reads its output ring with a latency of one cycle");
  end

  // Control words travel whole, and each user reads only its own fields
  /* verilator lint_off UNUSEDSIGNAL */
  dn_ctrl_t issue;
  dn_ctrl_t done;
  dn_ctrl_t pre_done;
  /* verilator lint_on UNUSEDSIGNAL */
  dn_blk_t [NB-1:0] ring_blk;
  logic [FLOOR_W-1:0] ring_floor;
  dn_blk_t [NBANK-1:0][3:0] bank_blk;
  dn_blk_t [NWRITE-1:0] done_blk;
  logic done_flag;
  dn_gran_hdr_t meta_hdr;
  dn_gram_info_t meta_info;
  dn_gram_info_t out_info;
  logic gran_done;
  logic ring_rel_q;
  logic [GRAN_BLOCK-1:0] near_q;

  // Observed only by the bound checker, so unused in a plain build
  /* verilator lint_off UNUSEDSIGNAL */
  logic step_start;
  logic [GSLOT_W:0] step_count;
  logic [STEP_W-1:0] step_id;
  logic step_end;
  logic [RSLOT_W:0] out_reserved;
  logic [RSLOT_W:0] out_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // Bank ports
  logic [NBANK-1:0] bank_en;
  logic [NBANK-1:0] bank_we;
  logic [NBANK-1:0] bank_rd;
  logic [NBANK-1:0][GSLOT_W-1:0] bank_addr;
  logic [NBANK-1:0][3:0] bank_lane_we;
  dn_blk_t [NBANK-1:0][3:0] bank_wdata;

  // Output ring writes
  logic [NB-1:0] out_we;
  dn_blk_t [NB-1:0] out_wblk;

  // Result write decodes, registered from the control one cycle ahead
  logic write_valid_q;
  logic [NBANK-1:0][3:0][NWRITE-1:0] bank_pick_q;
  logic [NB-1:0][NWRITE-1:0] out_pick_q;
  logic gran_done_q;
  logic first_q;

  dn_inv_seq #(
      .INV_II(INV_II)
  ) u_seq (
      .clk              (clk),
      .rst_n            (rst_n),
      .commit           (aring_bus.commit),
      .commit_psize     (aring_bus.hdr.psize),
      .commit_block_last(aring_bus.hdr.block_last),
      .close_valid      (close_bus.valid),
      .close_count      (close_bus.count),
      .out_rel          (iring_bus.rel),
      .out_reserved     (out_reserved),
      .issue_valid      (issue.valid),
      .issue_step       (issue.step),
      .issue_gidx       (issue.gidx),
      .issue_in_slot    (issue.in_slot),
      .issue_out_slot   (issue.out_slot),
      .issue_step_last  (issue.step_last),
      .step_start       (step_start),
      .step_count       (step_count),
      .step_id          (step_id)
  );

  dn_inv_aring #(
      .PB(PB)
  ) u_aring (
      .clk         (clk),
      .rst_n       (rst_n),
      .wr_en       (aring_bus.wr_en),
      .wr_slot     (aring_bus.wr_slot),
      .wr_entry    (aring_bus.wr_entry),
      .wr_data     (aring_bus.wr_data),
      .commit      (aring_bus.commit),
      .commit_hdr  (aring_bus.hdr),
      .commit_info (aring_bus.info),
      .rd_slot     (issue.in_slot),
      .rd_blk      (ring_blk),
      .rd_floor    (ring_floor),
      .meta_rd_slot(pre_done.in_slot),
      .meta_hdr    (meta_hdr),
      .meta_info   (meta_info)
  );

  dn_inv_xbar #(
      .PB    (PB),
      .INV_II(INV_II)
  ) u_xbar (
      .clk       (clk),
      .rst_n     (rst_n),
      .issue     (issue),
      .ring_blk  (ring_blk),
      .ring_floor(ring_floor),
      .bank_blk  (bank_blk),
      .done      (done),
      .done_blk  (done_blk),
      .done_flag (done_flag),
      .pre_done  (pre_done)
  );

  // The step table names only banks that exist
  for (genvar s = 0; s < NSTEP; s++) begin : g_bank_check
    for (genvar w = 0; w < NWRITE; w++) begin : g_write
      if (STEP_WRITE[w][s].kind == DEST_BANK && int'(STEP_WRITE[w][s].bank) >= NBANK) begin : g_bad
        $error("dn_inv: step %0d writes bank %0d", s, STEP_WRITE[w][s].bank);
      end
    end
  end

  // Decode the result writes from the step one cycle before the results, so
  // that the step register does not drive the wide write selects directly
  /* verilator lint_off UNUSEDSIGNAL */
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_valid_q <= 1'b0;
      out_pick_q <= '0;
      gran_done_q <= 1'b0;
    end else begin
      write_valid_q <= pre_done.valid;
      out_pick_q <= '0;
      for (int w = 0; w < NWRITE; w++) begin
        dn_write_t wr;
        int r;
        int c;
        wr = STEP_WRITE[w][pre_done.step];
        r  = int'(wr.blk[3:2]);
        c  = int'(wr.blk[1:0]);
        if (pre_done.valid && wr.kind == DEST_OUT && r <= c && c < PB) begin
          out_pick_q[upper_index(PB, r, c)][w] <= 1'b1;
        end
      end
      gran_done_q <= pre_done.valid && STEP_LAST[pre_done.step];
    end
  end

  always_ff @(posedge clk) begin
    bank_pick_q <= STEP_BANK_PICK[pre_done.step];
    first_q <= (pre_done.step == STEP_P2) || (pre_done.step == STEP_P4) ||
        (pre_done.step == STEP_P8);
  end
  /* verilator lint_on UNUSEDSIGNAL */

  // Read banks at issue, write them with the results
  always_comb begin
    bank_rd = issue.valid ? STEP_BANK_RD[issue.step] : '0;
    bank_wdata = '0;
    for (int b = 0; b < NBANK; b++) begin
      for (int l = 0; l < 4; l++) begin
        bank_lane_we[b][l] = write_valid_q && bank_pick_q[b][l] != '0;
      end
      bank_we[b] = bank_lane_we[b] != '0;
      for (int l = 0; l < 4; l++) begin
        for (int w = 0; w < NWRITE; w++) begin
          if (bank_pick_q[b][l][w]) begin
            bank_wdata[b][l] = done_blk[w];
          end
        end
      end
    end
    bank_en = bank_rd | bank_we;
    for (int b = 0; b < NBANK; b++) begin
      bank_addr[b] = bank_we[b] ? done.gidx : issue.gidx;
    end
  end

  if (PB == 4) begin : g_banks
    dn_inv_fbank u_fbank (
        .clk    (clk),
        .en     (bank_en),
        .we     (bank_we),
        .addr   (bank_addr),
        .lane_we(bank_lane_we),
        .wdata  (bank_wdata),
        .rdata  (bank_blk)
    );
  end else begin : g_no_banks
    // Builds up to four layers run one-step programs and keep no banks
    logic unused_bank_ports;
    assign unused_bank_ports = ^{bank_en, bank_addr, bank_lane_we, bank_wdata};
    assign bank_blk = '0;
  end

  // Write output blocks
  always_comb begin
    out_wblk = '0;
    for (int j = 0; j < NB; j++) begin
      out_we[j] = out_pick_q[j] != '0;
      for (int w = 0; w < NWRITE; w++) begin
        if (out_pick_q[j][w]) begin
          out_wblk[j] = done_blk[w];
        end
      end
    end
  end

  // Near-singular flags gathered over the steps of a block
  assign gran_done = gran_done_q;

  always_comb begin
    out_info = meta_info;
    out_info.near_singular = meta_info.near_singular || done_flag || (!first_q && near_q[done.gidx]);
  end

  always_ff @(posedge clk) begin
    if (done.valid) begin
      if (first_q) begin
        near_q[done.gidx] <= done_flag;
      end else begin
        near_q[done.gidx] <= near_q[done.gidx] || done_flag;
      end
    end
  end

  dn_inv_oring #(
      .PB(PB)
  ) u_oring (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_en      (out_we),
      .wr_slot    (done.out_slot),
      .wr_blk     (out_wblk),
      .done       (gran_done),
      .done_slot  (done.out_slot),
      .done_hdr   (meta_hdr),
      .done_info  (out_info),
      .avail      (iring_bus.avail),
      .head_hdr   (iring_bus.hdr),
      .head_info  (iring_bus.info),
      .rd_en      (iring_bus.rd_en),
      .rd_blk     (iring_bus.rd_blk),
      .rd_data    (iring_bus.rd_data),
      .rd_exp     (iring_bus.rd_exp),
      .rel        (iring_bus.rel),
      .ready_count(out_ready)
  );

  // Free the input ring slot once the granule's inverse is written
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_rel_q <= 1'b0;
    end else begin
      ring_rel_q <= gran_done;
    end
  end

  assign aring_bus.rel = ring_rel_q;
  assign step_end = done.valid && done.step_last;

endmodule
