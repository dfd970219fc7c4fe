// Commit validation and derived slot values

module dn_seq
  import dn_pkg::*;
#(
    parameter int NANT = 32,
    parameter int NLAYER = 8,
    parameter int NRB_MAX = 273,
    parameter int EQ_ANT_PER_CYCLE = 16,
    parameter int GRAM_MACS = 32,
    parameter int FILT_MACS = 64,
    parameter int INV_II = 1,
    parameter int WHT_MACS = 256,
    parameter int CINV_MACS = 128,

    // Validation length. Only the cover search of the commit proof shortens it.
    parameter int VAL_LENGTH = VAL_CYCLES
) (
    input logic clk,
    input logic rst_n,

    dn_commit_if.seq commit_bus
);

  localparam int STEP_W = $clog2(VAL_LENGTH);
  localparam int POP_W = $clog2(NANT + 1);
  localparam int RUN_W = $clog2(GRAN_BLOCK);
  localparam int GROUP_W = $clog2(GRAN_BLOCK + 1);
  localparam int LIST_W = GIDX_W + 1;
  localparam logic [STEP_W-1:0] STEP_LAST = STEP_W'(VAL_LENGTH - 1);
  localparam logic [STEP_W-1:0] STEP_CLOSE = STEP_W'(NALLOC + 2);
  localparam logic [STEP_W-1:0] STEP_BUDGET = STEP_W'(VAL_LENGTH - 2);

  // Fit the two-stage walk of every allocation and the list close
  if (VAL_LENGTH < NALLOC + 4) begin : g_val_cycles_check
    $error("VAL_CYCLES too small for the allocation walk");
  end

  logic busy_q;
  logic [STEP_W-1:0] step_q;

  // Select stage
  logic select_valid;
  logic [ALLOC_W-1:0] select_index;
  logic select_enable;
  logic [LAYER_W-1:0] select_layers;
  logic [1:0] select_gran;
  logic [PRB_W-1:0] select_start;
  logic [PRB_W-1:0] select_count;
  logic [MASK_W-1:0] select_mask;
  logic [POP_W-1:0] select_popcount;
  logic [GIDX_W-1:0] select_gran_count;
  logic select_irc;
  logic [COVG_W-1:0] select_cov_group;
  logic [GIDX_W-1:0] select_cov_count;

  logic check_valid_q;
  logic [ALLOC_W-1:0] check_index_q;
  logic check_enable_q;
  logic check_illegal_q;
  logic [PRB_W-1:0] check_start_q;
  logic [PRB_W:0] check_end_q;
  logic [LAYER_W-1:0] check_layers_q;
  logic [POP_W-1:0] check_popcount_q;
  logic [GIDX_W-1:0] check_gran_count_q;
  logic [1:0] check_psize_q;
  logic [GIDX_W-1:0] check_cov_count_q;

  // Check stage
  logic [NALLOC-1:0] seen_q;
  logic [NALLOC-1:0][PRB_W:0] end_q;
  logic [NALLOC-1:0] overlap_hit;
  logic check_overlap;
  logic check_range;
  logic check_layers_ant;
  dn_val_code_e check_code;
  logic global_illegal;

  logic fault_q;
  dn_val_code_e code_q;
  logic [ALLOC_W-1:0] fault_index_q;

  // Cycle estimate
  logic estimate_start;
  logic estimate_busy;
  logic estimate_over;
  logic [ALLOC_W-1:0] estimate_index;
  logic [ESTIMATE_W-1:0] estimate_value;
  logic [NALLOC-1:0][LAYER_W-1:0] alloc_layers;
  logic [NALLOC-1:0][GROUP_W-1:0] alloc_group_granules;

  // Granule list
  logic [LIST_W-1:0] base_q;
  logic [LIST_W-1:0] base_end;
  logic [RUN_W-1:0] run_q;
  logic [RUN_W-1:0] run_start;
  logic [RUN_W-1:0] phase;
  logic [1:0] last_psize_q;
  logic psize_change;
  dn_alloc_drv_t [NALLOC-1:0] alloc_drv_q;
  logic [NRB_LIMIT-1:0] block_last_q;
  logic [NRB_LIMIT-1:0] block_last_next;

  // Covariance list
  logic [GIDX_W-1:0] cov_base_q;

  // The output scale takes no part in validation
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_out_shift;
  assign unused_out_shift = ^commit_bus.shadow.out_shift;
  /* verilator lint_on UNUSEDSIGNAL */

  // Step counter
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      step_q <= '0;
    end else if (commit_bus.start && !busy_q) begin
      busy_q <= 1'b1;
      step_q <= STEP_W'(1);
    end else if (busy_q) begin
      if (step_q == STEP_LAST) begin
        busy_q <= 1'b0;
        step_q <= '0;
      end else begin
        step_q <= step_q + 1'b1;
      end
    end
  end

  // Select the allocation of this step
  assign select_valid  = busy_q && (step_q >= STEP_W'(1)) && (step_q <= STEP_W'(NALLOC));
  assign select_index  = ALLOC_W'(step_q - STEP_W'(1));
  assign select_enable = commit_bus.shadow.alloc[select_index].enable;
  assign select_layers = commit_bus.shadow.alloc[select_index].layers;
  assign select_gran   = commit_bus.shadow.alloc[select_index].gran;
  assign select_start  = commit_bus.shadow.alloc[select_index].prb_start;
  assign select_count  = commit_bus.shadow.alloc[select_index].prb_count;
  assign select_mask   = commit_bus.shadow.alloc[select_index].ant_mask;
  assign select_irc    = commit_bus.shadow.alloc[select_index].irc;
  assign select_cov_group = commit_bus.shadow.alloc[select_index].cov_group;

  // Count enabled antennas
  always_comb begin
    select_popcount = '0;
    for (int k = 0; k < NANT; k++) begin
      select_popcount = select_popcount + POP_W'(select_mask[k]);
    end
  end

  // Round the granule count up
  always_comb begin
    case (select_gran)
      GRAN_2PRB: select_gran_count = GIDX_W'(({1'b0, select_count} + (PRB_W + 1)'(1)) >> 1);
      GRAN_4PRB: select_gran_count = GIDX_W'(({1'b0, select_count} + (PRB_W + 1)'(3)) >> 2);
      default:   select_gran_count = GIDX_W'(select_count);
    endcase
  end

  // Round the covariance group count up, none for an MMSE allocation
  always_comb begin
    case (select_cov_group)
      COV_8PRB:  select_cov_count = GIDX_W'(({1'b0, select_count} + (PRB_W + 1)'(7)) >> 3);
      COV_16PRB: select_cov_count = GIDX_W'(({1'b0, select_count} + (PRB_W + 1)'(15)) >> 4);
      COV_32PRB: select_cov_count = GIDX_W'(({1'b0, select_count} + (PRB_W + 1)'(31)) >> 5);
      default:   select_cov_count = GIDX_W'(({1'b0, select_count} + (PRB_W + 1)'(3)) >> 2);
    endcase
    if (!select_irc) begin
      select_cov_count = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_valid_q <= 1'b0;
      check_index_q <= '0;
      check_enable_q <= 1'b0;
      check_illegal_q <= 1'b0;
      check_start_q <= '0;
      check_end_q <= '0;
      check_layers_q <= '0;
      check_popcount_q <= '0;
      check_gran_count_q <= '0;
      check_psize_q <= PSIZE_NONE;
      check_cov_count_q <= '0;
    end else begin
      check_valid_q <= select_valid;
      check_index_q <= select_index;
      check_enable_q <= select_enable;
      check_illegal_q <= (select_layers == '0) ||
          (select_layers > LAYER_W'(NLAYER)) ||
          (select_gran == GRAN_ILLEGAL) ||
          (select_count == '0);
      check_start_q <= select_start;
      check_end_q <= {1'b0, select_start} + {1'b0, select_count};
      check_layers_q <= select_layers;
      check_popcount_q <= select_popcount;
      check_gran_count_q <= select_gran_count;
      check_psize_q <= psize_of(select_layers);
      check_cov_count_q <= select_cov_count;
    end
  end

  // Compare against every lower-index enabled allocation at once
  always_comb begin
    for (int j = 0; j < NALLOC; j++) begin
      overlap_hit[j] = seen_q[j] &&
          ({1'b0, check_start_q} < end_q[j]) &&
          ({1'b0, commit_bus.shadow.alloc[j].prb_start} < check_end_q);
    end
  end

  assign check_overlap = |overlap_hit;
  assign check_range = check_end_q > {1'b0, commit_bus.shadow.nrb};
  assign check_layers_ant = 32'(check_layers_q) > 32'(check_popcount_q);

  always_comb begin
    if (check_illegal_q) begin
      check_code = VAL_ILLEGAL_FIELD;
    end else if (check_range) begin
      check_code = VAL_PRB_RANGE;
    end else if (check_layers_ant) begin
      check_code = VAL_LAYERS_ANT;
    end else if (check_overlap) begin
      check_code = VAL_OVERLAP;
    end else begin
      check_code = VAL_OK;
    end
  end

  assign global_illegal = (commit_bus.shadow.nrb == '0) ||
      (commit_bus.shadow.nrb > PRB_W'(NRB_MAX)) ||
      (commit_bus.shadow.budget == '0) ||
      (commit_bus.shadow.det_floor == '0) ||
      commit_bus.shadow.det_floor[FLOOR_W-1];

  // Keep the first fault
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fault_q <= 1'b0;
      code_q <= VAL_OK;
      fault_index_q <= '0;
    end else if (commit_bus.start && !busy_q) begin
      fault_q <= 1'b0;
      code_q <= VAL_OK;
      fault_index_q <= '0;
    end else if (busy_q && !fault_q) begin
      if (step_q == STEP_W'(1) && global_illegal) begin
        fault_q <= 1'b1;
        code_q <= VAL_ILLEGAL_FIELD;
        fault_index_q <= '0;
      end else if (check_valid_q && check_enable_q && (check_code != VAL_OK)) begin
        fault_q <= 1'b1;
        code_q <= check_code;
        fault_index_q <= check_index_q;
      end else if ((step_q == STEP_BUDGET) && estimate_over) begin
        fault_q <= 1'b1;
        code_q <= VAL_OVER_BUDGET;
        fault_index_q <= estimate_index;
      end
    end
  end

  // Place the granules that end a block. Inside one allocation these are the list positions
  // congruent to phase modulo 32, where phase follows from the run already open.
  assign psize_change = (base_q != '0) && (check_psize_q != last_psize_q);
  assign run_start = psize_change ? '0 : run_q;
  assign phase = RUN_W'(base_q) - run_start - 1'b1;
  assign base_end = base_q + LIST_W'(check_gran_count_q);

  always_comb begin
    block_last_next = block_last_q;
    for (int p = 0; p < NRB_MAX; p++) begin
      if (check_valid_q && check_enable_q) begin
        if (psize_change && (LIST_W'(p) == base_q - 1'b1)) begin
          block_last_next[p] = 1'b1;
        end
        if ((LIST_W'(p) >= base_q) && (LIST_W'(p) < base_end) && (RUN_W'(p) == phase)) begin
          block_last_next[p] = 1'b1;
        end
      end else if (busy_q && (step_q == STEP_CLOSE) && (LIST_W'(p) == base_q - 1'b1)) begin
        block_last_next[p] = 1'b1;
      end
    end
  end

  // Lay out the granule and covariance lists
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_q <= '0;
      end_q <= '0;
      base_q <= '0;
      run_q <= '0;
      last_psize_q <= PSIZE_NONE;
      alloc_drv_q <= '0;
      block_last_q <= '0;
      cov_base_q <= '0;
    end else if (commit_bus.start && !busy_q) begin
      seen_q <= '0;
      end_q <= '0;
      base_q <= '0;
      run_q <= '0;
      last_psize_q <= PSIZE_NONE;
      alloc_drv_q <= '0;
      block_last_q <= '0;
      cov_base_q <= '0;
    end else if (busy_q) begin
      block_last_q <= block_last_next;
      if (check_valid_q && check_enable_q) begin
        seen_q[check_index_q] <= 1'b1;
        end_q[check_index_q] <= check_end_q;
        alloc_drv_q[check_index_q].gran_count <= check_gran_count_q;
        alloc_drv_q[check_index_q].gran_base <= GIDX_W'(base_q);
        alloc_drv_q[check_index_q].psize <= check_psize_q;
        alloc_drv_q[check_index_q].cov_count <= check_cov_count_q;
        alloc_drv_q[check_index_q].cov_base <= cov_base_q;
        cov_base_q <= cov_base_q + check_cov_count_q;
        base_q <= base_end;
        run_q <= run_start + RUN_W'(check_gran_count_q);
        last_psize_q <= check_psize_q;
      end
    end
  end

  // Estimate the weight path once the granule counts are laid out
  always_comb begin
    for (int a = 0; a < NALLOC; a++) begin
      alloc_layers[a] = commit_bus.shadow.alloc[a].layers;
      alloc_group_granules[a] = GROUP_W'(cov_prbs(commit_bus.shadow.alloc[a].cov_group));
      alloc_group_granules[a] = alloc_group_granules[a] >> commit_bus.shadow.alloc[a].gran;
    end
  end

  assign estimate_start = busy_q && (step_q == STEP_CLOSE);

  dn_seq_est #(
      .NANT(NANT),
      .NLAYER(NLAYER),
      .EQ_ANT_PER_CYCLE(EQ_ANT_PER_CYCLE),
      .GRAM_MACS(GRAM_MACS),
      .FILT_MACS(FILT_MACS),
      .INV_II(INV_II),
      .WHT_MACS(WHT_MACS),
      .CINV_MACS(CINV_MACS)
  ) u_est (
      .clk(clk),
      .rst_n(rst_n),
      .start(estimate_start),
      .alloc_drv(alloc_drv_q),
      .alloc_layers(alloc_layers),
      .alloc_group_granules(alloc_group_granules),
      .cov_total(cov_base_q),
      .budget(commit_bus.shadow.budget),
      .busy(estimate_busy),
      .over(estimate_over),
      .over_index(estimate_index),
      .estimate(estimate_value)
  );

  // Report the result in the last validation cycle
  assign commit_bus.done = busy_q && (step_q == STEP_LAST);
  assign commit_bus.ok = !fault_q;
  assign commit_bus.code = code_q;
  assign commit_bus.alloc_idx = fault_index_q;
  assign commit_bus.derived.gran_total = base_q;
  assign commit_bus.derived.cov_total = cov_base_q;
  assign commit_bus.derived.alloc = alloc_drv_q;
  assign commit_bus.derived.block_last = block_last_q;
  assign commit_bus.estimate = estimate_value;

endmodule
