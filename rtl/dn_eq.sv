// MMSE equalizer

module dn_eq
  import dn_pkg::*;
#(
    parameter int NANT = 32,
    parameter int NLAYER = 8,
    parameter int EQ_ANT_PER_CYCLE = 16
) (
    input logic clk,
    input logic rst_n,

    dn_re_if.eq re_bus,
    dn_bank_if.eq bank_bus,
    dn_eqo_if.eq eqo_bus,
    dn_abort_if.eq abort_bus
);

  localparam int E = EQ_ANT_PER_CYCLE;
  localparam int BEATS = smp_beats(NANT);
  localparam int WORDS = NANT / E;
  localparam int WORD_IDX_W = (WORDS > 1) ? $clog2(WORDS) : 1;
  localparam int DATA_LANES = (NANT < BEAT_LANES) ? NANT : BEAT_LANES;
  localparam int DATA_W = DATA_LANES * CPLX_W;
  localparam int FULL_GROUPS = DATA_LANES / E;
  localparam int LAST_GROUPS = (NANT - BEAT_LANES * (BEATS - 1)) / E;
  localparam int GROUP_W = (FULL_GROUPS > 1) ? $clog2(FULL_GROUPS) : 1;
  localparam int BEAT_IDX_W = (BEATS > 1) ? $clog2(BEATS) : 1;
  localparam int RD_LAT = bank_bus.RD_LAT;
  localparam int PROD_W = SMP_W + WGT_W + 1;
  localparam int TREE_LEVELS = (E > 1) ? $clog2(E) : 0;
  localparam int ACC_W = PROD_W + $clog2(NANT_LIMIT);
  localparam int SHIFT_W = WEXP_W + 2;
  // One antenna per cycle takes the layers in two halves, which halves the multipliers
  localparam int STEPS = (E == 1 && NLAYER % 2 == 0) ? 2 : 1;
  localparam int STEP_LAYERS = NLAYER / STEPS;
  localparam int STEP_W = (STEPS > 1) ? $clog2(STEPS) : 1;
  localparam int ROUND_PASSES = round_passes();
  localparam int ROUND_LANES = 2 * NLAYER / ROUND_PASSES;
  localparam int ROUND_LAT = (ROUND_PASSES > 2) ? ROUND_PASSES + 2 : 4;
  localparam int FIFO_DEPTH = 32;
  localparam int FIFO_PTR_W = $clog2(FIFO_DEPTH);
  localparam int FIFO_CNT_W = FIFO_PTR_W + 1;
  localparam int USER_HIGH_W = OUT_TUSER_W - NLAYER_LIMIT * SINR_W;
  localparam int USER_W = USER_HIGH_W + NLAYER * SINR_W;
  localparam int FIFO_DATA_W = NLAYER * CPLX_W;
  localparam int FIFO_W = 1 + USER_W + FIFO_DATA_W;

  // Passes through the rounders, as many as the cycles between two REs allow
  function automatic int round_passes();
    int passes = 1;
    while ((2 * passes <= WORDS) && ((2 * NLAYER) % (2 * passes) == 0)) begin
      passes = 2 * passes;
    end
    return passes;
  endfunction

  // Flags that zero an RE
  localparam logic [FLAG_W-1:0] ZERO_FLAGS = FLAG_W'((1 << FLAG_EST_MISSING)
      | (1 << FLAG_EPOCH_MISMATCH) | (1 << FLAG_LATE) | (1 << FLAG_UNKNOWN_SLOT)
      | (1 << FLAG_ABORTED) | (1 << FLAG_TRUNCATED) | (1 << FLAG_COV_MISSING));

  // Tags that travel with every group through the pipeline
  typedef struct packed {
    logic first;
    logic last;
    logic [STEP_W-1:0] step;
    logic weighted;
    logic bank;
    logic [SLOT_W-1:0] slot;
    logic [EPOCH_W-1:0] epoch;
    logic [SYM_W-1:0] sym;
    logic [ALLOC_W-1:0] alloc;
    logic [LAYER_W-1:0] layers;
    logic [OSHIFT_W-1:0] out_shift;
    logic alloc_last;
    logic [FLAG_W-1:0] flags;
  } eq_tag_t;

  // Granule fields read with the weights
  typedef struct packed {
    logic [NLAYER-1:0][WEXP_W-1:0] wexp;
    logic [NLAYER-1:0][SINR_W-1:0] sinr;
    logic [FLAG_W-1:0] flags;
    logic present;
  } eq_gran_t;

  // RE beat as offered by the symbol buffer
  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [BEAT_IDX_W-1:0] beat;
    logic re_last;
    logic [SLOT_W-1:0] slot;
    logic [EPOCH_W-1:0] epoch;
    logic [SYM_W-1:0] sym;
    logic [ALLOC_W-1:0] alloc;
    logic [GIDX_W-1:0] gidx;
    logic [LAYER_W-1:0] layers;
    logic [OSHIFT_W-1:0] out_shift;
    logic alloc_last;
    logic [FLAG_W-1:0] flags;
    logic bank;
  } eq_re_t;

  initial begin
    assert ((BEAT_LANES % E == 0) && (NANT % E == 0))
    else $fatal(1, "EQ_ANT_PER_CYCLE must divide 16 and NANT");
    assert (RD_LAT >= 2)
    else $fatal(1, "the sample sums need a weight read latency of two cycles or more");
  end

  // Register the RE beats ahead of the acquire decision. This cuts the path
  // from the symbol buffer RAM through the bank grant back to its read enable.
  eq_re_t re_offer;
  eq_re_t re_in;
  // Lanes above NANT carry nothing in builds of fewer than 16 antennas
  /* verilator lint_off UNUSEDSIGNAL */
  logic [AXIS_IN_W-1:0] re_data;
  /* verilator lint_on UNUSEDSIGNAL */
  logic re_valid;
  logic re_take;

  assign re_data = re_bus.data;
  assign re_offer.data = re_data[DATA_W-1:0];
  assign re_offer.beat = re_bus.beat;
  assign re_offer.re_last = re_bus.re_last;
  assign re_offer.slot = re_bus.slot;
  assign re_offer.epoch = re_bus.epoch;
  assign re_offer.sym = re_bus.sym;
  assign re_offer.alloc = re_bus.alloc;
  assign re_offer.gidx = re_bus.gidx;
  assign re_offer.layers = re_bus.layers;
  assign re_offer.out_shift = re_bus.out_shift;
  assign re_offer.alloc_last = re_bus.alloc_last;
  assign re_offer.flags = re_bus.flags;
  assign re_offer.bank = re_bus.bank;

  dn_skid #(
      .WIDTH($bits(eq_re_t))
  ) u_re_slice (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(re_bus.valid),
      .in_ready(re_bus.ready),
      .in_data(re_offer),
      .out_valid(re_valid),
      .out_ready(re_take),
      .out_data(re_in)
  );

  logic [GROUP_W-1:0] group_q;
  logic [STEP_W-1:0] step_q;
  logic [WORD_IDX_W-1:0] word_q;
  logic [1:0] held_q;
  logic re_weighted_q;
  logic [FLAG_W-1:0] re_flags_q;
  logic re_bank_q;
  logic [FIFO_CNT_W-1:0] inflight_q;
  logic [FIFO_CNT_W-1:0] fifo_count_q;

  logic re_start;
  logic first_group;
  logic last_group;
  logic last_step;
  logic credit_ok;
  logic bank_live;
  logic bank_lost;
  logic bank_match;
  logic epoch_match;
  logic zero_in;
  logic start_zero;
  logic start_held;
  logic start_acquire;
  logic start_ok;
  logic issue;
  logic issue_weighted;
  logic [FLAG_W-1:0] issue_flags;
  logic issue_bank;
  logic acquired;
  logic abort_at_start;

  // Walk the antenna groups of each beat, and the layer steps of each group
  assign first_group = (re_in.beat == '0) && (group_q == '0);
  assign re_start = first_group && (step_q == '0);
  assign last_group = (re_in.beat == BEAT_IDX_W'(BEATS - 1))
      ? (group_q == GROUP_W'(LAST_GROUPS - 1)) : (group_q == GROUP_W'(FULL_GROUPS - 1));
  assign credit_ok = (inflight_q + fifo_count_q) < FIFO_CNT_W'(FIFO_DEPTH);

  // Check the bank named by the RE against its slot and epoch
  assign zero_in = |(re_in.flags & ZERO_FLAGS);
  assign bank_live = ((bank_bus.state[re_in.bank] == BANK_READY)
                      || (bank_bus.state[re_in.bank] == BANK_READ))
      && !bank_bus.expired[re_in.bank];
  assign bank_match = bank_live && !bank_lost && (bank_bus.slot[re_in.bank] == re_in.slot);
  assign epoch_match = (bank_bus.epoch[re_in.bank] == re_in.epoch);

  // The symbol buffer offers an RE only while its bank is usable, so a bank found gone here,
  // or gone at any time since the offer, expired after the offer. Zero such an RE as late
  // instead of waiting for a bank that will not return or now holds a later slot.
  assign start_zero = zero_in || abort_at_start || !bank_match || !epoch_match;
  assign start_held = !start_zero && held_q[re_in.bank];
  assign start_acquire = !start_zero && !held_q[re_in.bank]
      && (bank_bus.state[re_in.bank] == BANK_READY);

  // Acquire a ready bank with the first group of its first RE
  assign bank_bus.acq_req = re_valid && re_start && credit_ok && start_acquire;
  assign bank_bus.acq_bank = re_in.bank;
  assign acquired = bank_bus.acq_req && bank_bus.acq_gnt;

  // Issue a group once its RE may start. A zeroed RE takes one step per group.
  assign start_ok = credit_ok && (start_zero || start_held || acquired);
  assign issue = re_valid && (!re_start || start_ok);
  assign last_step = (STEPS == 1) || !issue_weighted || (step_q == STEP_W'(STEPS - 1));
  assign re_take = issue && last_group && last_step;

  // REs in the slice when an abort starts have left the symbol buffer but not started here,
  // so they are aborted as they start, as the buffer would have done.
  logic [1:0] slice_res_q;
  logic [1:0] slice_abort_q;
  logic slice_abort_on;
  logic slice_first_in;
  logic start_re;

  assign start_re = issue && re_start;
  assign slice_first_in = re_bus.valid && re_bus.ready && (re_bus.beat == '0);
  assign slice_abort_on = abort_bus.start ? (slice_res_q != '0) : (slice_abort_q != '0);
  assign abort_at_start = re_valid && re_start && slice_abort_on && !re_in.flags[FLAG_UNKNOWN_SLOT];

  // Count for each bank the REs offered up to the last cycle in which it was not usable,
  // the RE still offered among them, since the symbol buffer holds its offer. A later slot
  // with the same number can take the bank again while these REs wait behind a stalled output.
  logic [1:0][1:0] lost_q;
  logic [1:0] lost_load;
  logic [1:0] lost_next;

  assign lost_next = slice_res_q + 2'(re_bus.valid && (re_bus.beat == '0)) - 2'(start_re);
  assign bank_lost = (lost_q[re_in.bank] != '0);

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      lost_load[b] = !(((bank_bus.state[b] == BANK_READY) || (bank_bus.state[b] == BANK_READ))
                       && !bank_bus.expired[b]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lost_q <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (lost_load[b]) begin
          lost_q[b] <= lost_next;
        end else if (start_re && (lost_q[b] != '0)) begin
          lost_q[b] <= lost_q[b] - 1'b1;
        end
      end
    end
  end

  // Decide at the first group whether the RE is equalized
  always_comb begin
    issue_weighted = re_weighted_q;
    issue_flags = re_flags_q;
    issue_bank = re_bank_q;
    if (re_start) begin
      issue_weighted = !start_zero;
      issue_flags = re_in.flags;
      issue_bank = re_in.bank;
      if (abort_at_start) begin
        issue_flags = '0;
        issue_flags[FLAG_EPOCH_MISMATCH] = re_in.flags[FLAG_EPOCH_MISMATCH];
        issue_flags[FLAG_ABORTED] = 1'b1;
      end else if (!zero_in && !bank_match) begin
        issue_flags[FLAG_LATE] = 1'b1;
      end else if (!zero_in && !epoch_match) begin
        issue_flags[FLAG_EPOCH_MISMATCH] = 1'b1;
      end
    end
  end

  // Read one antenna group of weights per issued group
  assign bank_bus.rd_en   = issue && issue_weighted;
  assign bank_bus.rd_bank = issue_bank;
  assign bank_bus.rd_gidx = re_in.gidx;
  assign bank_bus.rd_word = word_q;

  // Track reads that have not returned, so a bank is never released under them.
  // An RE still offered ahead of the slice also keeps its bank.
  logic [RD_LAT-1:0] rd_pend_q;
  logic [RD_LAT-1:0] rd_pend_bank_q;
  logic [1:0] bank_busy;
  logic [1:0] offer_waits;
  logic [1:0] release_ok;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      offer_waits[b] = re_bus.valid && (re_bus.slot == bank_bus.slot[b]);
      bank_busy[b]   = bank_bus.rd_en && (bank_bus.rd_bank == 1'(b));
      for (int s = 0; s < RD_LAT; s++) begin
        bank_busy[b] = bank_busy[b] || (rd_pend_q[s] && (rd_pend_bank_q[s] == 1'(b)));
      end
      release_ok[b] = held_q[b] && !bank_busy[b] && !offer_waits[b]
          && ((re_valid && !re_in.flags[FLAG_UNKNOWN_SLOT] && (re_in.slot != bank_bus.slot[b]))
              || (bank_bus.expired[b] && !re_valid && !re_bus.valid));
    end
  end

  // Release a bank once the REs have moved past its slot, or once it expired and none wait.
  // An RE with an unknown slot tag belongs to no slot, so it never moves the REs past one.
  assign bank_bus.rel = |release_ok;
  assign bank_bus.rel_bank = !release_ok[0];

  // Advance the group position and bank ownership
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_q <= '0;
      step_q <= '0;
      word_q <= '0;
      held_q <= '0;
      re_weighted_q <= 1'b0;
      re_flags_q <= '0;
      re_bank_q <= 1'b0;
      rd_pend_q <= '0;
      rd_pend_bank_q <= '0;
    end else begin
      if (issue) begin
        step_q <= last_step ? '0 : step_q + 1'b1;
        if (last_step) begin
          group_q <= last_group ? '0 : group_q + 1'b1;
          word_q  <= (last_group && re_in.re_last) ? '0 : word_q + 1'b1;
        end
        re_weighted_q <= issue_weighted;
        re_flags_q <= issue_flags;
        re_bank_q <= issue_bank;
      end
      for (int b = 0; b < 2; b++) begin
        if (bank_bus.rel && (bank_bus.rel_bank == 1'(b))) begin
          held_q[b] <= 1'b0;
        end
        if (acquired && (bank_bus.acq_bank == 1'(b))) begin
          held_q[b] <= 1'b1;
        end
      end
      rd_pend_q <= {rd_pend_q[RD_LAT-2:0], bank_bus.rd_en};
      rd_pend_bank_q <= {rd_pend_bank_q[RD_LAT-2:0], bank_bus.rd_bank};
    end
  end

  // Delay the samples to meet their weights
  localparam int MUL_STAGE = RD_LAT;
  localparam int ACC_STAGE = RD_LAT + 2 + TREE_LEVELS;

  eq_tag_t issue_tag;
  logic [E-1:0][CPLX_W-1:0] issue_samples;

  always_comb begin
    issue_tag.first = first_group;
    issue_tag.last = last_group && re_in.re_last && last_step;
    issue_tag.step = step_q;
    issue_tag.weighted = issue_weighted;
    issue_tag.bank = issue_bank;
    issue_tag.slot = re_in.slot;
    issue_tag.epoch = re_in.epoch;
    issue_tag.sym = re_in.sym;
    issue_tag.alloc = re_in.alloc;
    issue_tag.layers = re_in.layers;
    issue_tag.out_shift = re_in.out_shift;
    issue_tag.alloc_last = re_in.alloc_last;
    issue_tag.flags = issue_flags;
    issue_samples = re_in.data[group_q*E*CPLX_W+:E*CPLX_W];
  end

  logic [ACC_STAGE:1] pipe_valid_q;
  eq_tag_t pipe_tag_q[ACC_STAGE:1];
  logic [E-1:0][CPLX_W-1:0] smp_q[MUL_STAGE-1:1];
  logic signed [E-1:0][SMP_W-1:0] smp_re_q;
  logic signed [E-1:0][SMP_W:0] smp_re_plus_im_q;
  logic signed [E-1:0][SMP_W:0] smp_im_minus_re_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pipe_valid_q <= '0;
    end else begin
      pipe_valid_q <= {pipe_valid_q[ACC_STAGE-1:1], issue};
    end
  end

  always_ff @(posedge clk) begin
    pipe_tag_q[1] <= issue_tag;
    smp_q[1] <= issue_samples;
    for (int s = 2; s <= ACC_STAGE; s++) begin
      pipe_tag_q[s] <= pipe_tag_q[s-1];
    end
    for (int s = 2; s < MUL_STAGE; s++) begin
      smp_q[s] <= smp_q[s-1];
    end
    for (int k = 0; k < E; k++) begin
      smp_re_q[k] <= smp_q[MUL_STAGE-1][k][SMP_W-1:0];
      smp_re_plus_im_q[k] <= (SMP_W + 1)'($signed(
          smp_q[MUL_STAGE-1][k][SMP_W-1:0]
      )) + (SMP_W + 1)'($signed(
          smp_q[MUL_STAGE-1][k][CPLX_W-1:SMP_W]
      ));
      smp_im_minus_re_q[k] <= (SMP_W + 1)'($signed(
          smp_q[MUL_STAGE-1][k][CPLX_W-1:SMP_W]
      )) - (SMP_W + 1)'($signed(
          smp_q[MUL_STAGE-1][k][SMP_W-1:0]
      ));
    end
  end

  eq_gran_t gran_rd;
  eq_gran_t gran_q  [ACC_STAGE:MUL_STAGE+1];

  assign gran_rd.wexp = bank_bus.rd_wexp;
  assign gran_rd.sinr = bank_bus.rd_sinr;
  assign gran_rd.flags = bank_bus.rd_flags;
  assign gran_rd.present = bank_bus.rd_present;

  always_ff @(posedge clk) begin
    gran_q[MUL_STAGE+1] <= gran_rd;
    for (int s = MUL_STAGE + 2; s <= ACC_STAGE; s++) begin
      gran_q[s] <= gran_q[s-1];
    end
  end

  // Hand each lane the weights of its layers
  logic [NLAYER-1:0][E-1:0][2*WGT_W-1:0] w_word;
  logic [STEP_LAYERS-1:0][STEPS-1:0][E-1:0][2*WGT_W-1:0] w_lane;

  assign w_word = bank_bus.rd_wgt;

  always_comb begin
    for (int l = 0; l < NLAYER; l++) begin
      w_lane[l%STEP_LAYERS][l/STEP_LAYERS] = w_word[l];
    end
  end

  // Multiply and accumulate each layer of a step in a lane of its own
  // Lane l serves layer l in the first step and layer l + STEP_LAYERS in the second.
  eq_tag_t acc_tag;
  logic acc_valid;
  logic signed [STEP_LAYERS-1:0][STEPS-1:0][ACC_W-1:0] mac_re;
  logic signed [STEP_LAYERS-1:0][STEPS-1:0][ACC_W-1:0] mac_im;

  assign acc_tag   = pipe_tag_q[ACC_STAGE];
  assign acc_valid = pipe_valid_q[ACC_STAGE];

  for (genvar l = 0; l < STEP_LAYERS; l++) begin : g_mac
    dn_eq_mac #(
        .TERMS (E),
        .LEVELS(TREE_LEVELS),
        .STEPS (STEPS),
        .STEP_W(STEP_W),
        .PROD_W(PROD_W),
        .ACC_W (ACC_W)
    ) u_mac (
        .clk(clk),
        .weight(w_lane[l]),
        .mul_step(pipe_tag_q[MUL_STAGE].step),
        .smp_re(smp_re_q),
        .smp_re_plus_im(smp_re_plus_im_q),
        .smp_im_minus_re(smp_im_minus_re_q),
        .acc_valid(acc_valid),
        .acc_first(acc_tag.first),
        .acc_step(acc_tag.step),
        .acc_re(mac_re[l]),
        .acc_im(mac_im[l])
    );
  end

  // Keep the RE fields beside the accumulators
  logic signed [NLAYER-1:0][ACC_W-1:0] acc_re;
  logic signed [NLAYER-1:0][ACC_W-1:0] acc_im;
  // Group framing bits are spent at the accumulator
  /* verilator lint_off UNUSEDSIGNAL */
  eq_tag_t acc_tag_q;
  /* verilator lint_on UNUSEDSIGNAL */
  eq_gran_t acc_gran_q;
  logic acc_done_q;

  always_comb begin
    for (int l = 0; l < NLAYER; l++) begin
      acc_re[l] = mac_re[l%STEP_LAYERS][l/STEP_LAYERS];
      acc_im[l] = mac_im[l%STEP_LAYERS][l/STEP_LAYERS];
    end
  end

  always_ff @(posedge clk) begin
    if (acc_valid) begin
      acc_tag_q  <= acc_tag;
      acc_gran_q <= gran_q[ACC_STAGE];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc_done_q <= 1'b0;
    end else begin
      acc_done_q <= acc_valid && acc_tag.last;
    end
  end

  // Round the parts of an RE in passes through shared rounders, real parts first
  // The accumulator is overwritten by the next RE in the cycle after it finishes, so the
  // parts of later passes wait in a register. REs finish at least NANT / EQ_ANT_PER_CYCLE
  // cycles apart, and no build takes more passes than that.
  logic signed [NLAYER-1:0][SHIFT_W-1:0] layer_shift;
  logic signed [2*NLAYER-1:0][ACC_W-1:0] part_acc;
  logic signed [2*NLAYER-1:0][SHIFT_W-1:0] part_shift;
  logic signed [ROUND_LANES-1:0][ACC_W-1:0] lane_acc;
  logic signed [ROUND_LANES-1:0][SHIFT_W-1:0] lane_shift;
  logic [ROUND_LANES-1:0][OUT_W-1:0] lane_result;
  logic [2*NLAYER-1:0][OUT_W-1:0] part_result;
  logic [NLAYER-1:0][OUT_W-1:0] round_re;
  logic [NLAYER-1:0][OUT_W-1:0] round_im;

  always_comb begin
    for (int l = 0; l < NLAYER; l++) begin
      layer_shift[l] = -(SHIFT_W'($signed(acc_gran_q.wexp[l])) + SHIFT_W'(acc_tag_q.out_shift));
    end
  end

  assign part_acc = {acc_im, acc_re};
  assign part_shift = {layer_shift, layer_shift};
  assign {round_im, round_re} = part_result;

  if (ROUND_PASSES > 1) begin : g_passes
    localparam int HOLD = 2 * NLAYER - ROUND_LANES;

    logic signed [HOLD-1:0][ACC_W-1:0] acc_hold_q;
    logic signed [HOLD-1:0][SHIFT_W-1:0] shift_hold_q;
    logic [HOLD-1:0][OUT_W-1:0] result_hold_q;

    // Keep the later passes, moving one pass down each cycle
    always_ff @(posedge clk) begin
      if (acc_done_q) begin
        acc_hold_q   <= part_acc[2*NLAYER-1:ROUND_LANES];
        shift_hold_q <= part_shift[2*NLAYER-1:ROUND_LANES];
      end else begin
        for (int i = 0; i < HOLD - ROUND_LANES; i++) begin
          acc_hold_q[i]   <= acc_hold_q[i+ROUND_LANES];
          shift_hold_q[i] <= shift_hold_q[i+ROUND_LANES];
        end
      end
    end

    assign lane_acc   = acc_done_q ? part_acc[ROUND_LANES-1:0] : acc_hold_q[ROUND_LANES-1:0];
    assign lane_shift = acc_done_q ? part_shift[ROUND_LANES-1:0] : shift_hold_q[ROUND_LANES-1:0];

    // Gather the results of the earlier passes until the last is out
    always_ff @(posedge clk) begin
      for (int i = 0; i < HOLD - ROUND_LANES; i++) begin
        result_hold_q[i] <= result_hold_q[i+ROUND_LANES];
      end
      result_hold_q[HOLD-1-:ROUND_LANES] <= lane_result;
    end

    assign part_result = {lane_result, result_hold_q};
  end else begin : g_one_pass
    logic [ROUND_LANES-1:0][OUT_W-1:0] result_q;

    always_ff @(posedge clk) begin
      result_q <= lane_result;
    end

    assign lane_acc = part_acc;
    assign lane_shift = part_shift;
    assign part_result = result_q;
  end

  for (genvar r = 0; r < ROUND_LANES; r++) begin : g_round
    dn_eq_round #(
        .ACC_W  (ACC_W),
        .SHIFT_W(SHIFT_W)
    ) u_round (
        .clk(clk),
        .acc(lane_acc[r]),
        .shift(lane_shift[r]),
        .result(lane_result[r])
    );
  end

  // Decide zeroing and build TUSER beside the rounding stages
  logic [FLAG_W-1:0] out_flags;
  logic out_zero;
  dn_out_user_t out_user;

  always_comb begin
    out_flags = acc_tag_q.flags;
    if (acc_tag_q.weighted) begin
      if (!acc_gran_q.present) begin
        out_flags[FLAG_EST_MISSING] = 1'b1;
      end else begin
        out_flags = out_flags | acc_gran_q.flags;
      end
    end
    out_zero = !acc_tag_q.weighted || |(out_flags & ZERO_FLAGS);

    out_user = '0;
    out_user.layers = acc_tag_q.layers;
    out_user.slot = acc_tag_q.slot;
    out_user.sym = acc_tag_q.sym;
    out_user.alloc = acc_tag_q.alloc;
    out_user.flags = out_flags;
    out_user.epoch = acc_tag_q.epoch;
    for (int l = 0; l < NLAYER; l++) begin
      if (!out_zero && (LAYER_W'(l) < acc_tag_q.layers)) begin
        out_user.sinr[l] = acc_gran_q.sinr[l];
      end
    end
  end

  typedef struct packed {
    logic zero;
    logic [LAYER_W-1:0] layers;
    logic last;
    dn_out_user_t user;
  } eq_side_t;

  logic [ROUND_LAT:1] round_valid_q;
  eq_side_t side_in;
  eq_side_t side_out;

  assign side_in.zero   = out_zero;
  assign side_in.layers = acc_tag_q.layers;
  assign side_in.last   = acc_tag_q.alloc_last;
  assign side_in.user   = out_user;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      round_valid_q <= '0;
    end else begin
      round_valid_q <= {round_valid_q[ROUND_LAT-1:1], acc_done_q};
    end
  end

  // Carry the side band beside the rounders. With more than two passes the next RE can
  // finish before this one is out, so a second register takes over from the first.
  if (ROUND_PASSES > 2) begin : g_side_hold
    eq_side_t side_first_q;
    eq_side_t side_second_q;

    always_ff @(posedge clk) begin
      if (acc_done_q) begin
        side_first_q <= side_in;
      end
      if (round_valid_q[2]) begin
        side_second_q <= side_first_q;
      end
    end

    assign side_out = side_second_q;
  end else begin : g_side_pipe
    eq_side_t side_q[ROUND_LAT:1];

    always_ff @(posedge clk) begin
      side_q[1] <= side_in;
      for (int s = 2; s <= ROUND_LAT; s++) begin
        side_q[s] <= side_q[s-1];
      end
    end

    assign side_out = side_q[ROUND_LAT];
  end

  logic [FIFO_DATA_W-1:0] out_data;

  always_comb begin
    out_data = '0;
    for (int l = 0; l < NLAYER; l++) begin
      if (!side_out.zero && (LAYER_W'(l) < side_out.layers)) begin
        out_data[l*CPLX_W+:CPLX_W] = {round_im[l], round_re[l]};
      end
    end
  end

  // Queue finished REs for the output
  logic fifo_wr;
  logic fifo_rd;
  logic fifo_pop;
  logic [FIFO_PTR_W-1:0] fifo_wptr_q;
  logic [FIFO_PTR_W-1:0] fifo_rptr_q;
  logic [FIFO_CNT_W-1:0] fifo_ram_count_q;
  logic fifo_out_valid_q;
  logic [FIFO_W-1:0] fifo_wdata;
  logic [FIFO_W-1:0] fifo_rdata;

  assign fifo_wr = round_valid_q[ROUND_LAT];

  // Store only the data and SINR of the build's layers
  assign fifo_wdata = {
    side_out.last,
    side_out.user[OUT_TUSER_W-1-:USER_HIGH_W],
    side_out.user[NLAYER*SINR_W-1:0],
    out_data
  };
  assign fifo_pop = eqo_bus.valid && eqo_bus.ready;
  assign fifo_rd = (fifo_ram_count_q != '0) && (!fifo_out_valid_q || fifo_pop);

  dn_ram_1r1w #(
      .WIDTH(FIFO_W),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk(clk),
      .wr_en(fifo_wr),
      .wr_addr(fifo_wptr_q),
      .wr_data(fifo_wdata),
      .rd_en(fifo_rd),
      .rd_addr(fifo_rptr_q),
      .rd_data(fifo_rdata)
  );

  // Zero the REs that were in the equalizer when an abort started, as they leave
  localparam int HELD_W = abort_bus.HELD_W;

  logic [HELD_W-1:0] mark_q;
  logic mark_on;
  logic [AXIS_OUT_W-1:0] head_data;
  dn_out_user_t head_user;
  logic head_last;
  logic head_abort;

  logic [USER_HIGH_W-1:0] head_user_high;
  logic [NLAYER*SINR_W-1:0] head_sinr;
  logic [FIFO_DATA_W-1:0] head_layers;

  assign {head_last, head_user_high, head_sinr, head_layers} = fifo_rdata;
  assign head_user = dn_out_user_t'({head_user_high, (OUT_TUSER_W - USER_HIGH_W)'(head_sinr)});
  assign head_data = AXIS_OUT_W'(head_layers);
  assign mark_on = abort_bus.start || (mark_q != '0);
  assign head_abort = mark_on && !head_user.flags[FLAG_UNKNOWN_SLOT];

  always_comb begin
    eqo_bus.valid = fifo_out_valid_q;
    eqo_bus.last  = head_last;
    eqo_bus.user  = head_user;
    eqo_bus.data  = head_data;
    if (head_abort) begin
      eqo_bus.data = '0;
      eqo_bus.user.sinr = '0;
      eqo_bus.user.flags = '0;
      eqo_bus.user.flags[FLAG_EPOCH_MISMATCH] = head_user.flags[FLAG_EPOCH_MISMATCH];
      eqo_bus.user.flags[FLAG_ABORTED] = 1'b1;
    end
  end

  assign abort_bus.eq_held = HELD_W'(inflight_q) + HELD_W'(fifo_count_q) + HELD_W'(slice_res_q);

  // Count REs from issue to output so that the FIFO never overflows
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fifo_wptr_q <= '0;
      fifo_rptr_q <= '0;
      fifo_ram_count_q <= '0;
      fifo_out_valid_q <= 1'b0;
      fifo_count_q <= '0;
      inflight_q <= '0;
      mark_q <= '0;
      slice_res_q <= '0;
      slice_abort_q <= '0;
    end else begin
      slice_res_q <= slice_res_q + 2'(slice_first_in) - 2'(start_re);
      if (abort_bus.start) begin
        slice_abort_q <= slice_res_q - 2'(start_re);
      end else if (start_re && (slice_abort_q != '0)) begin
        slice_abort_q <= slice_abort_q - 1'b1;
      end
      if (abort_bus.start) begin
        mark_q <= HELD_W'(inflight_q) + HELD_W'(fifo_count_q) - HELD_W'(fifo_pop);
      end else if (fifo_pop && (mark_q != '0)) begin
        mark_q <= mark_q - 1'b1;
      end
      if (fifo_wr) begin
        fifo_wptr_q <= fifo_wptr_q + 1'b1;
      end
      if (fifo_rd) begin
        fifo_rptr_q <= fifo_rptr_q + 1'b1;
      end
      fifo_ram_count_q <= fifo_ram_count_q + FIFO_CNT_W'(fifo_wr) - FIFO_CNT_W'(fifo_rd);
      if (fifo_rd) begin
        fifo_out_valid_q <= 1'b1;
      end else if (fifo_pop) begin
        fifo_out_valid_q <= 1'b0;
      end
      fifo_count_q <= fifo_count_q + FIFO_CNT_W'(fifo_wr) - FIFO_CNT_W'(fifo_pop);
      inflight_q   <= inflight_q + FIFO_CNT_W'(start_re) - FIFO_CNT_W'(fifo_wr);
    end
  end

endmodule
