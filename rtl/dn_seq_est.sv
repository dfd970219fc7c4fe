// Weight-path cycle estimate

module dn_seq_est
  import dn_pkg::*;
#(
    parameter int NANT = 32,
    parameter int NLAYER = 8,
    parameter int EQ_ANT_PER_CYCLE = 16,
    parameter int GRAM_MACS = 32,
    parameter int FILT_MACS = 64,
    parameter int INV_II = 1,
    parameter int WHT_MACS = 256,
    parameter int CINV_MACS = 128,
    // Granules of one covariance group, up to a whole block
    localparam int GROUP_W = $clog2(GRAN_BLOCK + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic                                      start,
    input dn_alloc_drv_t [  NALLOC-1:0]              alloc_drv,
    input logic          [  NALLOC-1:0][LAYER_W-1:0] alloc_layers,
    input logic          [  NALLOC-1:0][GROUP_W-1:0] alloc_group_granules,
    input logic          [  GIDX_W-1:0]              cov_total,
    input logic          [BUDGET_W-1:0]              budget,

    output logic                  busy,
    output logic                  over,
    output logic [   ALLOC_W-1:0] over_index,
    output logic [ESTIMATE_W-1:0] estimate
);

  localparam int TIME_W = ESTIMATE_W;
  // Signed width of a ring release term, which can fall below zero before its clamp
  localparam int WIDE_W = TIME_W + 4;
  localparam logic [TIME_W-1:0] TIME_MAX = '1;
  localparam int COUNT_W = $clog2(GRAN_BLOCK + 1);
  localparam int NLAYER_CODES = 2 ** LAYER_W;
  localparam int NPSIZE = 4;
  localparam int ALPHA = dn_inv_pkg::alpha_of(INV_II);
  localparam int BEATS = est_beats(NANT, NLAYER);
  localparam int CHUNKS = NANT / GRAM_MACS;
  localparam int II_SHIFT = $clog2(INV_II);
  // The inverter input and output rings both hold this many granules
  localparam int RING_DEPTH = dn_inv_pkg::IRING_DEPTH;

  // Covariance inversion and whitening
  localparam int COV_BEATS = cov_beats(NANT);
  localparam int CINV_LATENCY = cinv_latency(NANT, CINV_MACS);
  localparam int CINV_FOLLOW = cinv_follow_latency(NANT, CINV_MACS);
  localparam int CINV_INTERVAL = cinv_interval(NANT, CINV_MACS);
  localparam int CINV_CONTEXTS = cinv_contexts(NANT, CINV_MACS);
  localparam int WHT_LATENCY = wht_latency(NANT, NLAYER, WHT_MACS);
  localparam int WHT_INTERVAL = wht_interval(NANT, NLAYER, WHT_MACS);
  localparam int COV_OPEN_CYCLES = 7;
  localparam int QRING_WAIT_CYCLES = 3;
  localparam int QRING_FREE_CYCLES = 2;
  localparam int QRING_W = $clog2(QRING_DEPTH);

  // A slot has at most NALLOC runs plus one block per further 32 granules
  localparam int MAX_BLOCKS = 32;
  localparam int BLOCK_W = $clog2(MAX_BLOCKS);
  localparam int LIST_W = GIDX_W + 1;

  // Cost tables, built at elaboration
  function automatic int padded(int layers);
    if (layers <= 2) begin
      return 2;
    end else if (layers <= 4) begin
      return 4;
    end
    return 8;
  endfunction

  function automatic int triangle(int size);
    return size * (size + 1) / 2;
  endfunction

  // A granule leaves the filter no faster than the inverter issues it
  function automatic int filter_cycles(int layers);
    int cycles;
    cycles = filt_cycles(NANT, NLAYER, FILT_MACS, EQ_ANT_PER_CYCLE, layers);
    return (INV_II > cycles) ? INV_II : cycles;
  endfunction

  function automatic int front_cycles(int layers);
    int cycles;
    cycles = BEATS;
    if (CHUNKS * triangle(layers) > cycles) begin
      cycles = CHUNKS * triangle(layers);
    end
    if (triangle(padded(layers)) > cycles) begin
      cycles = triangle(padded(layers));
    end
    return cycles;
  endfunction

  function automatic int psize_value(int psize);
    case (psize)
      int'(PSIZE_4): return 4;
      int'(PSIZE_8): return 8;
      default: return 2;
    endcase
  endfunction

  // Count the steps of a program in the inverter step table
  function automatic int program_steps(logic [1:0] psize);
    int step;
    int steps;
    step  = int'(dn_inv_pkg::first_step(psize));
    steps = 1;
    for (int k = 0; k < dn_inv_pkg::NSTEP; k++) begin
      if (!dn_inv_pkg::STEP_LAST[step] && step < dn_inv_pkg::NSTEP - 1) begin
        step++;
        steps++;
      end
    end
    return steps;
  endfunction

  typedef logic [NLAYER_CODES-1:0][15:0] layer_table_t;
  typedef logic [NPSIZE-1:0][15:0] psize_table_t;

  function automatic layer_table_t front_table();
    layer_table_t table_value;
    for (int l = 0; l < NLAYER_CODES; l++) begin
      table_value[l] = 16'(front_cycles(l));
    end
    return table_value;
  endfunction

  function automatic logic [NLAYER_CODES-1:0] ingress_table();
    logic [NLAYER_CODES-1:0] table_value;
    for (int l = 0; l < NLAYER_CODES; l++) begin
      table_value[l] = (front_cycles(l) == BEATS);
    end
    return table_value;
  endfunction

  function automatic layer_table_t filter_table();
    layer_table_t table_value;
    for (int l = 0; l < NLAYER_CODES; l++) begin
      table_value[l] = 16'(filter_cycles(l));
    end
    return table_value;
  endfunction

  function automatic layer_table_t follow_table();
    layer_table_t table_value;
    for (int l = 0; l < NLAYER_CODES; l++) begin
      table_value[l] = 16'(filt_follow_cycles(NANT, NLAYER, FILT_MACS, EQ_ANT_PER_CYCLE, l));
    end
    return table_value;
  endfunction

  function automatic layer_table_t latency_table();
    layer_table_t table_value;
    for (int l = 0; l < NLAYER_CODES; l++) begin
      table_value[l] =
          16'(filt_latency(NANT, NLAYER, FILT_MACS, EQ_ANT_PER_CYCLE, l) + WBANK_READY_CYCLES);
    end
    return table_value;
  endfunction

  // The last Gram read of a granule trails its front cycles by the ingress delay and by its
  // reads or its beats, whichever are fewer
  function automatic int read_offset(int layers);
    int reads;
    reads = CHUNKS * triangle(layers);
    return HIN_OPEN_CYCLES + HIN_READ_DELAY - 2 + ((BEATS < reads) ? BEATS : reads);
  endfunction

  function automatic layer_table_t gram_table();
    layer_table_t table_value;
    for (int l = 0; l < NLAYER_CODES; l++) begin
      table_value[l] = 16'(read_offset(l) + gram_latency(GRAM_MACS, padded(l)) + INV_OPEN_CYCLES);
    end
    return table_value;
  endfunction

  // Granules behind one that waited for an input ring slot follow no faster than the slots
  // are released
  function automatic int refill_step(int layers);
    return (INV_II > front_cycles(layers)) ? INV_II : front_cycles(layers);
  endfunction

  function automatic layer_table_t step_table();
    layer_table_t table_value;
    for (int l = 0; l < NLAYER_CODES; l++) begin
      table_value[l] = 16'(refill_step(l));
    end
    return table_value;
  endfunction

  // A granule that waits for a ring slot commits GRAM_REFILL_CYCLES plus its padded triangle
  // after the release, Y(L) sooner than after its front count. One refill step is taken off
  // here, because the count of waiting granules multiplies it.
  function automatic layer_table_t refill_table();
    layer_table_t table_value;
    for (int l = 0; l < NLAYER_CODES; l++) begin
      table_value[l] = 16'(refill_step(l) + read_offset(l) + gram_latency(GRAM_MACS, padded(l)) -
                           triangle(padded(l)) - GRAM_REFILL_CYCLES);
    end
    return table_value;
  endfunction

  function automatic psize_table_t drain_table();
    psize_table_t table_value;
    for (int p = 0; p < NPSIZE; p++) begin
      table_value[p] = 16'(triangle(psize_value(p)));
    end
    return table_value;
  endfunction

  // The filter releases the output ring slot of a granule after its front end has read it, and
  // a block waiting for that room starts INV_ROOM_CYCLES later. Every layer count of the padded
  // size is covered.
  function automatic psize_table_t room_table();
    psize_table_t table_value;
    for (int p = 0; p < NPSIZE; p++) begin
      table_value[p] = 16'(filt_load_cycles(psize_value(p)) - FILT_FREE_LEAD + INV_ROOM_CYCLES);
    end
    return table_value;
  endfunction

  function automatic psize_table_t repeat_table();
    psize_table_t table_value;
    for (int p = 0; p < NPSIZE; p++) begin
      table_value[p] = 16'(program_steps(2'(p)) - 1);
    end
    return table_value;
  endfunction

  // An IRC granule is whitened no faster than WHT_INTERVAL
  function automatic int irc_front_cycles(int layers);
    return (WHT_INTERVAL > front_cycles(layers)) ? WHT_INTERVAL : front_cycles(layers);
  endfunction

  function automatic layer_table_t irc_front_table();
    layer_table_t table_value;
    for (int l = 0; l < NLAYER_CODES; l++) begin
      table_value[l] = 16'(irc_front_cycles(l));
    end
    return table_value;
  endfunction

  function automatic logic [NLAYER_CODES-1:0] irc_ingress_table();
    logic [NLAYER_CODES-1:0] table_value;
    for (int l = 0; l < NLAYER_CODES; l++) begin
      table_value[l] = (irc_front_cycles(l) == BEATS);
    end
    return table_value;
  endfunction

  // A block that ends in an IRC granule reaches the Gram unit WHT_LATENCY later
  function automatic layer_table_t irc_gram_table();
    layer_table_t table_value;
    for (int l = 0; l < NLAYER_CODES; l++) begin
      table_value[l] =
          16'(read_offset(l) + WHT_LATENCY + gram_latency(GRAM_MACS, padded(l)) + INV_OPEN_CYCLES);
    end
    return table_value;
  endfunction

  function automatic int irc_refill_step(int layers);
    return (INV_II > irc_front_cycles(layers)) ? INV_II : irc_front_cycles(layers);
  endfunction

  function automatic layer_table_t irc_step_table();
    layer_table_t table_value;
    for (int l = 0; l < NLAYER_CODES; l++) begin
      table_value[l] = 16'(irc_refill_step(l));
    end
    return table_value;
  endfunction

  function automatic layer_table_t irc_refill_table();
    layer_table_t table_value;
    for (int l = 0; l < NLAYER_CODES; l++) begin
      table_value[l] = 16'(irc_refill_step(l) + read_offset(l) + WHT_LATENCY + gram_latency(
                           GRAM_MACS, padded(l)) - triangle(padded(l)) - GRAM_REFILL_CYCLES);
    end
    return table_value;
  endfunction

  localparam layer_table_t FRONT = front_table();
  localparam layer_table_t IRC_FRONT = irc_front_table();
  localparam logic [NLAYER_CODES-1:0] IRC_INGRESS_BOUND = irc_ingress_table();
  localparam layer_table_t IRC_GRAM = irc_gram_table();
  localparam layer_table_t IRC_REFILL = irc_refill_table();
  localparam layer_table_t IRC_REFILL_STEP = irc_step_table();
  localparam logic [NLAYER_CODES-1:0] INGRESS_BOUND = ingress_table();
  localparam layer_table_t FILTER = filter_table();
  localparam layer_table_t FOLLOW = follow_table();
  localparam layer_table_t LATENCY = latency_table();
  localparam layer_table_t GRAM = gram_table();
  localparam layer_table_t REFILL = refill_table();
  localparam layer_table_t REFILL_STEP = step_table();
  localparam psize_table_t DRAIN = drain_table();
  localparam psize_table_t REPEAT = repeat_table();
  localparam psize_table_t ROOM = room_table();

  function automatic logic [TIME_W-1:0] sat_add(logic [TIME_W-1:0] a, logic [TIME_W-1:0] b);
    logic [TIME_W:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return sum[TIME_W] ? TIME_MAX : sum[TIME_W-1:0];
  endfunction

  function automatic logic [TIME_W-1:0] max2(logic [TIME_W-1:0] a, logic [TIME_W-1:0] b);
    return (a > b) ? a : b;
  endfunction

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_WALK,
    ST_FRONT,
    ST_SEEK,
    ST_SUM,
    ST_INVERT,
    ST_BEGIN,
    ST_FILTER,
    ST_FINISH
  } state_e;

  state_e state_q;
  logic last_block_q;

  // Allocation walk
  logic [ALLOC_W:0] alloc_q;
  logic fresh_q;
  logic [GIDX_W-1:0] left_q;
  logic walk_end;
  logic [ALLOC_W-1:0] walk_index;
  logic [GIDX_W-1:0] walk_count;
  logic [1:0] walk_psize;
  logic [LAYER_W-1:0] walk_layers;
  logic walk_split;
  logic walk_irc;
  logic [COUNT_W-1:0] walk_group_left;
  logic [COUNT_W-1:0] room;
  logic [COUNT_W-1:0] take_room;
  logic [COUNT_W-1:0] take;
  logic [COUNT_W-1:0] block_count_next;
  logic [LAYER_W-1:0] walk_max_q;
  logic [LAYER_W-1:0] walk_longest;
  logic take_valid_q;
  logic [COUNT_W-1:0] take_q;
  logic [LAYER_W-1:0] take_layers_q;
  logic [15:0] take_filter_q;
  logic take_irc_q;
  logic take_first_q;
  logic take_last_q;
  logic take_after_q;
  logic take_ingress_q;
  logic [QRING_W-1:0] take_ring_q;

  // Covariance groups of the walk
  logic group_fresh_q;
  logic [COUNT_W-1:0] group_left_q;
  logic [GIDX_W-1:0] walk_group_q;
  logic prev_irc_q;

  // Inversion of each group and the front count of its last granule
  logic [GIDX_W-1:0] cov_started_q;
  logic cov_valid_q;
  logic [TIME_W-1:0] cov_end_q;
  logic [TIME_W-1:0] cov_start_q;
  logic [TIME_W-1:0] cov_start_next;
  logic [TIME_W-1:0] cov_wait_q;
  logic [QRING_DEPTH-1:0][TIME_W-1:0] cov_front_q;
  logic [TIME_W-1:0] cov_ring_term;
  logic [TIME_W-1:0] cov_context_term;
  logic cov_alone;
  logic [TIME_W-1:0] cov_latency;
  logic [QRING_DEPTH-1:0][TIME_W-1:0] cov_done_q;

  // Front count, stepped by runs of granules of one allocation and one group
  logic piece_valid_q;
  logic [TIME_W-1:0] piece_cycles_q;
  logic piece_first_q;
  logic piece_last_q;
  logic piece_after_q;
  logic [QRING_W-1:0] piece_ring_q;
  logic [TIME_W-1:0] count_q;
  logic [TIME_W-1:0] count_base;
  logic [TIME_W-1:0] count_held;
  logic [TIME_W-1:0] count_next;

  // Open block
  logic [COUNT_W-1:0] block_count_q;
  logic [1:0] block_psize_q;
  logic [LAYER_W-1:0] block_layers_q;
  logic block_irc_q;
  logic [ALLOC_W-1:0] block_alloc_q;
  logic [TIME_W-1:0] block_filter_q;

  // Earlier blocks, for the output ring limit
  logic [BLOCK_W-1:0] block_q;
  logic [BLOCK_W-1:0] seek_q;
  logic [LIST_W-1:0] list_q;
  logic [MAX_BLOCKS-1:0][LIST_W-1:0] past_start_q;
  logic [MAX_BLOCKS-1:0][LIST_W-1:0] past_end_q;
  logic [MAX_BLOCKS-1:0][LAYER_W-1:0] past_layers_q;
  logic [MAX_BLOCKS-1:0][TIME_W-1:0] past_room_q;
  logic [MAX_BLOCKS-1:0][TIME_W-1:0] past_release_q;
  logic ring_limited_q;
  logic [LIST_W-1:0] ring_reuse;
  logic reuse_valid;
  logic [COUNT_W-1:0] reuse_count;
  logic cand_valid_q;
  logic [COUNT_W-1:0] cand_count_q;
  logic signed [WIDE_W-1:0] cand_release_q;
  logic [LIST_W-1:0] reuse_offset;
  logic signed [WIDE_W-1:0] cand_time;
  logic [LIST_W-1:0] ring_granule_q;
  logic [LIST_W-1:0] ring_offset;
  logic [TIME_W-1:0] ring_wait;

  // Recurrence
  logic [TIME_W-1:0] issue_time;
  logic [TIME_W-1:0] step_time;
  logic [TIME_W-1:0] handoff;
  logic [TIME_W-1:0] occupancy;
  logic [TIME_W-1:0] front_sum_q;
  logic [TIME_W-1:0] front_ring_q;
  logic [TIME_W-1:0] front_next;
  logic [TIME_W-1:0] gram_q;
  logic [TIME_W-1:0] gram_next;
  logic [TIME_W-1:0] chain_q;
  logic [TIME_W-1:0] ring_q;
  logic [TIME_W-1:0] invert_q;
  logic [TIME_W-1:0] invert_free_q;
  logic [TIME_W-1:0] release_offset_q;
  logic [TIME_W-1:0] begin_q;
  logic [TIME_W-1:0] filter_q;
  logic [TIME_W-1:0] filter_ready_q;
  logic [TIME_W-1:0] tail_q;
  logic [LAYER_W-1:0] layers_max_q;
  logic [TIME_W-1:0] running;
  logic [TIME_W-1:0] estimate_q;
  logic over_q;
  logic [ALLOC_W-1:0] over_index_q;

  // Read the allocation under the walk
  assign walk_end = alloc_q[ALLOC_W];
  assign walk_index = alloc_q[ALLOC_W-1:0];
  assign walk_count = fresh_q ? alloc_drv[walk_index].gran_count : left_q;
  assign walk_psize = alloc_drv[walk_index].psize;
  assign walk_layers = alloc_layers[walk_index];
  assign walk_split = (block_count_q != '0) && (walk_psize != block_psize_q);
  assign walk_irc = (alloc_drv[walk_index].cov_count != '0);
  assign walk_group_left = group_fresh_q ? COUNT_W'(alloc_group_granules[walk_index]) :
      group_left_q;
  assign room = COUNT_W'(GRAN_BLOCK) - block_count_q;
  assign take_room = ({{(GIDX_W - COUNT_W) {1'b0}}, room} < walk_count) ? room :
      COUNT_W'(walk_count);
  // An IRC allocation is taken one covariance group at a time
  assign take = (walk_irc && (walk_group_left < take_room)) ? walk_group_left : take_room;
  assign block_count_next = block_count_q + take;
  assign walk_longest = (walk_layers > walk_max_q) ? walk_layers : walk_max_q;

  // Block terms
  assign issue_time = TIME_W'(block_count_q) << II_SHIFT;
  assign step_time = issue_time + TIME_W'(ALPHA);
  assign handoff = TIME_W'(REPEAT[block_psize_q]) * step_time + TIME_W'(ALPHA);
  assign occupancy = handoff - TIME_W'(ALPHA) + issue_time + 1'b1;
  assign front_next = max2(front_sum_q, front_ring_q);
  assign gram_next = max2(
      sat_add(
          front_next, TIME_W'(block_irc_q ? IRC_GRAM[block_layers_q] : GRAM[block_layers_q])
      ),
      chain_q
  );
  assign running = sat_add(filter_q, tail_q);

  // Granules of this block that reuse input ring slots of the block under the seek
  assign ring_reuse = past_start_q[seek_q] + LIST_W'(RING_DEPTH);
  assign reuse_valid = ring_limited_q && ((past_end_q[seek_q] + LIST_W'(RING_DEPTH)) > list_q);
  assign reuse_count = COUNT_W'(list_q + LIST_W'(block_count_q) - ((ring_reuse > list_q) ?
      ring_reuse : list_q));

  // Position in that block of the first slot this block reuses, whose release comes first
  assign reuse_offset = (ring_reuse > list_q) ? '0 : list_q - ring_reuse;
  assign cand_time = cand_release_q + signed'(WIDE_W'(TIME_W'(cand_count_q) * TIME_W'(block_irc_q ?
      IRC_REFILL_STEP[block_layers_q] : REFILL_STEP[block_layers_q])));

  // Block start that the output ring allows, after the release of granule j
  assign ring_offset = ring_granule_q - past_start_q[seek_q];
  assign ring_wait = TIME_W'(ring_offset) * TIME_W'(FILTER[past_layers_q[seek_q]]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      last_block_q <= 1'b0;
      alloc_q <= '0;
      fresh_q <= 1'b1;
      left_q <= '0;
      block_count_q <= '0;
      block_psize_q <= PSIZE_NONE;
      block_layers_q <= '0;
      block_irc_q <= 1'b0;
      group_fresh_q <= 1'b1;
      group_left_q <= '0;
      walk_group_q <= '0;
      prev_irc_q <= 1'b0;
      block_alloc_q <= '0;
      block_q <= '0;
      seek_q <= '0;
      list_q <= '0;
      ring_limited_q <= 1'b0;
      ring_granule_q <= '0;
      gram_q <= '0;
      chain_q <= '0;
      front_sum_q <= '0;
      front_ring_q <= '0;
      ring_q <= '0;
      invert_q <= '0;
      invert_free_q <= '0;
      release_offset_q <= '0;
      begin_q <= '0;
      filter_q <= '0;
      filter_ready_q <= '0;
      tail_q <= '0;
      estimate_q <= '0;
      over_q <= 1'b0;
      over_index_q <= '0;
    end else begin
      // The front waits for the latest release among the reused blocks
      if (cand_valid_q && (cand_time > signed'(WIDE_W'(front_ring_q)))) begin
        front_ring_q <= (cand_time > signed'(WIDE_W'(TIME_MAX))) ? TIME_MAX : TIME_W'(cand_time);
      end

      unique case (state_q)
        ST_IDLE: begin
          if (start) begin
            state_q <= ST_WALK;
            last_block_q <= 1'b0;
            alloc_q <= '0;
            fresh_q <= 1'b1;
            group_fresh_q <= 1'b1;
            walk_group_q <= '0;
            prev_irc_q <= 1'b0;
            block_count_q <= '0;
            block_q <= '0;
            seek_q <= '0;
            list_q <= '0;
            gram_q <= '0;
            invert_free_q <= '0;
            filter_q <= '0;
            estimate_q <= '0;
            over_q <= 1'b0;
            over_index_q <= '0;
          end
        end

        // Add granules of one allocation to the open block
        ST_WALK: begin
          if (walk_end) begin
            last_block_q <= 1'b1;
            state_q <= (block_count_q != '0) ? ST_FRONT : ST_IDLE;
          end else if (walk_count == '0) begin
            alloc_q <= alloc_q + 1'b1;
            fresh_q <= 1'b1;
            group_fresh_q <= 1'b1;
          end else if (walk_split) begin
            state_q <= ST_FRONT;
          end else begin
            block_count_q <= block_count_next;
            block_psize_q <= walk_psize;
            block_layers_q <= walk_layers;
            block_irc_q <= walk_irc;
            block_alloc_q <= walk_index;
            left_q <= walk_count - GIDX_W'(take);
            fresh_q <= (walk_count == GIDX_W'(take));
            group_fresh_q <= (walk_count == GIDX_W'(take)) || (take == walk_group_left);
            group_left_q <= walk_group_left - take;
            prev_irc_q <= walk_irc;
            if (walk_irc && ((walk_count == GIDX_W'(take)) || (take == walk_group_left))) begin
              walk_group_q <= walk_group_q + 1'b1;
            end
            if (walk_count == GIDX_W'(take)) begin
              alloc_q <= alloc_q + 1'b1;
            end
            if (block_count_next == COUNT_W'(GRAN_BLOCK)) begin
              state_q <= ST_FRONT;
            end
          end
        end

        // Close the block through the four stages
        ST_FRONT: begin
          filter_ready_q <= handoff + TIME_W'(INV_II - 1 + IRING_HANDOFF);
          release_offset_q <= handoff + TIME_W'(INV_II - 1 + INV_FREE_CYCLES);
          // The Gram unit drains this block only after the block before it
          chain_q <= sat_add(gram_q, TIME_W'(block_count_q) * TIME_W'(DRAIN[block_psize_q]));
          ring_limited_q <= (list_q + LIST_W'(block_count_q)) > LIST_W'(RING_DEPTH);
          ring_granule_q <= list_q + LIST_W'(block_count_q) - LIST_W'(RING_DEPTH + 1);
          front_ring_q <= '0;
          state_q <= ST_SEEK;
        end
        // Visit every earlier block whose input ring slots this block reuses, up to the one
        // that holds the slot of its last granule
        ST_SEEK: begin
          if (ring_limited_q && (past_end_q[seek_q] <= ring_granule_q)) begin
            seek_q <= seek_q + 1'b1;
          end else begin
            state_q <= ST_SUM;
          end
        end
        ST_SUM: begin
          front_sum_q <= count_q;
          ring_q <= ring_limited_q ? sat_add(past_room_q[seek_q], ring_wait) : '0;
          state_q <= ST_INVERT;
        end
        ST_INVERT: begin
          gram_q   <= gram_next;
          invert_q <= max2(max2(invert_free_q, ring_q), gram_next);
          state_q  <= ST_BEGIN;
        end
        ST_BEGIN: begin
          begin_q <= max2(filter_q, sat_add(invert_q, filter_ready_q));
          invert_free_q <= sat_add(invert_q, occupancy);
          state_q <= ST_FILTER;
        end
        // A granule behind one with a longer filter front end keeps that granule's
        // latency, so the tail takes the largest layer count of the slot so far
        ST_FILTER: begin
          filter_q <= sat_add(begin_q, block_filter_q);
          tail_q <= TIME_W'(LATENCY[layers_max_q]) - max2(
              TIME_W'(FILTER[block_layers_q]), TIME_W'(FOLLOW[layers_max_q])
          );
          state_q <= ST_FINISH;
        end
        ST_FINISH: begin
          estimate_q <= running;
          if (!over_q && (running > TIME_W'(budget))) begin
            over_q <= 1'b1;
            over_index_q <= block_alloc_q;
          end
          block_q <= block_q + 1'b1;
          list_q <= list_q + LIST_W'(block_count_q);
          block_count_q <= '0;
          state_q <= last_block_q ? ST_IDLE : ST_WALK;
        end
        default: state_q <= ST_IDLE;
      endcase
    end
  end

  // Hold each reused block's release and granule count for a cycle, to keep the multiply off
  // the block select
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cand_valid_q   <= 1'b0;
      cand_count_q   <= '0;
      cand_release_q <= '0;
    end else begin
      cand_valid_q <= (state_q == ST_SEEK) && reuse_valid;
      cand_count_q <= reuse_count;
      cand_release_q <= signed'(WIDE_W'(past_release_q[seek_q])) +
          signed'(WIDE_W'(reuse_offset) << II_SHIFT) - signed'(WIDE_W'(block_irc_q ?
          IRC_REFILL[block_layers_q] : REFILL[block_layers_q]));
    end
  end

  // Record each block for the ring limit of later ones
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      past_start_q  <= '0;
      past_end_q    <= '0;
      past_layers_q <= '0;
      past_room_q  <= '0;
      past_release_q <= '0;
    end else if (state_q == ST_FINISH) begin
      past_start_q[block_q]  <= list_q;
      past_end_q[block_q]    <= list_q + LIST_W'(block_count_q);
      past_layers_q[block_q] <= block_layers_q;
      past_room_q[block_q]  <= sat_add(begin_q, TIME_W'(ROOM[block_psize_q]));
      past_release_q[block_q] <= sat_add(invert_q, release_offset_q);
    end
  end

  // Accumulate the block sums one cycle behind the walk, to keep the multiply off the
  // allocation select path
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      take_valid_q <= 1'b0;
      take_q <= '0;
      take_layers_q <= '0;
      take_filter_q <= '0;
      take_irc_q <= 1'b0;
      take_first_q <= 1'b0;
      take_last_q <= 1'b0;
      take_after_q <= 1'b0;
      take_ingress_q <= 1'b0;
      take_ring_q <= '0;
      walk_max_q <= '0;
      block_filter_q <= '0;
      layers_max_q <= '0;
    end else begin
      take_valid_q <= (state_q == ST_WALK) && !walk_end && (walk_count != '0) && !walk_split;
      take_q <= take;
      take_layers_q <= walk_layers;
      take_irc_q <= walk_irc;
      take_first_q <= walk_irc && group_fresh_q;
      take_last_q <= walk_irc && ((walk_count == GIDX_W'(take)) || (take == walk_group_left));
      take_after_q <= !walk_irc && prev_irc_q;
      take_ingress_q <= fresh_q || (block_count_q == '0);
      take_ring_q <= QRING_W'(walk_group_q);
      // A granule behind a longer one in the slot waits for the longer latency to free an entry
      take_filter_q <= (FILTER[walk_layers] > FOLLOW[walk_longest]) ? FILTER[walk_layers] :
          FOLLOW[walk_longest];
      if (state_q == ST_IDLE) begin
        walk_max_q <= '0;
      end else if ((state_q == ST_WALK) && !walk_end && (walk_count != '0) && !walk_split) begin
        walk_max_q <= walk_longest;
      end
      if ((state_q == ST_IDLE) || (state_q == ST_FINISH)) begin
        block_filter_q <= '0;
      end else if (take_valid_q) begin
        block_filter_q <= block_filter_q + TIME_W'(take_q) * TIME_W'(take_filter_q);
      end

      // Largest layer count of the slot so far
      if (state_q == ST_IDLE) begin
        layers_max_q <= '0;
      end else if (take_valid_q && (take_layers_q > layers_max_q)) begin
        layers_max_q <= take_layers_q;
      end
    end
  end

  // Start each covariance group no sooner than its entry, the group before it, a free core
  // context and the release of the inverse ring entry it reuses
  assign cov_ring_term = (cov_started_q >= GIDX_W'(QRING_DEPTH)) ? sat_add(
      cov_front_q[take_ring_q], TIME_W'(WHT_LATENCY + QRING_FREE_CYCLES)
  ) : '0;
  assign cov_context_term = (cov_started_q >= GIDX_W'(CINV_CONTEXTS)) ?
      cov_done_q[take_ring_q-QRING_W'(CINV_CONTEXTS)] : '0;
  assign cov_start_next = max2(
      max2(
          cov_end_q, cov_valid_q ? sat_add(cov_start_q, TIME_W'(CINV_INTERVAL)) : '0
      ),
      max2(
          cov_context_term, cov_ring_term)
  );

  // A last group that finds the core empty takes the idle latency
  assign cov_alone = ((cov_started_q + 1'b1) == cov_total) &&
      (!cov_valid_q || (cov_start_next >= cov_done_q[take_ring_q-1'b1]));
  assign cov_latency = cov_alone ? TIME_W'(CINV_LATENCY) : TIME_W'(CINV_FOLLOW);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cov_started_q <= '0;
      cov_valid_q <= 1'b0;
      cov_end_q <= '0;
      cov_start_q <= '0;
      cov_wait_q <= '0;
      cov_done_q <= '0;
    end else if (state_q == ST_IDLE) begin
      cov_started_q <= '0;
      cov_valid_q <= 1'b0;
      cov_end_q <= TIME_W'(HIN_OPEN_CYCLES + COV_BEATS - 1 + COV_OPEN_CYCLES);
    end else if (take_valid_q && take_first_q) begin
      cov_started_q <= cov_started_q + 1'b1;
      cov_valid_q <= 1'b1;
      cov_end_q <= sat_add(cov_end_q, TIME_W'(COV_BEATS));
      cov_start_q <= cov_start_next;
      cov_done_q[take_ring_q] <= sat_add(cov_start_next, cov_latency);
      cov_wait_q <= sat_add(sat_add(cov_start_next, cov_latency), TIME_W'(QRING_WAIT_CYCLES));
    end
  end

  // Front cycles of a run of granules, with a cycle that the ingress can lose at the first
  // granule of an allocation that streams no faster than the Gram unit reads
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      piece_valid_q  <= 1'b0;
      piece_cycles_q <= '0;
      piece_first_q  <= 1'b0;
      piece_last_q   <= 1'b0;
      piece_after_q  <= 1'b0;
      piece_ring_q   <= '0;
    end else begin
      piece_valid_q <= take_valid_q;
      piece_first_q <= take_first_q;
      piece_last_q  <= take_last_q;
      piece_after_q <= take_after_q;
      piece_ring_q  <= take_ring_q;
      if (take_irc_q) begin
        piece_cycles_q <= TIME_W'(take_q) * TIME_W'(IRC_FRONT[take_layers_q]) +
            TIME_W'(take_ingress_q && IRC_INGRESS_BOUND[take_layers_q]);
      end else begin
        piece_cycles_q <= TIME_W'(take_q) * TIME_W'(FRONT[take_layers_q]) +
            TIME_W'(take_ingress_q && INGRESS_BOUND[take_layers_q]);
      end
    end
  end

  // An MMSE granule behind an IRC one waits out the whitening, and the first granule of a group
  // waits for its inverse
  assign count_base = piece_after_q ? sat_add(count_q, TIME_W'(WHT_LATENCY)) : count_q;
  assign count_held = (piece_first_q && (cov_wait_q > count_base)) ? cov_wait_q : count_base;
  assign count_next = sat_add(count_held, piece_cycles_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
      cov_front_q <= '0;
    end else if ((state_q == ST_IDLE) && start) begin
      count_q <= TIME_W'(cov_total) * TIME_W'(COV_BEATS);
    end else if (state_q == ST_INVERT) begin
      count_q <= front_next;
    end else if (piece_valid_q) begin
      count_q <= count_next;
      if (piece_last_q) begin
        cov_front_q[piece_ring_q] <= count_next;
      end
    end
  end

  assign busy = (state_q != ST_IDLE);
  assign over = over_q;
  assign over_index = over_index_q;
  assign estimate = estimate_q;

endmodule
