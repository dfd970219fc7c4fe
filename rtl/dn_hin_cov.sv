// Covariance entry intake

module dn_hin_cov
  import dn_pkg::*;
#(
    parameter  int NANT       = 32,
    parameter  int NRB_MAX    = 273,
    localparam int DEPTH      = cov_groups_max(NRB_MAX),
    localparam int SLOT_IDX_W = $clog2(DEPTH),
    localparam int CBEATS     = cov_beats(NANT),
    localparam int CBEAT_W    = $clog2(CBEATS)
) (
    input logic clk,
    input logic rst_n,

    // Store room for an entry, with or without a missing run ahead of it
    output logic room_plain,
    output logic room_skip,
    output logic run_room,

    // Entry judged and accepted, in the judgment cycle
    input logic        accept,
    input logic        accept_skip,
    input dn_cov_hdr_t accept_hdr,
    input dn_cov_hdr_t skip_hdr,

    // Entry complete or dropped, in the cycle its last or breaking beat is taken
    input logic done,
    input logic drop,

    // Beats of the accepted entry, one cycle after they are taken
    input logic                 beat_valid,
    input logic [  CBEAT_W-1:0] beat_idx,
    input logic [AXIS_IN_W-1:0] beat_data,

    // Missing run left by an accepted granule that skips groups
    input logic        run_req,
    input dn_cov_hdr_t run_hdr,

    dn_cov_if.hin cov_bus
);

  localparam int RUNQ_DEPTH = 4;
  localparam int RUNQ_W = $clog2(RUNQ_DEPTH);
  localparam int ANT_W = $clog2(NANT);
  localparam int UM_W = 8;

  // Position of each diagonal entry of M in the entry's beats
  typedef logic [CBEATS-1:0][BEAT_LANES-1:0] diag_map_t;
  typedef logic [CBEATS-1:0][BEAT_LANES-1:0][ANT_W-1:0] diag_ant_t;

  function automatic diag_map_t diag_map();
    diag_map_t map;
    map = '0;
    for (int i = 0; i < NANT; i++) begin
      int e;
      e = i * NANT - i * (i - 1) / 2;
      map[1+e/BEAT_LANES][e%BEAT_LANES] = 1'b1;
    end
    return map;
  endfunction

  function automatic diag_ant_t diag_ant();
    diag_ant_t ant;
    ant = '0;
    for (int i = 0; i < NANT; i++) begin
      int e;
      e = i * NANT - i * (i - 1) / 2;
      ant[1+e/BEAT_LANES][e%BEAT_LANES] = ANT_W'(i);
    end
    return ant;
  endfunction

  localparam diag_map_t DIAG_MAP = diag_map();
  localparam diag_ant_t DIAG_ANT = diag_ant();

  // Slot bookkeeping
  logic [SLOT_IDX_W:0] held;
  logic [SLOT_IDX_W-1:0] alloc_next;
  logic [SLOT_IDX_W-1:0] entry_slot;
  logic entry_open;
  logic entry_pend;
  logic run_direct;
  dn_cov_hdr_t run_direct_hdr;
  logic [SLOT_IDX_W-1:0] run_direct_slot;
  logic [SLOT_IDX_W-1:0] alloc_base;
  logic [SLOT_IDX_W:0] held_base;
  logic queue_pop;

  // Missing runs waiting for a store slot
  dn_cov_hdr_t runq[RUNQ_DEPTH];
  logic [RUNQ_W-1:0] runq_rd;
  logic [RUNQ_W-1:0] runq_wr;
  logic [RUNQ_W:0] runq_count;

  // Header of the entry in progress
  dn_cov_hdr_t entry_hdr;
  logic [NANT-1:0] entry_mask;
  dn_cov_hdr_t pend_hdr;
  logic [SLOT_IDX_W-1:0] pend_slot;
  logic signed [DEXP_W-1:0] dexp[NANT];

  // Diagonal tracking
  logic [BEAT_LANES-1:0] lane_ok;
  logic signed [UM_W-1:0] lane_um[BEAT_LANES];
  logic stage_valid;
  logic stage_first;
  logic [BEAT_LANES-1:0] stage_ok;
  logic signed [UM_W-1:0] stage_um[BEAT_LANES];
  logic beat_ok;
  logic signed [UM_W-1:0] beat_um;
  logic um_seen;
  logic signed [UM_W-1:0] um;
  logic [2:0] done_pipe;
  logic signed [UM_W-1:0] u_value;
  logic [6:0] noise_bits;

  function automatic logic [6:0] pos_bits(input logic [SMP_W-1:0] value);
    return value[SMP_W-1] ? 7'd0 : bit_length(64'(value));
  endfunction

  function automatic logic [SLOT_IDX_W-1:0] next_slot(input logic [SLOT_IDX_W-1:0] slot);
    return (slot == SLOT_IDX_W'(DEPTH - 1)) ? '0 : slot + 1'b1;
  endfunction

  // Room seen by a judgment
  assign room_plain = (runq_count == '0) && (held < (SLOT_IDX_W + 1)'(DEPTH));
  assign room_skip = (runq_count == '0) && !entry_pend && !run_direct
      && (held + (SLOT_IDX_W + 1)'(2) <= (SLOT_IDX_W + 1)'(DEPTH));
  // The queue cannot overflow, because a run is queued only in the judgment of a granule
  // that needed run_room to be accepted, and at most one run is queued per cycle. An intake
  // close queues nothing.
  assign run_room = (runq_count != (RUNQ_W + 1)'(RUNQ_DEPTH));

  // A dropped entry gives its slot back at once
  assign alloc_base = drop ? entry_slot : alloc_next;
  assign held_base = held - (SLOT_IDX_W + 1)'(drop);

  // Push a queued run once every entry ahead of it has been pushed
  assign queue_pop = (runq_count != '0) && !entry_open && !entry_pend && !run_direct && !accept
      && (held_base < (SLOT_IDX_W + 1)'(DEPTH));

  // Allocate store slots in list order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_next <= '0;
      entry_slot <= '0;
      held <= '0;
      entry_open <= 1'b0;
      entry_pend <= 1'b0;
      run_direct <= 1'b0;
      runq_rd <= '0;
      runq_wr <= '0;
      runq_count <= '0;
    end else begin
      alloc_next <= alloc_base;
      held <= held_base - (SLOT_IDX_W + 1)'(cov_bus.rel);
      run_direct <= 1'b0;

      if (drop) begin
        entry_open <= 1'b0;
      end

      if (accept) begin
        entry_open <= 1'b1;
        run_direct <= accept_skip;
        run_direct_slot <= alloc_base;
        entry_slot <= accept_skip ? next_slot(alloc_base) : alloc_base;
        alloc_next <= accept_skip ? next_slot(next_slot(alloc_base)) : next_slot(alloc_base);
        held <= held_base + (SLOT_IDX_W + 1)'(accept_skip) + 1'b1 - (SLOT_IDX_W + 1)'(cov_bus.rel);
      end

      if (queue_pop) begin
        alloc_next <= next_slot(alloc_base);
        held <= held_base + 1'b1 - (SLOT_IDX_W + 1)'(cov_bus.rel);
        runq_rd <= runq_rd + 1'b1;
      end

      if (done) begin
        entry_open <= 1'b0;
        entry_pend <= 1'b1;
      end
      if (done_pipe[2]) begin
        entry_pend <= 1'b0;
      end

      if (run_req) begin
        runq_wr <= runq_wr + 1'b1;
      end
      runq_count <= runq_count + (RUNQ_W + 1)'(run_req) - (RUNQ_W + 1)'(queue_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      entry_hdr <= accept_hdr;
      run_direct_hdr <= skip_hdr;
    end
    if (run_req) begin
      runq[runq_wr] <= run_hdr;
    end
  end

  // Keep a complete entry for its push, because the next entry can be accepted meanwhile
  always_ff @(posedge clk) begin
    if (done) begin
      pend_hdr  <= entry_hdr;
      pend_slot <= entry_slot;
    end
  end

  assign entry_mask = entry_hdr.ant_mask[NANT-1:0];

  // Take the exponents from the header beat
  always_ff @(posedge clk) begin
    if (beat_valid && (beat_idx == '0)) begin
      for (int k = 0; k < NANT; k++) begin
        dexp[k] <= beat_data[16*k+:DEXP_W];
      end
    end
  end

  // Rate each unmasked diagonal entry of the beat
  always_comb begin
    for (int lane = 0; lane < BEAT_LANES; lane++) begin
      logic [ANT_W-1:0] ant;
      ant = DIAG_ANT[beat_idx][lane];
      lane_ok[lane] = (beat_idx != '0) && DIAG_MAP[beat_idx][lane] && entry_mask[ant];
      lane_um[lane] = UM_W'(2 * dexp[ant]) + UM_W'(pos_bits(beat_data[CPLX_W*lane+:SMP_W]));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
    end else begin
      stage_valid <= beat_valid;
    end
  end

  always_ff @(posedge clk) begin
    stage_first <= (beat_idx == '0);
    stage_ok <= beat_valid ? lane_ok : '0;
    stage_um <= lane_um;
  end

  // Largest of the beat in a tree of pairs, then of the entry
  always_comb begin
    logic [BEAT_LANES-1:0] level_ok;
    logic signed [UM_W-1:0] level_um[BEAT_LANES];
    level_ok = stage_ok;
    level_um = stage_um;
    for (int width = BEAT_LANES / 2; width >= 1; width = width / 2) begin
      for (int k = 0; k < width; k++) begin
        if (level_ok[2*k+1] && (!level_ok[2*k] || level_um[2*k+1] > level_um[2*k])) begin
          level_um[k] = level_um[2*k+1];
        end else begin
          level_um[k] = level_um[2*k];
        end
        level_ok[k] = level_ok[2*k] || level_ok[2*k+1];
      end
    end
    beat_ok = level_ok[0];
    beat_um = level_um[0];
  end

  always_ff @(posedge clk) begin
    if (stage_valid) begin
      if (stage_first) begin
        um_seen <= 1'b0;
      end else if (beat_ok && (!um_seen || beat_um > um)) begin
        um_seen <= 1'b1;
        um <= beat_um;
      end
    end
  end

  // Shift from the largest loaded diagonal
  assign noise_bits = bit_length(64'(pend_hdr.noise_var));

  always_comb begin
    u_value = UM_W'(noise_bits);
    if (um_seen && um > u_value) begin
      u_value = um;
    end
    u_value = u_value + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_pipe <= '0;
    end else begin
      done_pipe <= {done_pipe[1:0], done};
    end
  end

  // Write the raw beats
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cov_bus.wr_en <= 1'b0;
    end else begin
      cov_bus.wr_en <= beat_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid) begin
      cov_bus.wr_slot <= entry_slot;
      cov_bus.wr_beat <= beat_idx;
      cov_bus.wr_data <= beat_data;
    end
  end

  // Push entries and runs in list order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cov_bus.push <= 1'b0;
    end else begin
      cov_bus.push <= done_pipe[2] || run_direct || queue_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (done_pipe[2]) begin
      cov_bus.push_slot <= pend_slot;
      cov_bus.hdr <= pend_hdr;
      cov_bus.hdr.csh <= CSH_W'(u_value - 8'sd22);
    end else if (run_direct) begin
      cov_bus.push_slot <= run_direct_slot;
      cov_bus.hdr <= run_direct_hdr;
    end else if (queue_pop) begin
      cov_bus.push_slot <= alloc_base;
      cov_bus.hdr <= runq[runq_rd];
    end
  end

endmodule
