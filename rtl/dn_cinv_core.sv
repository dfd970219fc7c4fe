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
  localparam int BANK_DEPTH = NANT / TERMS;
  localparam int GROUP_W = $clog2(BANK_DEPTH);
  localparam logic [GROUP_W:0] L_COPY = (GROUP_W + 1)'(BANK_DEPTH);

  if (NANT < 8 || NANT > NANT_LIMIT || (NANT % 8) != 0) begin : g_nant_check
    $error("NANT must be 8, 16, 24 or 32");
  end

  if (CINV_MACS < 1 || CINV_MACS > NANT * NANT || ((NANT * NANT) % CINV_MACS) != 0) begin : g_macs_check
    $error("CINV_MACS must divide NANT * NANT");
  end

  // Phase one factors a group while phase two inverts the group before it
  typedef enum logic [2:0] {
    P1_IDLE = 3'd0,
    P1_X    = 3'd1,
    P1_SUM  = 3'd2,
    P1_POST = 3'd3,
    P1_HOLD = 3'd4
  } dn_cinv_p1_e;

  typedef enum logic [3:0] {
    P2_IDLE     = 4'd0,
    P2_TRI_GO   = 4'd1,
    P2_TRI_SUM  = 4'd2,
    P2_TRI_POST = 4'd3,
    P2_QD_GO    = 4'd4,
    P2_QD_SUM   = 4'd5,
    P2_QD_NORM  = 4'd6,
    P2_QC_SUM   = 4'd7,
    P2_QC_DRAIN = 4'd8
  } dn_cinv_p2_e;

  dn_cinv_p1_e p1_state_q;
  dn_cinv_p2_e p2_state_q;
  logic [COL_W-1:0] p1_step_q;
  logic [COL_W-1:0] p2_step_q;
  logic p1_buf_q;
  logic p2_buf_q;
  logic p1_last;
  logic p2_last;
  logic handoff;

  // Group header of phase one
  logic [NANT-1:0] mask_q;
  logic [NOISE_W-1:0] noise_q;
  logic [PIVOT_W-1:0] floor_q;
  logic signed [ACC_W-1:0] floor_wide;

  // Results of phase one for each buffer
  logic signed [1:0][CSH_W-1:0] csh_q;
  logic [1:0][NANT-1:0][RSQRT_W-1:0] rsqrt_y_q;
  logic [1:0][NANT-1:0][RSQRT_EXP_W-1:0] rsqrt_e_q;
  logic signed [1:0][7:0] vexp_max_q;
  logic [1:0] floored_q;

  // State of phase two
  logic signed [VGEXP_W-1:0] gv;
  logic signed [7:0] sq_q;
  logic clamped_q;
  logic [COL_W-1:0] qcol_final_q;
  logic [ACC_W-1:0] diag_or_q;
  logic diag_or_valid_q;

  // Sweeps
  logic [1:0] sweep_start;
  logic [1:0][COL_W-1:0] sweep_first_k;
  logic [1:0][COUNT_W-1:0] sweep_count;
  dn_sweep_cfg_t [1:0] sweep_cfg;
  logic [1:0] sweep_ready;
  logic issue;
  logic issue_tag;
  logic [GROUP_W-1:0] issue_group;
  logic issue_first;
  logic issue_last;
  logic [TERMS-1:0] issue_kill;
  dn_sweep_cfg_t issue_cfg;

  // Column intake
  logic x_fetch;
  logic x_fetch_hdr;
  logic [COL_W-1:0] x_fetch_col;
  logic x_valid;
  logic [NANT-1:0][CPX_W-1:0] x_col;

  // Working arrays and accumulators, bank 0 for phase one and bank 1 for phase two
  logic [TERMS-1:0][NANT-1:0][CPX_W-1:0] l_rd_data;
  logic [TERMS-1:0][NANT-1:0][CPX_W-1:0] v_rd_data;
  logic [TERMS-1:0] l_wr_en;
  logic [GROUP_W:0] l_wr_addr;
  logic [GROUP_W:0] l_rd_addr;
  logic [TERMS-1:0] v_wr_en;
  logic signed [1:0][NANT-1:0][ACC_W-1:0] acc_re;
  logic signed [1:0][NANT-1:0][ACC_W-1:0] acc_im;
  logic [1:0] acc_final;

  // Pivot and reciprocal square root
  logic pivot_low;
  logic pivot_floored_q;
  logic pivot_valid_q;
  logic [PIVOT_W-1:0] pivot_q;
  logic rsqrt_valid;
  logic [RSQRT_W-1:0] rsqrt_y;
  logic signed [RSQRT_EXP_W-1:0] rsqrt_e;
  logic [MANT_W-1:0] rsqrt_pm;

  // Lane scaling of each phase
  logic [NANT-1:0] chol_keep;
  logic tri_go;
  dn_post_mode_e tri_mode;
  logic [COL_W-1:0] tri_tag;
  logic [4:0] tri_pre_shift;
  logic [NANT-1:0] tri_keep;
  logic tri_diag_en;
  logic chol_out_valid;
  logic [COL_W-1:0] chol_out_tag;
  logic [NANT-1:0][CPX_W-1:0] chol_out_data;
  logic tri_out_valid;
  dn_post_mode_e tri_out_mode;
  logic [COL_W-1:0] tri_out_tag;
  logic [NANT-1:0][CPX_W-1:0] tri_out_data;
  logic tri_out_clamp;
  logic q_valid;
  logic [COL_W-1:0] q_col;
  logic [NANT-1:0][CPX_W-1:0] q_data;

  assign p1_last = int'(p1_step_q) == NANT - 1;
  assign p2_last = int'(p2_step_q) == NANT - 1;
  assign handoff = p1_state_q == P1_HOLD && p2_state_q == P2_IDLE;
  assign start_ready = p1_state_q == P1_IDLE;
  assign gv = VGEXP_W'(int'($signed(vexp_max_q[p2_buf_q])) - 54);

  // Phase one: the Cholesky columns of a group
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p1_state_q <= P1_IDLE;
      p1_step_q  <= '0;
      p1_buf_q   <= 1'b0;
    end else begin
      unique case (p1_state_q)
        P1_IDLE: begin
          if (start) begin
            p1_state_q <= P1_X;
            p1_step_q  <= '0;
          end
        end
        P1_X: begin
          if (x_valid && sweep_ready[0]) begin
            p1_state_q <= P1_SUM;
          end
        end
        P1_SUM: begin
          if (acc_final[0]) begin
            p1_state_q <= P1_POST;
          end
        end
        P1_POST: begin
          if (chol_out_valid) begin
            p1_state_q <= p1_last ? P1_HOLD : P1_X;
            p1_step_q  <= p1_last ? '0 : p1_step_q + 1'b1;
          end
        end
        P1_HOLD: begin
          if (handoff) begin
            p1_state_q <= P1_IDLE;
            p1_buf_q   <= !p1_buf_q;
          end
        end
        default: p1_state_q <= P1_IDLE;
      endcase
    end
  end

  // Phase two: the triangular inverse and Q of the group handed over
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p2_state_q <= P2_IDLE;
      p2_step_q <= '0;
      p2_buf_q <= 1'b0;
      qcol_final_q <= '0;
    end else begin
      unique case (p2_state_q)
        P2_IDLE: begin
          if (handoff) begin
            p2_state_q <= P2_TRI_GO;
            p2_step_q  <= '0;
            p2_buf_q   <= p1_buf_q;
          end
        end
        P2_TRI_GO: begin
          if (sweep_ready[1]) begin
            p2_state_q <= P2_TRI_SUM;
          end
        end
        P2_TRI_SUM: begin
          if (acc_final[1]) begin
            p2_state_q <= P2_TRI_POST;
          end
        end
        P2_TRI_POST: begin
          if (tri_out_valid) begin
            p2_state_q <= p2_last ? P2_QD_GO : P2_TRI_GO;
            p2_step_q  <= p2_last ? '0 : p2_step_q + 1'b1;
          end
        end
        P2_QD_GO: begin
          if (sweep_ready[1]) begin
            p2_state_q <= P2_QD_SUM;
          end
        end
        P2_QD_SUM: begin
          if (acc_final[1]) begin
            p2_state_q <= P2_QD_NORM;
          end
        end
        P2_QD_NORM: begin
          if (diag_or_valid_q) begin
            p2_state_q   <= P2_QC_SUM;
            qcol_final_q <= '0;
          end
        end
        P2_QC_SUM: begin
          if (sweep_ready[1]) begin
            p2_state_q <= p2_last ? P2_QC_DRAIN : P2_QC_SUM;
            p2_step_q  <= p2_last ? '0 : p2_step_q + 1'b1;
          end
        end
        P2_QC_DRAIN: begin
          if (q_done) begin
            p2_state_q <= P2_IDLE;
          end
        end
        default: p2_state_q <= P2_IDLE;
      endcase
      if (acc_final[1] && (p2_state_q == P2_QC_SUM || p2_state_q == P2_QC_DRAIN)) begin
        qcol_final_q <= qcol_final_q + 1'b1;
      end
    end
  end

  // Group header, held for phase one
  always_ff @(posedge clk) begin
    if (start && start_ready) begin
      csh_q[p1_buf_q] <= start_hdr.csh;
      mask_q <= start_hdr.ant_mask[NANT-1:0];
      noise_q <= start_hdr.noise_var;
      floor_q <= PIVOT_W'(start_hdr.det_floor) << 21;
    end
  end

  // Fetch the header beat with the first column, and each next column during a pivot
  assign x_fetch = (p1_state_q == P1_IDLE && start) ||
      (p1_state_q == P1_SUM && acc_final[0] && !p1_last);
  assign x_fetch_hdr = p1_state_q == P1_IDLE;
  assign x_fetch_col = (p1_state_q == P1_IDLE) ? '0 : p1_step_q + 1'b1;

  dn_cinv_xcol #(
      .NANT(NANT)
  ) u_xcol (
      .clk      (clk),
      .rst_n    (rst_n),
      .fetch    (x_fetch),
      .fetch_hdr(x_fetch_hdr),
      .fetch_col(x_fetch_col),
      .csh      (csh_q[p1_buf_q]),
      .noise_var(noise_q),
      .ant_mask (mask_q),
      .rd_en    (rd_en),
      .rd_beat  (rd_beat),
      .rd_data  (rd_data),
      .last_read(raw_done),
      .x_valid  (x_valid),
      .x_col    (x_col)
  );

  // Sweeps: a Cholesky column in phase one, and a triangular inverse row, the diagonal of Q or
  // a column of Q in phase two
  always_comb begin
    sweep_start = '0;
    sweep_first_k = '0;
    sweep_count[0] = COUNT_W'(p1_step_q);
    sweep_count[1] = COUNT_W'(p2_step_q);
    sweep_cfg = '0;

    sweep_start[0] = p1_state_q == P1_X && x_valid;
    sweep_cfg[0].lane = LANE_W'(p1_step_q);
    sweep_cfg[0].conj_scalar = 1'b1;
    sweep_cfg[0].neg = 1'b1;
    sweep_cfg[0].init_x = 1'b1;

    sweep_cfg[1].word_v = 1'b1;
    sweep_cfg[1].lane = LANE_W'(p2_step_q);
    unique case (p2_state_q)
      P2_TRI_GO: sweep_start[1] = 1'b1;
      P2_QD_GO: begin
        sweep_start[1]   = 1'b1;
        sweep_count[1]   = COUNT_W'(NANT);
        sweep_cfg[1].own = 1'b1;
      end
      P2_QC_SUM: begin
        sweep_start[1] = 1'b1;
        sweep_first_k[1] = p2_step_q;
        sweep_count[1] = COUNT_W'(NANT - int'(p2_step_q));
        sweep_cfg[1].scalar_v = 1'b1;
        sweep_cfg[1].conj_word = 1'b1;
      end
      default:   ;
    endcase
  end

  dn_cinv_issue #(
      .NANT (NANT),
      .TERMS(TERMS)
  ) u_issue (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (sweep_start),
      .start_first_k(sweep_first_k),
      .start_count  (sweep_count),
      .start_cfg    (sweep_cfg),
      .ready        (sweep_ready),
      .issue        (issue),
      .issue_tag    (issue_tag),
      .issue_group  (issue_group),
      .issue_first  (issue_first),
      .issue_last   (issue_last),
      .issue_kill   (issue_kill),
      .issue_cfg    (issue_cfg)
  );

  // L by columns, one copy for each phase, and Vm by rows. Each word holds one entry per lane,
  // and column or row k is in bank k % TERMS.
  always_comb begin
    for (int b = 0; b < TERMS; b++) begin
      l_wr_en[b] = chol_out_valid && (int'(chol_out_tag) & (TERMS - 1)) == b;
      v_wr_en[b] = tri_out_valid && tri_out_mode == POST_TRI && (int'(tri_out_tag) & (TERMS - 1)) == b;
    end
  end

  // The copy of phase two follows that of phase one in each bank
  assign l_wr_addr = (GROUP_W + 1)'(chol_out_tag >> TERM_SHIFT) + (p1_buf_q ? L_COPY : '0);
  assign l_rd_addr = (GROUP_W + 1)'(issue_group) +
      ((issue_tag ? p2_buf_q : p1_buf_q) ? L_COPY : '0);

  for (genvar b = 0; b < TERMS; b++) begin : g_bank
    dn_ram_1r1w #(
        .WIDTH(NANT * CPX_W),
        .DEPTH(2 * BANK_DEPTH)
    ) u_l_ram (
        .clk    (clk),
        .wr_en  (l_wr_en[b]),
        .wr_addr(l_wr_addr),
        .wr_data(chol_out_data),
        .rd_en  (issue),
        .rd_addr(l_rd_addr),
        .rd_data(l_rd_data[b])
    );

    dn_ram_1r1w #(
        .WIDTH(NANT * CPX_W),
        .DEPTH(BANK_DEPTH)
    ) u_v_ram (
        .clk    (clk),
        .wr_en  (v_wr_en[b]),
        .wr_addr(GROUP_W'(tri_out_tag >> TERM_SHIFT)),
        .wr_data(tri_out_data),
        .rd_en  (issue),
        .rd_addr(issue_group),
        .rd_data(v_rd_data[b])
    );
  end

  dn_cinv_mac #(
      .NANT (NANT),
      .TERMS(TERMS)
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
      .x_col    (x_col),
      .acc_re   (acc_re),
      .acc_im   (acc_im),
      .acc_final(acc_final)
  );

  // Take the pivot and raise it to the floor
  assign floor_wide = ACC_W'(floor_q);
  assign pivot_low  = $signed(acc_re[0][p1_step_q]) < floor_wide;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pivot_valid_q <= 1'b0;
    end else begin
      pivot_valid_q <= p1_state_q == P1_SUM && acc_final[0];
    end
  end

  always_ff @(posedge clk) begin
    pivot_q <= pivot_low ? floor_q : PIVOT_W'(acc_re[0][p1_step_q]);
    pivot_floored_q <= pivot_low;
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

  // Flags and exponents of phase one
  always_ff @(posedge clk) begin
    if (start && start_ready) begin
      floored_q[p1_buf_q]  <= 1'b0;
      vexp_max_q[p1_buf_q] <= -8'sd128;
    end else begin
      if (pivot_valid_q && pivot_floored_q) begin
        floored_q[p1_buf_q] <= 1'b1;
      end
      if (rsqrt_valid) begin
        rsqrt_y_q[p1_buf_q][p1_step_q] <= rsqrt_y;
        rsqrt_e_q[p1_buf_q][p1_step_q] <= rsqrt_e;
        if (int'(bit_length(
                64'(rsqrt_y)
            )) - int'(rsqrt_e) > int'($signed(
                vexp_max_q[p1_buf_q]
            ))) begin
          vexp_max_q[p1_buf_q] <= 8'(int'(bit_length(64'(rsqrt_y))) - int'(rsqrt_e));
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (handoff) begin
      clamped_q <= 1'b0;
    end else if (tri_out_valid && tri_out_mode == POST_TRI && tri_out_clamp) begin
      clamped_q <= 1'b1;
    end
  end

  // Shift of Q from the largest diagonal entry, whose bit length is that of the OR of all
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      diag_or_valid_q <= 1'b0;
    end else begin
      diag_or_valid_q <= p2_state_q == P2_QD_SUM && acc_final[1];
    end
  end

  always_ff @(posedge clk) begin
    logic [ACC_W-1:0] merged;
    merged = '0;
    for (int i = 0; i < NANT; i++) begin
      merged = merged | acc_re[1][i];
    end
    diag_or_q <= merged;
    if (diag_or_valid_q) begin
      sq_q <= 8'(int'(bit_length(64'(diag_or_q))) - 23);
    end
  end

  // Lane scaling of a Cholesky column
  always_comb begin
    for (int i = 0; i < NANT; i++) begin
      chol_keep[i] = i > int'(p1_step_q);
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  dn_cinv_post #(
      .NANT(NANT)
  ) u_chol_post (
      .clk       (clk),
      .rst_n     (rst_n),
      .go        (p1_state_q == P1_POST && rsqrt_valid),
      .mode      (POST_CHOL),
      .tag       (p1_step_q),
      .pre_shift (5'(int'(rsqrt_e) + 2)),
      .scale     (rsqrt_y),
      .diag_shift(6'(35 - int'(rsqrt_e))),
      .diag_value(rsqrt_pm),
      .keep      (chol_keep),
      .diag_en   (1'b1),
      .diag_lane (p1_step_q),
      .acc_re    (acc_re[0]),
      .acc_im    (acc_im[0]),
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
    tri_go = acc_final[1] && p2_state_q == P2_TRI_SUM;
    tri_mode = POST_TRI;
    tri_tag = p2_step_q;
    tri_pre_shift = 5'(int'($signed(rsqrt_e_q[p2_buf_q][p2_step_q])) + 1);
    tri_diag_en = 1'b1;
    for (int i = 0; i < NANT; i++) begin
      tri_keep[i] = i < int'(p2_step_q);
    end
    if (p2_state_q == P2_QC_SUM || p2_state_q == P2_QC_DRAIN) begin
      tri_go = acc_final[1];
      tri_mode = POST_QCOL;
      tri_tag = qcol_final_q;
      tri_pre_shift = 5'(int'(sq_q) - 8);
      tri_diag_en = 1'b0;
      for (int i = 0; i < NANT; i++) begin
        tri_keep[i] = i <= int'(qcol_final_q);
      end
    end
  end

  dn_cinv_post #(
      .NANT(NANT)
  ) u_tri_post (
      .clk       (clk),
      .rst_n     (rst_n),
      .go        (tri_go),
      .mode      (tri_mode),
      .tag       (tri_tag),
      .pre_shift (tri_pre_shift),
      .scale     (rsqrt_y_q[p2_buf_q][p2_step_q]),
      .diag_shift(6'(35 + int'($signed(rsqrt_e_q[p2_buf_q][p2_step_q])) + int'(gv))),
      .diag_value(MANT_W'(1)),
      .keep      (tri_keep),
      .diag_en   (tri_diag_en),
      .diag_lane (p2_step_q),
      .acc_re    (acc_re[1]),
      .acc_im    (acc_im[1]),
      .q_valid   (q_valid),
      .q_col     (q_col),
      .q_data    (q_data),
      .out_valid (tri_out_valid),
      .out_mode  (tri_out_mode),
      .out_tag   (tri_out_tag),
      .out_data  (tri_out_data),
      .out_clamp (tri_out_clamp)
  );

  // Inverse columns and the group result
  assign q_wr_en   = q_valid;
  assign q_wr_col  = q_col;
  assign q_wr_data = q_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      q_done <= 1'b0;
    end else begin
      q_done <= q_valid && int'(q_col) == NANT - 1;
    end
  end

  assign q_qexp = QEXP_W'(2 * int'(gv) + int'(sq_q) + 22 - int'($signed(csh_q[p2_buf_q])));
  assign q_singular = floored_q[p2_buf_q] || clamped_q;

endmodule
