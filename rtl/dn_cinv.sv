// Covariance inverter shell

module dn_cinv
  import dn_pkg::*;
#(
    parameter int NANT = 32,
    parameter int NRB_MAX = 273,
    parameter int CINV_MACS = 128
) (
    input logic clk,
    input logic rst_n,

    dn_cov_if.cinv   cov_bus,
    dn_qring_if.cinv qring_bus
);

  localparam int DEPTH = cov_groups_max(NRB_MAX);
  localparam int SLOT_IDX_W = $clog2(DEPTH);
  localparam int BEATS = cov_beats(NANT);
  localparam int BEAT_IDX_W = $clog2(BEATS);
  localparam int WORDS = DEPTH * BEATS;
  localparam int ADDR_W = $clog2(WORDS);
  localparam int RSLOT_W = $clog2(QRING_DEPTH);
  localparam int COL_W = $clog2(NANT);
  localparam int HDR_W = $bits(dn_cov_hdr_t);

  // Store writes
  logic store_wr_en;
  logic [ADDR_W-1:0] store_wr_addr;
  logic [AXIS_IN_W-1:0] store_wr_data;

  // Entries pushed and not yet dispatched
  logic [SLOT_IDX_W-1:0] head_slot;
  logic [ADDR_W-1:0] head_base;
  logic [SLOT_IDX_W:0] avail;
  logic head_ok;
  logic advance;
  dn_cov_hdr_t head_hdr;
  logic [HDR_W-1:0] head_word;
  logic [GIDX_W-1:0] run_sent;

  // Store slots freed in order once read
  logic [DEPTH-1:0] slot_read;
  logic [SLOT_IDX_W-1:0] rel_slot;

  // Groups in the core, oldest first, for the raw reads
  logic [QRING_DEPTH-1:0][ADDR_W-1:0] raw_base;
  logic [QRING_DEPTH-1:0][SLOT_IDX_W-1:0] raw_slot;
  logic [RSLOT_W-1:0] raw_rd;
  logic [RSLOT_W-1:0] raw_wr;

  // Ring slots of groups in the core, oldest first, for the results
  logic [QRING_DEPTH-1:0][RSLOT_W-1:0] core_ring;
  logic [RSLOT_W-1:0] core_rd;
  logic [RSLOT_W-1:0] core_wr;

  // Inverse ring, allocated in list order and committed in the same order
  logic [RSLOT_W-1:0] ring_alloc;
  logic [RSLOT_W-1:0] ring_commit;
  logic [RSLOT_W:0] ring_used;
  logic [RSLOT_W:0] ring_open;
  logic [QRING_DEPTH-1:0] ring_done;
  dn_qring_hdr_t ring_hdr[QRING_DEPTH];
  logic ring_take;
  logic commit_now;

  // Core boundary
  logic start;
  logic start_ready;
  dn_cov_hdr_t start_hdr;
  logic rd_en;
  logic [BEAT_IDX_W-1:0] rd_beat;
  logic [AXIS_IN_W-1:0] rd_data;
  logic raw_done;
  logic q_wr_en;
  logic [COL_W-1:0] q_wr_col;
  logic [NANT-1:0][2*MANT_W-1:0] q_wr_data;
  logic q_done;
  logic signed [QEXP_W-1:0] q_qexp;
  logic q_singular;

  function automatic logic [SLOT_IDX_W-1:0] next_slot(input logic [SLOT_IDX_W-1:0] slot);
    return (slot == SLOT_IDX_W'(DEPTH - 1)) ? '0 : slot + 1'b1;
  endfunction

  // Stage the raw beats into the store
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      store_wr_en <= 1'b0;
    end else begin
      store_wr_en <= cov_bus.wr_en;
    end
  end

  always_ff @(posedge clk) begin
    if (cov_bus.wr_en) begin
      store_wr_addr <= ADDR_W'(cov_bus.wr_slot) * ADDR_W'(BEATS) + ADDR_W'(cov_bus.wr_beat);
      store_wr_data <= cov_bus.wr_data;
    end
  end

  dn_ram_1r1w #(
      .WIDTH(AXIS_IN_W),
      .DEPTH(WORDS)
  ) u_store (
      .clk(clk),
      .wr_en(store_wr_en),
      .wr_addr(store_wr_addr),
      .wr_data(store_wr_data),
      .rd_en(rd_en),
      .rd_addr(raw_base[raw_rd] + ADDR_W'(rd_beat)),
      .rd_data(rd_data)
  );

  // Headers, read at the head of the list
  dn_ram_1r1w #(
      .WIDTH(HDR_W),
      .DEPTH(DEPTH)
  ) u_headers (
      .clk(clk),
      .wr_en(cov_bus.push),
      .wr_addr(cov_bus.push_slot),
      .wr_data(cov_bus.hdr),
      .rd_en(1'b1),
      .rd_addr(head_slot),
      .rd_data(head_word)
  );

  assign head_hdr = dn_cov_hdr_t'(head_word);

  // The header read returns one cycle late, so the head waits a cycle after each move
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_ok <= 1'b0;
    end else begin
      head_ok <= (avail != '0) && !advance;
    end
  end

  // Dispatch the head: a present group to the core, a missing run one group per cycle
  assign ring_open = (RSLOT_W + 1)'(QRING_DEPTH) - ring_used;
  assign ring_take = head_ok && (ring_open != '0) && (head_hdr.missing || start_ready);
  assign start = ring_take && !head_hdr.missing;
  assign advance = ring_take && (!head_hdr.missing || (run_sent + 1'b1 >= head_hdr.run));

  always_comb begin
    start_hdr = head_hdr;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_slot <= '0;
      head_base <= '0;
      avail <= '0;
      run_sent <= '0;
    end else begin
      avail <= avail + (SLOT_IDX_W + 1)'(cov_bus.push) - (SLOT_IDX_W + 1)'(advance);
      if (ring_take && head_hdr.missing) begin
        run_sent <= run_sent + 1'b1;
      end
      if (advance) begin
        head_slot <= next_slot(head_slot);
        head_base <= (head_slot == SLOT_IDX_W'(DEPTH - 1)) ? '0 : head_base + ADDR_W'(BEATS);
        run_sent  <= '0;
      end
    end
  end

  // Track raw reads and results of the groups in the core
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      raw_rd  <= '0;
      raw_wr  <= '0;
      core_rd <= '0;
      core_wr <= '0;
    end else begin
      if (start) begin
        raw_wr  <= raw_wr + 1'b1;
        core_wr <= core_wr + 1'b1;
      end
      if (raw_done) begin
        raw_rd <= raw_rd + 1'b1;
      end
      if (q_done) begin
        core_rd <= core_rd + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      raw_base[raw_wr]   <= head_base;
      raw_slot[raw_wr]   <= head_slot;
      core_ring[core_wr] <= ring_alloc;
    end
  end

  // Free store slots in order once read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_read <= '0;
      rel_slot <= '0;
      cov_bus.rel <= 1'b0;
    end else begin
      cov_bus.rel <= 1'b0;
      if (advance && head_hdr.missing) begin
        slot_read[head_slot] <= 1'b1;
      end
      if (raw_done) begin
        slot_read[raw_slot[raw_rd]] <= 1'b1;
      end
      if (slot_read[rel_slot]) begin
        slot_read[rel_slot] <= 1'b0;
        rel_slot <= next_slot(rel_slot);
        cov_bus.rel <= 1'b1;
      end
    end
  end

  // Allocate ring slots in list order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_alloc  <= '0;
      ring_commit <= '0;
      ring_used   <= '0;
      ring_done   <= '0;
    end else begin
      ring_used <= ring_used + (RSLOT_W + 1)'(ring_take) - (RSLOT_W + 1)'(qring_bus.rel);
      if (ring_take) begin
        ring_alloc <= ring_alloc + 1'b1;
        ring_done[ring_alloc] <= head_hdr.missing;
      end
      if (q_done) begin
        ring_done[core_ring[core_rd]] <= 1'b1;
      end
      if (commit_now) begin
        ring_commit <= ring_commit + 1'b1;
        ring_done[ring_commit] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ring_take) begin
      ring_hdr[ring_alloc].slot <= head_hdr.slot;
      ring_hdr[ring_alloc].epoch <= head_hdr.epoch;
      ring_hdr[ring_alloc].cov_pos <= head_hdr.cov_pos + run_sent;
      ring_hdr[ring_alloc].missing <= head_hdr.missing;
      ring_hdr[ring_alloc].singular <= 1'b0;
      ring_hdr[ring_alloc].qexp <= '0;
    end
    if (q_done) begin
      ring_hdr[core_ring[core_rd]].singular <= q_singular;
      ring_hdr[core_ring[core_rd]].qexp <= q_qexp;
    end
  end

  // Commit in list order in a cycle free of column writes, which share the ring slot index
  assign commit_now = ring_done[ring_commit] && !q_wr_en;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      qring_bus.wr_en  <= 1'b0;
      qring_bus.commit <= 1'b0;
    end else begin
      qring_bus.wr_en  <= q_wr_en;
      qring_bus.commit <= commit_now;
    end
  end

  always_ff @(posedge clk) begin
    if (q_wr_en) begin
      qring_bus.wr_slot <= core_ring[core_rd];
      qring_bus.wr_col  <= q_wr_col;
      qring_bus.wr_data <= q_wr_data;
    end else if (commit_now) begin
      qring_bus.wr_slot <= ring_commit;
    end
    if (commit_now) begin
      qring_bus.hdr <= ring_hdr[ring_commit];
    end
  end

  dn_cinv_core #(
      .NANT(NANT),
      .CINV_MACS(CINV_MACS)
  ) u_core (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
      .start_hdr(start_hdr),
      .start_ready(start_ready),
      .rd_en(rd_en),
      .rd_beat(rd_beat),
      .rd_data(rd_data),
      .raw_done(raw_done),
      .q_wr_en(q_wr_en),
      .q_wr_col(q_wr_col),
      .q_wr_data(q_wr_data),
      .q_done(q_done),
      .q_qexp(q_qexp),
      .q_singular(q_singular)
  );

endmodule
