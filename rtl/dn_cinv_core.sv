// Covariance inverter core

module dn_cinv_core
  import dn_pkg::*;
  import dn_cinv_pkg::*;
#(
    parameter int NANT = 32,
    parameter int CINV_MACS = 128
) (
    input  logic                                                    clk,
    input  logic                                                    rst_n,
    input  logic                                                    start,
    // Only the shift, mask, load and floor of the header are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  dn_cov_hdr_t                                             start_hdr,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                                    start_ready,
    output logic                                                    rd_en,
    output logic        [$clog2(cov_beats(NANT))-1:0]               rd_beat,
    input  logic        [              AXIS_IN_W-1:0]               rd_data,
    output logic                                                    raw_done,
    output logic                                                    q_wr_en,
    output logic        [           $clog2(NANT)-1:0]               q_wr_col,
    output logic        [                   NANT-1:0][2*MANT_W-1:0] q_wr_data,
    output logic                                                    q_done,
    output logic signed [                 QEXP_W-1:0]               q_qexp,
    output logic                                                    q_singular
);

  localparam int COL_W = $clog2(NANT);
  localparam int COUNT_W = COL_W + 1;
  localparam int TERMS = cinv_terms(NANT, CINV_MACS);
  localparam int TERM_SHIFT = $clog2(TERMS);
  localparam int GROUP_W = $clog2(NANT / TERMS);
  localparam int CTX = cinv_contexts(NANT, CINV_MACS);
  localparam int CTX_W = $clog2(CTX);
  localparam int TAG_W = CTX_W + COL_W;

  if (NANT < 8 || NANT > NANT_LIMIT || (NANT % 8) != 0) begin : g_nant_check
    $error("NANT must be 8, 16, 24 or 32");
  end

  if (CINV_MACS < 1 || CINV_MACS > NANT * NANT || ((NANT * NANT) % CINV_MACS) != 0) begin : g_macs_check
    $error("CINV_MACS must divide NANT * NANT");
  end

  // Each context carries one group from its first column to its last Q column
  typedef enum logic [3:0] {
    CS_IDLE      = 4'd0,
    CS_CHOL      = 4'd1,
    CS_CHOL_WAIT = 4'd2,
    CS_TRI       = 4'd3,
    CS_TRI_WAIT  = 4'd4,
    CS_QD        = 4'd5,
    CS_QD_WAIT   = 4'd6,
    CS_QC        = 4'd7,
    CS_QC_DRAIN  = 4'd8
  } dn_cinv_ctx_e;

  dn_cinv_ctx_e [CTX-1:0] state_q;
  logic [CTX-1:0][COL_W-1:0] step_q;
  logic [CTX-1:0][COUNT_W-1:0] x_count;
  logic [CTX_W-1:0] newest_q;
  logic [CTX_W-1:0] oldest_q;
  logic take_start;

  // Group header of each context
  logic signed [CTX-1:0][CSH_W-1:0] csh_q;
  logic [CTX-1:0][NANT-1:0] mask_q;
  logic [CTX-1:0][NOISE_W-1:0] noise_q;
  logic [CTX-1:0][PIVOT_W-1:0] floor_q;

  // Results of the Cholesky columns of each context
  logic [CTX-1:0][NANT-1:0][RSQRT_W-1:0] rsqrt_y_q;
  logic [CTX-1:0][NANT-1:0][RSQRT_EXP_W-1:0] rsqrt_e_q;
  logic [CTX-1:0][RSQRT_W-1:0] row_y_q;
  logic [CTX-1:0][RSQRT_EXP_W-1:0] row_e_q;
  logic signed [CTX-1:0][7:0] vexp_max_q;
  logic [CTX-1:0] floored_q;
  logic [CTX-1:0] clamped_q;
  logic signed [CTX-1:0][7:0] sq_q;
  logic signed [CTX-1:0][VGEXP_W-1:0] gv;

  // Working matrix columns
  logic x_rd_en;
  logic [CTX_W-1:0] x_rd_tag;
  logic [COL_W-1:0] x_rd_col;
  logic [NANT-1:0][CPX_W-1:0] x_rd_data;

  // Sweeps
  logic [CTX-1:0] sweep_req;
  logic [CTX-1:0][COL_W-1:0] sweep_first_k;
  logic [CTX-1:0][COUNT_W-1:0] sweep_count;
  dn_sweep_cfg_t [CTX-1:0] sweep_cfg;
  logic [CTX-1:0] sweep_grant;
  logic issue;
  logic [CTX_W-1:0] issue_tag;
  logic [GROUP_W-1:0] issue_group;
  logic issue_first;
  logic issue_last;
  logic [TERMS-1:0] issue_kill;
  dn_sweep_cfg_t issue_cfg;

  // Working arrays and accumulators, one region and one bank for each context
  logic [TERMS-1:0][NANT-1:0][CPX_W-1:0] l_rd_data;
  logic [TERMS-1:0][NANT-1:0][CPX_W-1:0] v_rd_data;
  logic [TERMS-1:0] l_wr_en;
  logic [TERMS-1:0] v_wr_en;
  logic signed [CTX-1:0][NANT-1:0][ACC_W-1:0] acc_re;
  logic signed [CTX-1:0][NANT-1:0][ACC_W-1:0] acc_im;
  logic [CTX-1:0] acc_final;
  logic [CTX_W-1:0] final_ctx;
  logic chol_final;
  logic tri_final;
  logic qd_final;
  logic qc_final;

  // Pivot and reciprocal square root
  logic signed [ACC_W-1:0] pivot_acc;
  logic pivot_low;
  logic pivot_floored_q;
  logic pivot_valid_q;
  logic [CTX_W-1:0] pivot_ctx_q;
  logic [PIVOT_W-1:0] pivot_q;
  logic [CTX-1:0][CTX_W-1:0] root_ctx_q;
  logic [CTX_W-1:0] root_wr_q;
  logic [CTX_W-1:0] root_rd_q;
  logic [CTX_W-1:0] root_ctx;
  logic rsqrt_valid;
  logic [RSQRT_W-1:0] rsqrt_y;
  logic signed [RSQRT_EXP_W-1:0] rsqrt_e;
  logic [MANT_W-1:0] rsqrt_pm;

  // Shift of Q
  logic [ACC_W-1:0] diag_or_q;
  logic diag_or_valid_q;
  logic [CTX_W-1:0] diag_ctx_q;
  logic [COL_W-1:0] qcol_final_q;

  // Lane scaling
  logic [NANT-1:0] chol_keep;
  logic tri_go;
  dn_post_mode_e tri_mode;
  logic [TAG_W-1:0] tri_tag;
  logic [4:0] tri_pre_shift;
  logic [NANT-1:0] tri_keep;
  logic tri_diag_en;
  logic chol_out_valid;
  logic [TAG_W-1:0] chol_out_tag;
  logic [NANT-1:0][CPX_W-1:0] chol_out_data;
  logic tri_out_valid;
  dn_post_mode_e tri_out_mode;
  logic [TAG_W-1:0] tri_out_tag;
  logic [NANT-1:0][CPX_W-1:0] tri_out_data;
  logic tri_out_clamp;
  logic q_valid;
  // Only the oldest context writes Q, so the context field of the tag is not read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [TAG_W-1:0] q_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NANT-1:0][CPX_W-1:0] q_data;

  assign start_ready = state_q[newest_q] == CS_IDLE;
  assign take_start  = start && start_ready;

  always_comb begin
    for (int c = 0; c < CTX; c++) begin
      gv[c] = VGEXP_W'(int'($signed(vexp_max_q[c])) - 54);
    end
  end

  // Contexts are taken and freed in start order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      newest_q <= '0;
      oldest_q <= '0;
    end else begin
      if (take_start) begin
        newest_q <= newest_q + 1'b1;
      end
      if (q_done) begin
        oldest_q <= oldest_q + 1'b1;
      end
    end
  end

  // Step each context through its columns, rows and Q
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < CTX; c++) begin
        state_q[c] <= CS_IDLE;
        step_q[c]  <= '0;
      end
    end else begin
      for (int c = 0; c < CTX; c++) begin
        logic last;
        last = int'(step_q[c]) == NANT - 1;
        unique case (state_q[c])
          CS_IDLE: begin
            if (take_start && newest_q == CTX_W'(c)) begin
              state_q[c] <= CS_CHOL;
              step_q[c]  <= '0;
            end
          end
          CS_CHOL: begin
            if (sweep_grant[c]) begin
              state_q[c] <= CS_CHOL_WAIT;
            end
          end
          CS_CHOL_WAIT: begin
            if (chol_out_valid && chol_out_tag[TAG_W-1:COL_W] == CTX_W'(c)) begin
              state_q[c] <= last ? CS_TRI : CS_CHOL;
              step_q[c]  <= last ? '0 : step_q[c] + 1'b1;
            end
          end
          CS_TRI: begin
            if (sweep_grant[c]) begin
              state_q[c] <= CS_TRI_WAIT;
            end
          end
          CS_TRI_WAIT: begin
            if (tri_out_valid && tri_out_mode == POST_TRI &&
                tri_out_tag[TAG_W-1:COL_W] == CTX_W'(c)) begin
              state_q[c] <= last ? CS_QD : CS_TRI;
              step_q[c]  <= last ? '0 : step_q[c] + 1'b1;
            end
          end
          CS_QD: begin
            if (sweep_grant[c]) begin
              state_q[c] <= CS_QD_WAIT;
            end
          end
          CS_QD_WAIT: begin
            if (diag_or_valid_q && diag_ctx_q == CTX_W'(c)) begin
              state_q[c] <= CS_QC;
            end
          end
          CS_QC: begin
            if (sweep_grant[c]) begin
              state_q[c] <= last ? CS_QC_DRAIN : CS_QC;
              step_q[c]  <= last ? '0 : step_q[c] + 1'b1;
            end
          end
          CS_QC_DRAIN: begin
            if (q_done) begin
              state_q[c] <= CS_IDLE;
            end
          end
          default: state_q[c] <= CS_IDLE;
        endcase
      end
    end
  end

  // Group header, held by the context
  always_ff @(posedge clk) begin
    if (take_start) begin
      csh_q[newest_q]   <= start_hdr.csh;
      mask_q[newest_q]  <= start_hdr.ant_mask[NANT-1:0];
      noise_q[newest_q] <= start_hdr.noise_var;
      floor_q[newest_q] <= PIVOT_W'(start_hdr.det_floor) << 21;
    end
  end

  // Read every column of a group ahead of its sweeps
  dn_cinv_xbuf #(
      .NANT(NANT),
      .CTX (CTX)
  ) u_xbuf (
      .clk       (clk),
      .rst_n     (rst_n),
      .take_start(take_start),
      .newest    (newest_q),
      .csh       (csh_q),
      .noise_var (noise_q),
      .ant_mask  (mask_q),
      .rd_en     (rd_en),
      .rd_beat   (rd_beat),
      .rd_data   (rd_data),
      .last_read (raw_done),
      .x_count   (x_count),
      .x_rd_en   (x_rd_en),
      .x_rd_tag  (x_rd_tag),
      .x_rd_col  (x_rd_col),
      .x_rd_data (x_rd_data)
  );

  // Sweeps: a Cholesky column, a triangular inverse row, the diagonal of Q or a column of Q.
  // Q columns leave in start order, so only the oldest context sweeps them.
  always_comb begin
    for (int c = 0; c < CTX; c++) begin
      sweep_req[c] = 1'b0;
      sweep_first_k[c] = '0;
      sweep_count[c] = COUNT_W'(step_q[c]);
      sweep_cfg[c] = '0;
      sweep_cfg[c].lane = LANE_W'(step_q[c]);
      unique case (state_q[c])
        CS_CHOL: begin
          sweep_req[c] = x_count[c] > COUNT_W'(step_q[c]);
          sweep_cfg[c].conj_scalar = 1'b1;
          sweep_cfg[c].neg = 1'b1;
          sweep_cfg[c].init_x = 1'b1;
        end
        CS_TRI: begin
          sweep_req[c] = 1'b1;
          sweep_cfg[c].word_v = 1'b1;
        end
        CS_QD: begin
          sweep_req[c] = 1'b1;
          sweep_count[c] = COUNT_W'(NANT);
          sweep_cfg[c].word_v = 1'b1;
          sweep_cfg[c].own = 1'b1;
        end
        CS_QC: begin
          sweep_req[c] = oldest_q == CTX_W'(c);
          sweep_first_k[c] = step_q[c];
          sweep_count[c] = COUNT_W'(NANT - int'(step_q[c]));
          sweep_cfg[c].word_v = 1'b1;
          sweep_cfg[c].scalar_v = 1'b1;
          sweep_cfg[c].conj_word = 1'b1;
        end
        default: ;
      endcase
    end
  end

  dn_cinv_issue #(
      .NANT (NANT),
      .TERMS(TERMS),
      .CTX  (CTX)
  ) u_issue (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (sweep_req),
      .oldest     (oldest_q),
      .req_first_k(sweep_first_k),
      .req_count  (sweep_count),
      .req_cfg    (sweep_cfg),
      .grant      (sweep_grant),
      .issue      (issue),
      .issue_tag  (issue_tag),
      .issue_group(issue_group),
      .issue_first(issue_first),
      .issue_last (issue_last),
      .issue_kill (issue_kill),
      .issue_cfg  (issue_cfg)
  );

  // L by columns and Vm by rows, one region for each context. Each word holds one entry per
  // lane, and column or row k is in bank k % TERMS.
  always_comb begin
    for (int b = 0; b < TERMS; b++) begin
      l_wr_en[b] = chol_out_valid && (int'(chol_out_tag[COL_W-1:0]) & (TERMS - 1)) == b;
      v_wr_en[b] = tri_out_valid && tri_out_mode == POST_TRI &&
          (int'(tri_out_tag[COL_W-1:0]) & (TERMS - 1)) == b;
    end
  end

  for (genvar b = 0; b < TERMS; b++) begin : g_bank
    dn_ram_1r1w #(
        .WIDTH(NANT * CPX_W),
        .DEPTH(CTX << GROUP_W)
    ) u_l_ram (
        .clk    (clk),
        .wr_en  (l_wr_en[b]),
        .wr_addr({chol_out_tag[TAG_W-1:COL_W], GROUP_W'(chol_out_tag[COL_W-1:0] >> TERM_SHIFT)}),
        .wr_data(chol_out_data),
        .rd_en  (issue),
        .rd_addr({issue_tag, issue_group}),
        .rd_data(l_rd_data[b])
    );

    dn_ram_1r1w #(
        .WIDTH(NANT * CPX_W),
        .DEPTH(CTX << GROUP_W)
    ) u_v_ram (
        .clk    (clk),
        .wr_en  (v_wr_en[b]),
        .wr_addr({tri_out_tag[TAG_W-1:COL_W], GROUP_W'(tri_out_tag[COL_W-1:0] >> TERM_SHIFT)}),
        .wr_data(tri_out_data),
        .rd_en  (issue),
        .rd_addr({issue_tag, issue_group}),
        .rd_data(v_rd_data[b])
    );
  end

  dn_cinv_mac #(
      .NANT (NANT),
      .TERMS(TERMS),
      .CTX  (CTX)
  ) u_mac (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue),
      .in_tag   (issue_tag),
      .in_first (issue_first),
      .in_last  (issue_last),
      .in_kill  (issue_kill),
      .in_cfg   (issue_cfg),
      .l_data   (l_rd_data),
      .v_data   (v_rd_data),
      .x_rd_en  (x_rd_en),
      .x_rd_tag (x_rd_tag),
      .x_rd_col (x_rd_col),
      .x_col    (x_rd_data),
      .acc_re   (acc_re),
      .acc_im   (acc_im),
      .acc_final(acc_final)
  );

  // Sort the sweep that ended by the state of its context. At most one ends in a cycle.
  always_comb begin
    final_ctx = '0;
    for (int c = 0; c < CTX; c++) begin
      if (acc_final[c]) begin
        final_ctx = CTX_W'(c);
      end
    end
    chol_final = acc_final[final_ctx] && state_q[final_ctx] == CS_CHOL_WAIT;
    tri_final = acc_final[final_ctx] && state_q[final_ctx] == CS_TRI_WAIT;
    qd_final = acc_final[final_ctx] && state_q[final_ctx] == CS_QD_WAIT;
    qc_final = acc_final[final_ctx] &&
        (state_q[final_ctx] == CS_QC || state_q[final_ctx] == CS_QC_DRAIN);
  end

  // Take the pivot and raise it to the floor
  assign pivot_acc = acc_re[final_ctx][step_q[final_ctx]];
  assign pivot_low = $signed(pivot_acc) < $signed(ACC_W'(floor_q[final_ctx]));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pivot_valid_q <= 1'b0;
    end else begin
      pivot_valid_q <= chol_final;
    end
  end

  always_ff @(posedge clk) begin
    pivot_q <= pivot_low ? floor_q[final_ctx] : PIVOT_W'(pivot_acc);
    pivot_floored_q <= pivot_low;
    pivot_ctx_q <= final_ctx;
  end

  dn_rsqrt #(
      .PIVOT_W(PIVOT_W)
  ) u_rsqrt (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pivot_valid_q),
      .in_p     (pivot_q),
      .out_valid(rsqrt_valid),
      .out_y    (rsqrt_y),
      .out_e    (rsqrt_e),
      .out_pm   (rsqrt_pm)
  );

  // Contexts of the roots in flight, in order. Each context has at most one.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      root_wr_q <= '0;
      root_rd_q <= '0;
    end else begin
      if (pivot_valid_q) begin
        root_wr_q <= root_wr_q + 1'b1;
      end
      if (rsqrt_valid) begin
        root_rd_q <= root_rd_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pivot_valid_q) begin
      root_ctx_q[root_wr_q] <= pivot_ctx_q;
    end
  end

  assign root_ctx = root_ctx_q[root_rd_q];

  // Flags and exponents of the Cholesky columns
  always_ff @(posedge clk) begin
    for (int c = 0; c < CTX; c++) begin
      if (take_start && newest_q == CTX_W'(c)) begin
        floored_q[c]  <= 1'b0;
        vexp_max_q[c] <= -8'sd128;
      end else begin
        if (pivot_valid_q && pivot_floored_q && pivot_ctx_q == CTX_W'(c)) begin
          floored_q[c] <= 1'b1;
        end
        if (rsqrt_valid && root_ctx == CTX_W'(c)) begin
          rsqrt_y_q[c][step_q[c]] <= rsqrt_y;
          rsqrt_e_q[c][step_q[c]] <= rsqrt_e;
          if (int'(bit_length(64'(rsqrt_y))) - int'(rsqrt_e) > int'($signed(vexp_max_q[c]))) begin
            vexp_max_q[c] <= 8'(int'(bit_length(64'(rsqrt_y))) - int'(rsqrt_e));
          end
        end
      end
    end
  end

  // Root of the current row of each context, a cycle after its step moves and well ahead of
  // the end of its sweep
  always_ff @(posedge clk) begin
    for (int c = 0; c < CTX; c++) begin
      row_y_q[c] <= rsqrt_y_q[c][step_q[c]];
      row_e_q[c] <= rsqrt_e_q[c][step_q[c]];
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < CTX; c++) begin
      if (take_start && newest_q == CTX_W'(c)) begin
        clamped_q[c] <= 1'b0;
      end else if (tri_out_valid && tri_out_mode == POST_TRI && tri_out_clamp &&
                   tri_out_tag[TAG_W-1:COL_W] == CTX_W'(c)) begin
        clamped_q[c] <= 1'b1;
      end
    end
  end

  // Shift of Q from the largest diagonal entry, whose bit length is that of the OR of all
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      diag_or_valid_q <= 1'b0;
    end else begin
      diag_or_valid_q <= qd_final;
    end
  end

  always_ff @(posedge clk) begin
    logic [ACC_W-1:0] merged;
    merged = '0;
    for (int i = 0; i < NANT; i++) begin
      merged = merged | acc_re[final_ctx][i];
    end
    diag_or_q  <= merged;
    diag_ctx_q <= final_ctx;
    if (diag_or_valid_q) begin
      sq_q[diag_ctx_q] <= 8'(int'(bit_length(64'(diag_or_q))) - 23);
    end
  end

  // Lane scaling of a Cholesky column
  always_comb begin
    for (int i = 0; i < NANT; i++) begin
      chol_keep[i] = i > int'(step_q[root_ctx]);
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  dn_cinv_post #(
      .NANT (NANT),
      .TAG_W(TAG_W)
  ) u_chol_post (
      .clk       (clk),
      .rst_n     (rst_n),
      .go        (rsqrt_valid),
      .mode      (POST_CHOL),
      .tag       ({root_ctx, step_q[root_ctx]}),
      .pre_shift (5'(int'(rsqrt_e) + 2)),
      .scale     (rsqrt_y),
      .diag_shift(6'(35 - int'(rsqrt_e))),
      .diag_value(rsqrt_pm),
      .keep      (chol_keep),
      .diag_en   (1'b1),
      .diag_lane (step_q[root_ctx]),
      .acc_re    (acc_re[root_ctx]),
      .acc_im    (acc_im[root_ctx]),
      .q_valid   (),
      .q_col     (),
      .q_data    (),
      .out_valid (chol_out_valid),
      .out_mode  (),
      .out_tag   (chol_out_tag),
      .out_data  (chol_out_data),
      .out_clamp ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Lane scaling of a triangular inverse row or a column of Q. Sr is rounded by e + 9 bits and
  // Qw by sq, both 8 bits more than the pre_shift of the lane scaling.
  always_comb begin
    tri_go = tri_final;
    tri_mode = POST_TRI;
    tri_tag = {final_ctx, step_q[final_ctx]};
    tri_pre_shift = 5'(int'($signed(row_e_q[final_ctx])) + 1);
    tri_diag_en = 1'b1;
    for (int i = 0; i < NANT; i++) begin
      tri_keep[i] = i < int'(step_q[final_ctx]);
    end
    if (qc_final) begin
      tri_go = 1'b1;
      tri_mode = POST_QCOL;
      tri_tag = {final_ctx, qcol_final_q};
      tri_pre_shift = 5'(int'($signed(sq_q[final_ctx])) - 8);
      tri_diag_en = 1'b0;
      for (int i = 0; i < NANT; i++) begin
        tri_keep[i] = i <= int'(qcol_final_q);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || q_done) begin
      qcol_final_q <= '0;
    end else if (qc_final) begin
      qcol_final_q <= qcol_final_q + 1'b1;
    end
  end

  dn_cinv_post #(
      .NANT (NANT),
      .TAG_W(TAG_W)
  ) u_tri_post (
      .clk       (clk),
      .rst_n     (rst_n),
      .go        (tri_go),
      .mode      (tri_mode),
      .tag       (tri_tag),
      .pre_shift (tri_pre_shift),
      .scale     (row_y_q[final_ctx]),
      .diag_shift(6'(35 + int'($signed(row_e_q[final_ctx])) + int'($signed(gv[final_ctx])))),
      .diag_value(MANT_W'(1)),
      .keep      (tri_keep),
      .diag_en   (tri_diag_en),
      .diag_lane (step_q[final_ctx]),
      .acc_re    (acc_re[final_ctx]),
      .acc_im    (acc_im[final_ctx]),
      .q_valid   (q_valid),
      .q_col     (q_tag),
      .q_data    (q_data),
      .out_valid (tri_out_valid),
      .out_mode  (tri_out_mode),
      .out_tag   (tri_out_tag),
      .out_data  (tri_out_data),
      .out_clamp (tri_out_clamp)
  );

  // Inverse columns and the group result, all of the oldest context
  assign q_wr_en   = q_valid;
  assign q_wr_col  = q_tag[COL_W-1:0];
  assign q_wr_data = q_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      q_done <= 1'b0;
    end else begin
      q_done <= q_valid && int'(q_wr_col) == NANT - 1;
    end
  end

  assign q_qexp = QEXP_W'(2 * int'($signed(
      gv[oldest_q]
  )) + int'($signed(
      sq_q[oldest_q]
  )) + 22 - int'($signed(
      csh_q[oldest_q]
  )));
  assign q_singular = floored_q[oldest_q] || clamped_q[oldest_q];

endmodule
