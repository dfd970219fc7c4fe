// Inverter datapath and step-driven interconnect

module dn_inv_xbar
  import dn_pkg::*;
  import dn_inv_pkg::*;
#(
    parameter int PB = 4,
    parameter int INV_II = 1,
    localparam int NB = PB * (PB + 1) / 2
) (
    input logic clk,
    input logic rst_n,

    // Granule issued this cycle
    input dn_ctrl_t issue,

    // Operand memories, one cycle after issue
    input dn_blk_t [     NB-1:0]      ring_blk,
    input logic    [FLOOR_W-1:0]      ring_floor,
    input dn_blk_t [  NBANK-1:0][3:0] bank_blk,

    // Results, ALPHA cycles after issue
    output dn_ctrl_t              done,
    output dn_blk_t  [NWRITE-1:0] done_blk,
    output logic                  done_flag,

    // Control of the granule one cycle before its results
    output dn_ctrl_t pre_done
);

  localparam int NOPND = 3;
  localparam int NGROUP = NUNIT + 1;
  localparam int G_FETCH = NUNIT;
  localparam int NCAND = NB + 4 * NBANK;
  localparam int ALPHA = alpha_of(INV_II);
  localparam int SIDE_W = GSLOT_W + 2 * RSLOT_W + 1;
  localparam int PH_W = (INV_II > 1) ? $clog2(INV_II) : 1;
  localparam int NWIN = ALPHA / INV_II + 2;
  localparam dn_blk_t ZERO_BLK = '{exp: BEXP_MIN, ent: '0};

  // Steps a build of PB block rows can run. Paths used only by larger programs
  // are left out, so a block size above the build's NLAYER is not supported.
  function automatic logic step_reachable(int s);
    if (PB >= 4) begin
      return 1'b1;
    end
    if (PB >= 2) begin
      return s == int'(STEP_P2) || s == int'(STEP_P4);
    end
    return s == int'(STEP_P2);
  endfunction

  // Cycle, counted from issue, at which a source group has its data
  function automatic int group_stage(int g);
    return (g == G_FETCH) ? FETCH_LAT : unit_done(g, INV_II);
  endfunction

  // Operand memory candidate of a fetch, or -1 when it reads nothing in this build
  function automatic int fetch_cand(dn_fetch_t f);
    int r;
    int c;
    r = int'(f.blk[3:2]);
    c = int'(f.blk[1:0]);
    if (f.kind == FETCH_RING && r < PB && c < PB && r <= c) begin
      return upper_index(PB, r, c);
    end
    if (f.kind == FETCH_BANK && int'(f.bank) < NBANK && PB == 4) begin
      return NB + 4 * int'(f.bank) + 2 * int'(f.blk[2]) + int'(f.blk[0]);
    end
    return -1;
  endfunction

  // Table scans read one field of each step entry
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [NCAND-1:0] fetch_cands(int k);
    logic [NCAND-1:0] m;
    m = '0;
    for (int s = 0; s < NSTEP; s++) begin
      dn_step_t entry;
      int j;
      entry = step_entry(STEP_W'(s));
      j = fetch_cand(entry.fetch[k]);
      if (step_reachable(s) && j >= 0) begin
        m[j] = 1'b1;
      end
    end
    return m;
  endfunction

  // Source of one unit operand at a step, or none when the build cannot run the step
  function automatic dn_src_t step_src(int s, int u, int p);
    dn_step_t entry;
    entry = step_entry(STEP_W'(s));
    return step_reachable(s) ? entry.src[u][p] : '0;
  endfunction

  // Source groups and fetch slots that feed one unit operand
  function automatic logic [NGROUP-1:0] operand_groups(int u, int p);
    logic [NGROUP-1:0] m;
    m = '0;
    for (int s = 0; s < NSTEP; s++) begin
      dn_src_t src;
      src = step_src(s, u, p);
      if (src.kind == SRC_FETCH) begin
        m[G_FETCH] = 1'b1;
      end else if (src.kind == SRC_UNIT) begin
        m[int'(src.idx)] = 1'b1;
      end
    end
    return m;
  endfunction

  function automatic logic [NFETCH-1:0] operand_slots(int u, int p);
    logic [NFETCH-1:0] m;
    m = '0;
    for (int s = 0; s < NSTEP; s++) begin
      dn_src_t src;
      src = step_src(s, u, p);
      if (src.kind == SRC_FETCH) begin
        m[int'(src.idx)] = 1'b1;
      end
    end
    return m;
  endfunction

  function automatic logic [NGROUP-1:0] write_groups(int w);
    logic [NGROUP-1:0] m;
    m = '0;
    for (int s = 0; s < NSTEP; s++) begin
      dn_step_t entry;
      dn_dest_kind_e kind;
      logic [2:0] unit;
      entry = step_entry(STEP_W'(s));
      kind  = entry.write[w].kind;
      unit  = entry.write[w].unit;
      if (step_reachable(s) && kind != DEST_NONE) begin
        m[int'(unit)] = 1'b1;
      end
    end
    return m;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Index of the only bit set in a mask, or -1. A select with one source needs
  // no zero default, because a unit ignores an operand that its step leaves unused.
  function automatic int only_bit(logic [31:0] m);
    int n;
    int at;
    n  = 0;
    at = -1;
    for (int i = 0; i < 32; i++) begin
      if (m[i]) begin
        n++;
        at = i;
      end
    end
    return (n == 1) ? at : -1;
  endfunction

  function automatic logic unit_used(int u);
    return operand_groups(u, 0) != '0;
  endfunction

  logic [PH_W-1:0] phase_q;
  logic win_end;
  logic [NWIN-1:0] win_valid_q;
  logic [NWIN-1:0][PH_W-1:0] win_phase_q;
  logic [NWIN-1:0][STEP_W-1:0] win_step_q;
  logic [NWIN-1:0][SIDE_W-1:0] win_side_q;
  logic [SIDE_W-1:0] side_now;
  logic [SIDE_W-1:0] side_at;
  logic [ALPHA:0] valid_at;
  logic [ALPHA:0][STEP_W-1:0] step_at;
  logic pre_valid_q;
  logic [STEP_W-1:0] pre_step_q;
  logic done_valid_q;
  logic [STEP_W-1:0] done_step_q;
  logic flag_a;
  logic flag_b;
  logic [SIDE_W-1:0] side_pre;
  logic [SIDE_W-1:0] side_q;
  dn_blk_t fetch_blk[NFETCH];
  logic [FLOOR_W-1:0] floor_a_q;
  logic [FLOOR_W-1:0] floor_b;
  dn_blk_t unit_out[NUNIT];
  logic [NUNIT-1:0] unit_out_valid;
  logic [1:0] inv_flag;

  // Record each issue with its phase in a window of INV_II cycles. Issues come
  // at least INV_II cycles apart, so a window holds at most one, and a shift
  // per window carries the issues down the datapath. At INV_II = 1 this is a
  // plain shift register of valid bits, step numbers and slot fields.
  assign win_end  = phase_q == PH_W'(INV_II - 1);
  assign side_now = {issue.gidx, issue.in_slot, issue.out_slot, issue.step_last};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_q <= '0;
      win_valid_q <= '0;
    end else begin
      phase_q <= win_end ? '0 : phase_q + 1'b1;
      if (win_end) begin
        win_valid_q <= {win_valid_q[NWIN-2:1], win_valid_q[0] || issue.valid, 1'b0};
      end else if (issue.valid) begin
        win_valid_q[0] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (win_end) begin
      win_phase_q[NWIN-1:2] <= win_phase_q[NWIN-2:1];
      win_step_q[NWIN-1:2] <= win_step_q[NWIN-2:1];
      win_side_q[NWIN-1:2] <= win_side_q[NWIN-2:1];
      win_phase_q[1] <= issue.valid ? phase_q : win_phase_q[0];
      win_step_q[1] <= issue.valid ? issue.step : win_step_q[0];
      win_side_q[1] <= issue.valid ? side_now : win_side_q[0];
    end else if (issue.valid) begin
      win_phase_q[0] <= phase_q;
      win_step_q[0]  <= issue.step;
      win_side_q[0]  <= side_now;
    end
  end

  // Find the issue of k cycles ago in the window that holds it
  assign valid_at[0] = issue.valid;
  assign step_at[0]  = issue.step;

  for (genvar k = 1; k <= ALPHA; k++) begin : g_tap
    localparam int WIN = k / INV_II;
    localparam int BACK = k % INV_II;

    if (BACK == 0) begin : g_aligned
      assign valid_at[k] = win_valid_q[WIN] && (INV_II == 1 || win_phase_q[WIN] == phase_q);
      assign step_at[k]  = win_step_q[WIN];
    end else begin : g_split
      logic [PH_W-1:0] then_phase;
      logic earlier;
      assign then_phase = phase_q - PH_W'(BACK);
      assign earlier = phase_q < PH_W'(BACK);
      assign valid_at[k] = earlier ? win_valid_q[WIN+1] && win_phase_q[WIN+1] == then_phase
          : win_valid_q[WIN] && win_phase_q[WIN] == then_phase;
      assign step_at[k] = earlier ? win_step_q[WIN+1] : win_step_q[WIN];
    end
  end

  // Take the slot fields at the write, which alone reads them
  if ((ALPHA - 2) % INV_II == 0) begin : g_side_aligned
    assign side_at = win_side_q[(ALPHA-2)/INV_II];
  end else begin : g_side_split
    assign side_at = (phase_q < PH_W'((ALPHA - 2) % INV_II)) ? win_side_q[(ALPHA-2)/INV_II+1]
        : win_side_q[(ALPHA-2)/INV_II];
  end

  // Every step decode below is registered from the stage before its use, so
  // the step taps drive only table lookups and never a wide select or a
  // delay-line write enable directly.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pre_valid_q  <= 1'b0;
      done_valid_q <= 1'b0;
    end else begin
      pre_valid_q  <= valid_at[ALPHA-2];
      done_valid_q <= pre_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    pre_step_q  <= step_at[ALPHA-2];
    done_step_q <= pre_step_q;
    side_pre    <= side_at;
    side_q      <= side_pre;
  end

  // Select the fetched operands of each slot
  for (genvar k = 0; k < NFETCH; k++) begin : g_fetch
    localparam dn_fetch_t [NSTEP-1:0] FETCH_ROM = fetch_rom(k);
    localparam logic [NCAND-1:0] CANDS = fetch_cands(k);
    localparam int ONLY = only_bit(32'(CANDS));
    dn_blk_t cand[NCAND];

    for (genvar j = 0; j < NB; j++) begin : g_ring
      assign cand[j] = ring_blk[j];
    end
    for (genvar j = 0; j < 4 * NBANK; j++) begin : g_bank
      assign cand[NB+j] = bank_blk[j/4][j%4];
    end

    if (ONLY >= 0) begin : g_one
      always_ff @(posedge clk) begin
        fetch_blk[k] <= cand[ONLY];
      end
    end else begin : g_pick
      logic [NCAND-1:0] pick_q;

      // Decode the candidate at issue
      always_ff @(posedge clk) begin
        int sel;
        sel = fetch_cand(FETCH_ROM[issue.step]);
        for (int j = 0; j < NCAND; j++) begin
          pick_q[j] <= CANDS[j] && sel == j;
        end
      end

      always_ff @(posedge clk) begin
        fetch_blk[k] <= ZERO_BLK;
        for (int j = 0; j < NCAND; j++) begin
          if (pick_q[j]) begin
            fetch_blk[k] <= cand[j];
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    floor_a_q <= ring_floor;
  end

  // Units in chain order, each operand delay-matched to the unit start
  for (genvar u = 0; u < NUNIT; u++) begin : g_unit
    localparam int T = unit_start(u, INV_II);
    localparam int NP = (u == U_INV_A || u == U_INV_B) ? 1 : ((u == U_ADD_A || u == U_ADD_B) ? 3 : 2);
    dn_blk_t unit_in[NOPND];
    logic [NOPND-1:0][1:0] unit_op;
    logic unit_valid;
    logic first_used;

    for (genvar p = 0; p < NOPND; p++) begin : g_opnd
      localparam dn_src_t [NSTEP-1:0] SRC_ROM = src_rom(u, p);
      localparam logic [NSTEP-1:0][1:0] OP_ROM = op_rom(u, p);
      localparam logic [NGROUP-1:0] GROUPS = (p < NP) ? operand_groups(u, p) : '0;
      localparam logic [NFETCH-1:0] SLOTS = operand_slots(u, p);
      dn_blk_t path[NGROUP];
      dn_src_t src;

      // Give every source stage its own delay line. Granules of different
      // steps can be in flight together when a new block starts, so two
      // sources of one operand may both write in the same cycle.
      for (genvar g = 0; g < NGROUP; g++) begin : g_group
        localparam int TW = group_stage(g);

        if (!GROUPS[g]) begin : g_none
          assign path[g] = ZERO_BLK;
        end else begin : g_path
          dn_blk_t source;
          logic source_en;

          if (TW > T || TW < 1) begin : g_order_check
            $error("dn_inv_xbar: operand of unit %0d needs a later result", u);
          end

          // Pick the fetch slot this operand reads
          if (g == G_FETCH) begin : g_src_fetch
            localparam int ONLY_SLOT = only_bit(32'(SLOTS));
            dn_src_t fsrc;

            assign fsrc = SRC_ROM[step_at[TW-1]];

            if (ONLY_SLOT >= 0) begin : g_one_slot
              logic unused_index;
              assign unused_index = ^fsrc.idx;
              assign source = fetch_blk[ONLY_SLOT];
            end else begin : g_pick_slot
              logic [NFETCH-1:0] slot_q;

              always_ff @(posedge clk) begin
                for (int k = 0; k < NFETCH; k++) begin
                  slot_q[k] <= SLOTS[k] && fsrc.kind == SRC_FETCH && int'(fsrc.idx) == k;
                end
              end

              always_comb begin
                source = ZERO_BLK;
                for (int k = 0; k < NFETCH; k++) begin
                  if (slot_q[k]) begin
                    source = fetch_blk[k];
                  end
                end
              end
            end
            assign source_en = fsrc.kind == SRC_FETCH;
          end else begin : g_src_unit
            dn_src_t usrc;
            assign usrc = SRC_ROM[step_at[TW-1]];
            assign source = unit_out[g];
            assign source_en = usrc.kind == SRC_UNIT && int'(usrc.idx) == g;
          end

          if (TW == T) begin : g_direct
            logic unused_enable;
            assign unused_enable = source_en;
            assign path[g] = source;
          end else begin : g_delay
            logic write_q;

            // Decode the write enable one stage ahead
            always_ff @(posedge clk) begin
              if (!rst_n) begin
                write_q <= 1'b0;
              end else begin
                write_q <= valid_at[TW-1] && source_en;
              end
            end

            dn_inv_dline #(
                .WIDTH  (BLK_W),
                .DELAY  (T - TW),
                .SPACING(INV_II)
            ) u_dline (
                .clk    (clk),
                .rst_n  (rst_n),
                .wr_en  (write_q),
                .wr_data(source),
                .rd_data(path[g])
            );
          end
        end
      end

      localparam int ONLY_GROUP = only_bit(32'(GROUPS));
      logic [1:0] op_q;

      // Decode the operand select and sign one stage ahead
      assign src = SRC_ROM[step_at[T-1]];

      always_ff @(posedge clk) begin
        op_q <= OP_ROM[step_at[T-1]];
      end

      assign unit_op[p] = op_q;

      if (ONLY_GROUP >= 0) begin : g_one
        logic unused_index;
        assign unused_index = ^src;
        assign unit_in[p]   = path[ONLY_GROUP];
      end else begin : g_pick
        logic [NGROUP-1:0] pick_q;

        always_ff @(posedge clk) begin
          for (int g = 0; g < NGROUP; g++) begin
            if (g == G_FETCH) begin
              pick_q[g] <= src.kind == SRC_FETCH;
            end else begin
              pick_q[g] <= GROUPS[g] && src.kind == SRC_UNIT && int'(src.idx) == g;
            end
          end
        end

        always_comb begin
          unit_in[p] = ZERO_BLK;
          for (int g = 0; g < NGROUP; g++) begin
            if (pick_q[g]) begin
              unit_in[p] = path[g];
            end
          end
        end
      end
    end

    assign first_used = g_opnd[0].src.kind != SRC_NONE;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        unit_valid <= 1'b0;
      end else begin
        unit_valid <= valid_at[T-1] && first_used;
      end
    end

    if (!unit_used(u)) begin : g_unused
      logic unused_inputs;
      assign unused_inputs = ^{unit_valid, unit_in[0], unit_in[1], unit_in[2], unit_op};
      assign unit_out[u] = ZERO_BLK;
      assign unit_out_valid[u] = 1'b0;
      if (u == U_INV_A || u == U_INV_B) begin : g_no_flag
        assign inv_flag[u/U_INV_B] = 1'b0;
      end
    end else if (u == U_INV_A || u == U_INV_B) begin : g_inv
      logic [FLOOR_W-1:0] floor;
      logic unused_inputs;
      assign floor = (u == U_INV_A) ? floor_a_q : floor_b;
      assign unused_inputs = ^{unit_in[1], unit_in[2], unit_op};
      dn_inv2 #(
          .INV_II(INV_II)
      ) u_inv2 (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (unit_valid),
          .in_blk   (unit_in[0]),
          .in_floor (floor),
          .out_valid(unit_out_valid[u]),
          .out_blk  (unit_out[u]),
          .out_flag (inv_flag[u/U_INV_B])
      );
    end else if (u == U_ADD_A || u == U_ADD_B) begin : g_add
      dn_add2 #(
          .INV_II(INV_II)
      ) u_add2 (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (unit_valid),
          .in_x     (unit_in[0]),
          .in_sx    (unit_op[0]),
          .in_y     (unit_in[1]),
          .in_sy    (unit_op[1]),
          .in_w     (unit_in[2]),
          .in_sw    (unit_op[2]),
          .out_valid(unit_out_valid[u]),
          .out_blk  (unit_out[u])
      );
    end else begin : g_mul
      logic unused_inputs;
      assign unused_inputs = ^{unit_in[2], unit_op[2]};
      dn_mul2 #(
          .INV_II(INV_II)
      ) u_mul2 (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (unit_valid),
          .in_x     (unit_in[0]),
          .in_opx   (unit_op[0]),
          .in_y     (unit_in[1]),
          .in_opy   (unit_op[1]),
          .out_valid(unit_out_valid[u]),
          .out_blk  (unit_out[u])
      );
    end
  end

  // Delay the floor to the second inverter
  if (unit_used(U_INV_B)) begin : g_floor_b
    logic floor_wr_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        floor_wr_q <= 1'b0;
      end else begin
        floor_wr_q <= valid_at[FETCH_LAT-1];
      end
    end

    dn_inv_dline #(
        .WIDTH  (FLOOR_W),
        .DELAY  (unit_start(U_INV_B, INV_II) - FETCH_LAT),
        .SPACING(INV_II)
    ) u_floor (
        .clk    (clk),
        .rst_n  (rst_n),
        .wr_en  (floor_wr_q),
        .wr_data(floor_a_q),
        .rd_data(floor_b)
    );
  end else begin : g_no_floor_b
    assign floor_b = '0;
  end

  // Carry the near-singular flags of both inverters to the write
  for (genvar f = 0; f < 2; f++) begin : g_flag
    localparam int U = (f == 0) ? U_INV_A : U_INV_B;
    localparam int TF = unit_done(U, INV_II);
    logic flag_in;
    logic flag_out;
    assign flag_in = inv_flag[f] && unit_out_valid[U];

    if (INV_II == 1) begin : g_shift
      logic [ALPHA:TF+1] flag_q;
      always_ff @(posedge clk) begin
        flag_q <= {flag_q[ALPHA-1:TF+1], flag_in};
      end
      assign flag_out = flag_q[ALPHA];
    end else begin : g_line
      // Write a word for every granule, so that a step without this unit reads zero
      dn_inv_dline #(
          .WIDTH  (1),
          .DELAY  (ALPHA - TF),
          .SPACING(INV_II)
      ) u_flag (
          .clk    (clk),
          .rst_n  (rst_n),
          .wr_en  (valid_at[TF]),
          .wr_data(flag_in),
          .rd_data(flag_out)
      );
    end

    if (f == 0) begin : g_a
      assign flag_a = flag_out;
    end else begin : g_b
      assign flag_b = flag_out;
    end
  end

  // Delay the results each write slot can take
  for (genvar w = 0; w < NWRITE; w++) begin : g_write
    localparam dn_write_t [NSTEP-1:0] WRITE_ROM = write_rom(w);
    localparam logic [NGROUP-1:0] GROUPS = write_groups(w);
    dn_blk_t path[NUNIT];
    dn_dest_kind_e kind;
    logic [2:0] unit;

    for (genvar v = 0; v < NUNIT; v++) begin : g_group
      localparam int TW = unit_done(v, INV_II);
      if (!GROUPS[v]) begin : g_none
        assign path[v] = ZERO_BLK;
      end else if (TW == ALPHA) begin : g_direct
        assign path[v] = unit_out[v];
      end else begin : g_delay
        dn_dest_kind_e src_kind;
        logic [2:0] src_unit;
        logic write_q;

        // Decode the write enable one stage ahead
        assign src_kind = WRITE_ROM[step_at[TW-1]].kind;
        assign src_unit = WRITE_ROM[step_at[TW-1]].unit;

        always_ff @(posedge clk) begin
          if (!rst_n) begin
            write_q <= 1'b0;
          end else begin
            write_q <= valid_at[TW-1] && src_kind != DEST_NONE && int'(src_unit) == v;
          end
        end

        dn_inv_dline #(
            .WIDTH  (BLK_W),
            .DELAY  (ALPHA - TW),
            .SPACING(INV_II)
        ) u_dline (
            .clk    (clk),
            .rst_n  (rst_n),
            .wr_en  (write_q),
            .wr_data(unit_out[v]),
            .rd_data(path[v])
        );
      end
    end

    // Decode the result select one stage ahead
    assign kind = WRITE_ROM[step_at[ALPHA-1]].kind;
    assign unit = WRITE_ROM[step_at[ALPHA-1]].unit;

    if (only_bit(32'(GROUPS)) >= 0) begin : g_one
      logic unused_select;
      assign unused_select = ^{kind, unit};
      assign done_blk[w]   = path[only_bit(32'(GROUPS))];
    end else begin : g_pick
      logic [NUNIT-1:0] pick_q;

      always_ff @(posedge clk) begin
        for (int v = 0; v < NUNIT; v++) begin
          pick_q[v] <= GROUPS[v] && kind != DEST_NONE && int'(unit) == v;
        end
      end

      always_comb begin
        done_blk[w] = ZERO_BLK;
        for (int v = 0; v < NUNIT; v++) begin
          if (pick_q[v]) begin
            done_blk[w] = path[v];
          end
        end
      end
    end
  end

  assign done = '{
          valid: done_valid_q,
          step: done_step_q,
          gidx: side_q[SIDE_W-1-:GSLOT_W],
          in_slot: side_q[2*RSLOT_W:RSLOT_W+1],
          out_slot: side_q[RSLOT_W:1],
          step_last: side_q[0]
      };
  assign pre_done = '{
          valid: pre_valid_q,
          step: pre_step_q,
          gidx: side_pre[SIDE_W-1-:GSLOT_W],
          in_slot: side_pre[2*RSLOT_W:RSLOT_W+1],
          out_slot: side_pre[RSLOT_W:1],
          step_last: side_pre[0]
      };
  assign done_flag = flag_a || flag_b;

endmodule
