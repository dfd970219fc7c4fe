// Whitened granule normalization and output buffers

module dn_wht_out
  import dn_pkg::*;
#(
    parameter  int NANT       = 32,
    parameter  int NLAYER     = 8,
    parameter  int WHT_MACS   = 256,
    parameter  int HS_SLOT_W  = 7,
    parameter  int BEAT_IDX_W = 4,
    localparam int LIDX_W     = (NLAYER > 1) ? $clog2(NLAYER) : 1,
    localparam int TERMS      = wht_terms(NANT, WHT_MACS),
    localparam int LANES      = WHT_MACS / TERMS,
    localparam int PARTS      = NLAYER / LANES,
    localparam int BW_W       = MANT_W + SMP_W + 1 + $clog2(NANT),
    localparam int BADDR_W    = $clog2(NANT * PARTS)
) (
    input logic clk,
    input logic rst_n,

    // Whitened entries from the MAC array
    input logic                              bw_wr_en,
    input logic                              bw_wr_half,
    input logic [BADDR_W-1:0]                bw_wr_addr,
    input logic                              bw_wr_first,
    input logic                              bw_wr_last,
    input logic [  LANES-1:0][1:0][BW_W-1:0] bw_wr_data,

    // Half of the entry RAM claimed by a starting granule
    input  logic       half_claim,
    input  logic       half_claim_idx,
    output logic [1:0] half_free,

    // Output buffer taken by a granule at the end of its MAC pass
    input logic alloc_en,
    input logic alloc_half,
    input dn_gran_hdr_t alloc_hdr,
    input logic signed [QEXP_W-1:0] alloc_qexp,
    input logic [HS_SLOT_W-1:0] alloc_hs_slot,
    input logic [NANT*NLAYER-1:0][CPLX_W-1:0] alloc_hn,
    output logic alloc_ready,

    // Granules to the Gram unit
    output logic out_valid,
    output dn_gran_hdr_t out_hdr,
    input logic [LIDX_W-1:0] col_a_idx,
    input logic [LIDX_W-1:0] col_b_idx,
    output logic [NANT-1:0][CPLX_W-1:0] col_a,
    output logic [NANT-1:0][CPLX_W-1:0] col_b,
    input logic out_take,

    // Whitened beats to the H store
    output logic b_wr_en,
    input logic b_wr_ready,
    output logic [HS_SLOT_W-1:0] b_wr_slot,
    output logic [BEAT_IDX_W-1:0] b_wr_beat,
    output logic [AXIS_IN_W-1:0] b_wr_data,

    output logic empty
);

  localparam int ENTRIES = NANT * NLAYER;
  localparam int BEATS = ENTRIES / BEAT_LANES;
  localparam int ROWS = NANT * PARTS;
  localparam int PAIRS = ROWS / 2;
  localparam int PAIR_W = BADDR_W - 1;
  localparam int RAM_W = LANES * 2 * BW_W;
  localparam int SH_W = 8;
  localparam int PART_W = (PARTS > 1) ? $clog2(PARTS) : 1;
  localparam int COL_W = (NANT > 1) ? $clog2(NANT) : 1;

  typedef logic [ENTRIES-1:0][CPLX_W-1:0] granule_t;

  // Entry RAMs of the even and odd words, one half of each per granule, so that the
  // normalization reads two words a cycle
  logic rd_en;
  logic [PAIR_W:0] rd_addr;
  logic [1:0][RAM_W-1:0] rd_data;

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    dn_ram_1r1w #(
        .WIDTH(RAM_W),
        .DEPTH(2 << PAIR_W)
    ) u_ram (
        .clk(clk),
        .wr_en(bw_wr_en && (bw_wr_addr[0] == 1'(bank))),
        .wr_addr({bw_wr_half, bw_wr_addr[BADDR_W-1:1]}),
        .wr_data(bw_wr_data),
        .rd_en(rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data[bank])
    );
  end

  // Magnitude bits of each half
  logic [BW_W-1:0] mag_bits;
  logic [1:0][BW_W-1:0] max_bits;

  always_comb begin
    mag_bits = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int part = 0; part < 2; part++) begin
        logic signed [BW_W-1:0] value;
        value = bw_wr_data[lane][part];
        mag_bits = mag_bits | (value[BW_W-1] ? -value : value);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (bw_wr_en) begin
      max_bits[bw_wr_half] <= (bw_wr_first ? '0 : max_bits[bw_wr_half]) | mag_bits;
    end
  end

  // Half states
  logic [1:0] half_busy;
  logic [1:0] half_full;
  logic [1:0] half_alloc;
  logic [1:0] half_slot;

  // Output buffer states
  logic [1:0] slot_used;
  logic [1:0] slot_normed;
  logic [1:0] slot_taken;
  logic [1:0] slot_emitted;
  logic alloc_ptr;
  logic gram_ptr;
  logic emit_ptr;
  granule_t [1:0] hn_s;
  granule_t [1:0] bm_s;
  granule_t hn_head;
  granule_t bm_head;
  granule_t bm_emit;
  dn_gran_hdr_t hdr_s[2];
  logic signed [QEXP_W-1:0] qexp_s[2];
  logic [HS_SLOT_W-1:0] hs_slot_s[2];

  // Normalization pass
  logic norm_active;
  logic norm_ptr;
  logic norm_start;
  logic norm_last_read;
  logic [PAIR_W-1:0] norm_addr;
  logic [1:0][COL_W-1:0] norm_row;
  logic [1:0][PART_W-1:0] norm_part;
  logic norm_slot;
  logic [SH_W-1:0] norm_right;
  logic [SH_W-1:0] norm_left;
  logic [6:0] peak_len;
  logic signed [SH_W-1:0] sb_calc;

  assign half_free = ~half_busy;
  assign norm_start = !norm_active && half_full[norm_ptr] && half_alloc[norm_ptr];
  assign norm_last_read = norm_active && (norm_addr == PAIR_W'(PAIRS - 1));
  assign rd_en = norm_active;
  assign rd_addr = {norm_ptr, norm_addr};

  // Row and part of the word two words on
  function automatic logic [COL_W+PART_W-1:0] word_after(
      input logic [COL_W-1:0] row, input logic [PART_W-1:0] part, input int step);
    int next_row;
    int next_part;
    next_row  = int'(row);
    next_part = int'(part) + step;
    for (int wrap = 0; wrap < 2; wrap++) begin
      if (next_part >= PARTS) begin
        next_part = next_part - PARTS;
        next_row  = next_row + 1;
      end
    end
    return {COL_W'(next_row), PART_W'(next_part)};
  endfunction

  // Shift that brings the largest component to 16 bits
  assign peak_len = bit_length(64'(max_bits[norm_ptr]));
  assign sb_calc  = (peak_len == '0) ? '0 : SH_W'(peak_len) - SH_W'(SMP_W - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      half_busy <= '0;
      half_full <= '0;
      half_alloc <= '0;
      norm_active <= 1'b0;
      norm_ptr <= 1'b0;
      norm_addr <= '0;
      norm_row <= '0;
      norm_part <= '0;
    end else begin
      // Claim, fill and free the halves
      if (half_claim) begin
        half_busy[half_claim_idx] <= 1'b1;
      end
      if (bw_wr_en && bw_wr_last) begin
        half_full[bw_wr_half] <= 1'b1;
      end
      if (alloc_en) begin
        half_alloc[alloc_half] <= 1'b1;
      end

      // Step through the words of one half. The half is free again from the start of the pass,
      // because the pass reads two words a cycle and the next granule's first write comes
      // several cycles after its start.
      if (norm_start) begin
        norm_active <= 1'b1;
        norm_addr <= '0;
        norm_row[0] <= '0;
        norm_part[0] <= '0;
        {norm_row[1], norm_part[1]} <= word_after('0, '0, 1);
        half_full[norm_ptr] <= 1'b0;
        half_alloc[norm_ptr] <= 1'b0;
        half_busy[norm_ptr] <= 1'b0;
      end else if (norm_active) begin
        norm_addr <= norm_addr + 1'b1;
        for (int word = 0; word < 2; word++) begin
          {norm_row[word], norm_part[word]} <= word_after(norm_row[word], norm_part[word], 2);
        end
        if (norm_last_read) begin
          norm_active <= 1'b0;
          norm_ptr <= !norm_ptr;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_en) begin
      half_slot[alloc_half] <= alloc_ptr;
    end
    if (norm_start) begin
      norm_slot  <= half_slot[norm_ptr];
      norm_right <= sb_calc[SH_W-1] ? '0 : sb_calc;
      norm_left  <= sb_calc[SH_W-1] ? -sb_calc : '0;
    end
  end

  // Round stage
  logic round_valid;
  logic round_last;
  logic round_slot;
  logic [1:0][COL_W-1:0] round_row;
  logic [1:0][PART_W-1:0] round_part;
  logic signed [BW_W:0] rounded[2][LANES][2];
  logic signed [BW_W:0] rounded_q[2][LANES][2];
  logic [SH_W-1:0] round_right;
  logic [SH_W-1:0] round_left;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      round_valid <= 1'b0;
    end else begin
      round_valid <= rd_en;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_en) begin
      round_last  <= norm_last_read;
      round_slot  <= norm_slot;
      round_right <= norm_right;
      round_left  <= norm_left;
      round_row   <= norm_row;
      round_part  <= norm_part;
    end
  end

  always_comb begin
    for (int word = 0; word < 2; word++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int part = 0; part < 2; part++) begin
          logic signed [BW_W-1:0] value;
          logic signed [  BW_W:0] bias;
          value = rd_data[word][(2*lane+part)*BW_W+:BW_W];
          bias  = '0;
          if (round_right != '0) begin
            bias = ((BW_W + 1)'(1) << (round_right - 1'b1)) - (BW_W + 1)'(value[BW_W-1]);
          end
          rounded[word][lane][part] = (BW_W + 1)'(value) + bias;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (round_valid) begin
      rounded_q <= rounded;
    end
  end

  // Shift and saturate stage
  logic shift_valid;
  logic shift_last;
  logic shift_slot;
  logic [1:0][COL_W-1:0] shift_row;
  logic [1:0][PART_W-1:0] shift_part;
  logic [1:0][LANES-1:0][CPLX_W-1:0] shifted;
  logic [SH_W-1:0] shift_right;
  logic [SH_W-1:0] shift_left;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shift_valid <= 1'b0;
    end else begin
      shift_valid <= round_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (round_valid) begin
      shift_last  <= round_last;
      shift_slot  <= round_slot;
      shift_row   <= round_row;
      shift_part  <= round_part;
      shift_right <= round_right;
      shift_left  <= round_left;
    end
  end

  function automatic logic [SMP_W-1:0] saturate(input logic signed [BW_W+SMP_W:0] value);
    localparam logic signed [BW_W+SMP_W:0] TOP = (2 ** (SMP_W - 1)) - 1;
    if (value > TOP) begin
      return SMP_W'(TOP);
    end else if (value < -TOP) begin
      return SMP_W'(-TOP);
    end
    return value[SMP_W-1:0];
  endfunction

  always_comb begin
    for (int word = 0; word < 2; word++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int part = 0; part < 2; part++) begin
          logic signed [BW_W+SMP_W:0] wide;
          wide = (BW_W + SMP_W + 1)'(rounded_q[word][lane][part]);
          wide = (shift_right != '0) ? (wide >>> shift_right) : (wide <<< shift_left);
          shifted[word][lane][SMP_W*part+:SMP_W] = saturate(wide);
        end
      end
    end
  end

  // Output buffers
  logic gram_slot_free;
  logic emit_slot_free;
  logic [BEAT_IDX_W-1:0] emit_beat;
  logic emit_last;
  logic emit_go;

  assign alloc_ready = !slot_used[alloc_ptr];
  assign out_valid = slot_normed[gram_ptr] && !slot_taken[gram_ptr];
  assign out_hdr = hdr_s[gram_ptr];
  assign emit_last = (emit_beat == BEAT_IDX_W'(BEATS - 1));
  assign emit_go = b_wr_en && b_wr_ready;
  assign gram_slot_free = out_take && (slot_emitted[gram_ptr] || (emit_go && emit_last
      && (emit_ptr == gram_ptr)));
  assign emit_slot_free = emit_go && emit_last && slot_taken[emit_ptr];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_used <= '0;
      slot_normed <= '0;
      slot_taken <= '0;
      slot_emitted <= '0;
      alloc_ptr <= 1'b0;
      gram_ptr <= 1'b0;
      emit_ptr <= 1'b0;
      emit_beat <= '0;
    end else begin
      if (alloc_en) begin
        slot_used[alloc_ptr] <= 1'b1;
        alloc_ptr <= !alloc_ptr;
      end
      if (shift_valid && shift_last) begin
        slot_normed[shift_slot] <= 1'b1;
      end

      // Gram unit takes the head
      if (out_take) begin
        slot_taken[gram_ptr] <= 1'b1;
        gram_ptr <= !gram_ptr;
      end

      // H store takes the beats
      if (emit_go) begin
        emit_beat <= emit_last ? '0 : emit_beat + 1'b1;
        if (emit_last) begin
          slot_emitted[emit_ptr] <= 1'b1;
          emit_ptr <= !emit_ptr;
        end
      end

      // Free a buffer once both are done
      if (gram_slot_free) begin
        slot_used[gram_ptr] <= 1'b0;
        slot_normed[gram_ptr] <= 1'b0;
        slot_taken[gram_ptr] <= 1'b0;
        slot_emitted[gram_ptr] <= 1'b0;
      end
      if (emit_slot_free) begin
        slot_used[emit_ptr] <= 1'b0;
        slot_normed[emit_ptr] <= 1'b0;
        slot_taken[emit_ptr] <= 1'b0;
        slot_emitted[emit_ptr] <= 1'b0;
      end
    end
  end

  // Buffer contents
  always_ff @(posedge clk) begin
    for (int slot = 0; slot < 2; slot++) begin
      if (alloc_en && (alloc_ptr == 1'(slot))) begin
        hn_s[slot] <= alloc_hn;
      end
      if (shift_valid && (shift_slot == 1'(slot))) begin
        for (int word = 0; word < 2; word++) begin
          int word_group;
          word_group = int'(shift_row[word]) * PARTS + int'(shift_part[word]);
          for (int group = 0; group < ROWS; group++) begin
            if (word_group == group) begin
              bm_s[slot][group*LANES+:LANES] <= shifted[word];
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_en) begin
      hdr_s[alloc_ptr] <= alloc_hdr;
      qexp_s[alloc_ptr] <= alloc_qexp;
      hs_slot_s[alloc_ptr] <= alloc_hs_slot;
    end
    if (norm_start) begin
      hdr_s[half_slot[norm_ptr]].uexp <= hdr_s[half_slot[norm_ptr]].cov_missing ? '0
          : UEXP_W'(2 * int'(hdr_s[half_slot[norm_ptr]].hexp) - int'(sb_calc)
          - int'(qexp_s[half_slot[norm_ptr]]));
    end
  end

  // Column reads, data one cycle after the index. Pick the buffer once and then the layer of
  // each antenna, to avoid a variable select across the whole granule.
  assign hn_head = gram_ptr ? hn_s[1] : hn_s[0];
  assign bm_head = gram_ptr ? bm_s[1] : bm_s[0];

  always_ff @(posedge clk) begin
    for (int ant = 0; ant < NANT; ant++) begin
      logic [NLAYER-1:0][CPLX_W-1:0] hn_layers;
      logic [NLAYER-1:0][CPLX_W-1:0] bm_layers;
      hn_layers = hn_head[ant*NLAYER+:NLAYER];
      bm_layers = bm_head[ant*NLAYER+:NLAYER];
      col_a[ant] <= (int'(col_a_idx) < NLAYER) ? hn_layers[int'(col_a_idx)] : '0;
      col_b[ant] <= (int'(col_b_idx) < NLAYER) ? bm_layers[int'(col_b_idx)] : '0;
    end
  end

  // Beats to the H store
  assign b_wr_en = slot_normed[emit_ptr] && !slot_emitted[emit_ptr];
  assign b_wr_slot = hs_slot_s[emit_ptr];
  assign b_wr_beat = emit_beat;
  assign bm_emit = emit_ptr ? bm_s[1] : bm_s[0];
  assign b_wr_data = bm_emit[BEAT_LANES*emit_beat+:BEAT_LANES];

  assign empty = (slot_used == '0) && (half_busy == '0);

endmodule
