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

  if (NANT < 8 || NANT > NANT_LIMIT || (NANT % 8) != 0) begin : g_nant_check
    $error("NANT must be 8, 16, 24 or 32");
  end

  if (CINV_MACS < 1 || CINV_MACS > NANT * NANT || ((NANT * NANT) % CINV_MACS) != 0) begin : g_macs_check
    $error("CINV_MACS must divide NANT * NANT");
  end

  typedef enum logic [3:0] {
    CS_IDLE      = 4'd0,
    CS_CHOL_X    = 4'd1,
    CS_CHOL_SUM  = 4'd2,
    CS_CHOL_POST = 4'd3,
    CS_TRI_GO    = 4'd4,
    CS_TRI_SUM   = 4'd5,
    CS_TRI_POST  = 4'd6,
    CS_QD_GO     = 4'd7,
    CS_QD_SUM    = 4'd8,
    CS_QD_NORM   = 4'd9,
    CS_QC_SUM    = 4'd10,
    CS_QC_DRAIN  = 4'd11
  } dn_cinv_state_e;

  dn_cinv_state_e state_q;
  logic signed [CSH_W-1:0] csh_q;
  logic [NANT-1:0] mask_q;
  logic [NOISE_W-1:0] noise_q;
  logic signed [ACC_W-1:0] floor_wide;
  logic [COL_W-1:0] step_q;
  logic [PIVOT_W-1:0] floor_q;

  // Per-column reciprocal square roots and the group exponents
  logic [NANT-1:0][RSQRT_W-1:0] rsqrt_y_q;
  logic [NANT-1:0][RSQRT_EXP_W-1:0] rsqrt_e_q;
  logic signed [7:0] vexp_max_q;
  logic signed [VGEXP_W-1:0] gv;
  logic signed [7:0] sq_q;
  logic floored_q;
  logic clamped_q;

  // Sweep issue
  logic sweep_start;
  logic [COL_W-1:0] sweep_first_k;
  logic [COUNT_W-1:0] sweep_count;
  logic signed [COUNT_W:0] sweep_last_k;
  logic issue_q;
  logic [GROUP_W-1:0] issue_group_q;
  logic [COUNT_W-1:0] issue_left_q;
  logic issue_first_q;
  logic signed [COUNT_W:0] issue_low_q;
  logic signed [COUNT_W:0] issue_high_q;
  logic [TERMS-1:0] issue_kill;
  logic word_v_q;
  logic scalar_v_q;
  logic [COL_W-1:0] lane_q;
  logic conj_word_q;
  logic conj_scalar_q;
  logic own_q;
  logic neg_q;
  logic init_x_q;

  // Column intake
  logic x_fetch;
  logic x_fetch_hdr;
  logic [COL_W-1:0] x_fetch_col;
  logic x_valid;
  logic [NANT-1:0][CPX_W-1:0] x_col;

  // Working arrays
  logic [TERMS-1:0][NANT-1:0][CPX_W-1:0] l_rd_data;
  logic [TERMS-1:0][NANT-1:0][CPX_W-1:0] v_rd_data;
  logic [TERMS-1:0] l_wr_en;
  logic [TERMS-1:0] v_wr_en;
  logic [GROUP_W-1:0] wr_group;
  logic signed [NANT-1:0][ACC_W-1:0] acc_re;
  logic signed [NANT-1:0][ACC_W-1:0] acc_im;
  logic acc_final;

  // Pivot and reciprocal square root
  logic pivot_raw_valid_q;
  logic signed [ACC_W-1:0] pivot_raw_q;
  logic pivot_valid_q;
  logic [PIVOT_W-1:0] pivot_q;
  logic rsqrt_valid;
  logic [RSQRT_W-1:0] rsqrt_y;
  logic signed [RSQRT_EXP_W-1:0] rsqrt_e;
  logic [MANT_W-1:0] rsqrt_pm;

  // Lane scaling
  logic post_go;
  dn_post_mode_e post_mode;
  logic [COL_W-1:0] post_tag;
  logic [6:0] post_pre_shift;
  logic [4:0] post_pre_width;
  logic [RSQRT_W-1:0] post_scale;
  logic [6:0] post_shift;
  logic [6:0] post_diag_shift;
  logic [PRE_W-1:0] post_diag_value;
  logic post_negate;
  logic [NANT-1:0] post_keep;
  logic post_diag_en;
  logic post_q_valid;
  logic [COL_W-1:0] post_q_col;
  logic [NANT-1:0][CPX_W-1:0] post_q_data;
  logic post_out_valid;
  dn_post_mode_e post_out_mode;
  logic [COL_W-1:0] post_out_tag;
  logic [NANT-1:0][CPX_W-1:0] post_out_data;
  logic post_out_clamp;
  logic [COL_W-1:0] qcol_final_q;
  logic [ACC_W-1:0] diag_or_q;
  logic diag_or_valid_q;
  logic step_last;

  assign step_last = int'(step_q) == NANT - 1;
  assign start_ready = state_q == CS_IDLE;
  assign gv = VGEXP_W'(int'(vexp_max_q) - 54);

  // Group sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= CS_IDLE;
      step_q <= '0;
      qcol_final_q <= '0;
    end else begin
      unique case (state_q)
        CS_IDLE: begin
          if (start) begin
            state_q <= CS_CHOL_X;
            step_q  <= '0;
          end
        end
        CS_CHOL_X: begin
          if (x_valid) begin
            state_q <= CS_CHOL_SUM;
          end
        end
        CS_CHOL_SUM: begin
          if (acc_final) begin
            state_q <= CS_CHOL_POST;
          end
        end
        CS_CHOL_POST: begin
          if (post_out_valid) begin
            state_q <= step_last ? CS_TRI_GO : CS_CHOL_X;
            step_q  <= step_last ? '0 : step_q + 1'b1;
          end
        end
        CS_TRI_GO: begin
          state_q <= CS_TRI_SUM;
        end
        CS_TRI_SUM: begin
          if (acc_final) begin
            state_q <= CS_TRI_POST;
          end
        end
        CS_TRI_POST: begin
          if (post_out_valid) begin
            state_q <= step_last ? CS_QD_GO : CS_TRI_GO;
            step_q  <= step_last ? '0 : step_q + 1'b1;
          end
        end
        CS_QD_GO: begin
          state_q <= CS_QD_SUM;
        end
        CS_QD_SUM: begin
          if (acc_final) begin
            state_q <= CS_QD_NORM;
          end
        end
        CS_QD_NORM: begin
          if (diag_or_valid_q) begin
            state_q <= CS_QC_SUM;
            qcol_final_q <= '0;
          end
        end
        CS_QC_SUM: begin
          if (sweep_start && step_last) begin
            state_q <= CS_QC_DRAIN;
          end
          if (sweep_start) begin
            step_q <= step_last ? '0 : step_q + 1'b1;
          end
        end
        CS_QC_DRAIN: begin
          if (q_done) begin
            state_q <= CS_IDLE;
          end
        end
        default: state_q <= CS_IDLE;
      endcase
      if (acc_final && (state_q == CS_QC_SUM || state_q == CS_QC_DRAIN)) begin
        qcol_final_q <= qcol_final_q + 1'b1;
      end
    end
  end

  // Group header, held for the whole group
  always_ff @(posedge clk) begin
    if (start && start_ready) begin
      csh_q   <= start_hdr.csh;
      mask_q  <= start_hdr.ant_mask[NANT-1:0];
      noise_q <= start_hdr.noise_var;
      floor_q <= PIVOT_W'(start_hdr.det_floor) << 21;
    end
  end

  // Fetch the header beat with the first column, and each next column during a pivot
  assign x_fetch = (state_q == CS_IDLE && start) || (state_q == CS_CHOL_SUM && acc_final && !step_last);
  assign x_fetch_hdr = state_q == CS_IDLE;
  assign x_fetch_col = (state_q == CS_IDLE) ? '0 : step_q + 1'b1;

  dn_cinv_xcol #(
      .NANT(NANT)
  ) u_xcol (
      .clk      (clk),
      .rst_n    (rst_n),
      .fetch    (x_fetch),
      .fetch_hdr(x_fetch_hdr),
      .fetch_col(x_fetch_col),
      .csh      (csh_q),
      .noise_var(noise_q),
      .ant_mask (mask_q),
      .rd_en    (rd_en),
      .rd_beat  (rd_beat),
      .rd_data  (rd_data),
      .last_read(raw_done),
      .x_valid  (x_valid),
      .x_col    (x_col)
  );

  // Start a sweep: Cholesky column, row of the triangular inverse, diagonal of Q, column of Q
  always_comb begin
    sweep_start   = 1'b0;
    sweep_first_k = '0;
    sweep_count   = COUNT_W'(step_q);
    unique case (state_q)
      CS_CHOL_X: sweep_start = x_valid;
      CS_TRI_GO: sweep_start = 1'b1;
      CS_QD_GO: begin
        sweep_start = 1'b1;
        sweep_count = COUNT_W'(NANT);
      end
      CS_QC_SUM: begin
        sweep_start   = !issue_q || issue_left_q == 1;
        sweep_first_k = step_q;
        sweep_count   = COUNT_W'(NANT - int'(step_q));
      end
      default:   ;
    endcase
  end

  assign sweep_last_k = $signed(
      (COUNT_W + 1)'(sweep_first_k)
  ) + $signed(
      (COUNT_W + 1)'(sweep_count)
  ) - 1;

  // Issue groups of TERMS columns or rows, clearing the terms outside the sweep
  always_comb begin
    for (int b = 0; b < TERMS; b++) begin
      int k;
      k = int'(issue_group_q) * TERMS + b;
      issue_kill[b] = k < int'(issue_low_q) || k > int'(issue_high_q);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_q <= 1'b0;
    end else if (sweep_start) begin
      issue_q <= 1'b1;
    end else if (issue_left_q == 1) begin
      issue_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (sweep_start) begin
      issue_group_q <= GROUP_W'(sweep_first_k >> TERM_SHIFT);
      issue_left_q <= (sweep_count == 0) ? COUNT_W'(1) :
          COUNT_W'((int'(sweep_last_k) >> TERM_SHIFT) - (int'(sweep_first_k) >> TERM_SHIFT) + 1);
      issue_low_q <= $signed((COUNT_W + 1)'(sweep_first_k));
      issue_high_q <= sweep_last_k;
      issue_first_q <= 1'b1;
      word_v_q <= state_q != CS_CHOL_X;
      scalar_v_q <= state_q == CS_QC_SUM;
      lane_q <= step_q;
      conj_word_q <= state_q == CS_QC_SUM;
      conj_scalar_q <= state_q == CS_CHOL_X;
      own_q <= state_q == CS_QD_GO;
      neg_q <= state_q == CS_CHOL_X;
      init_x_q <= state_q == CS_CHOL_X;
    end else if (issue_q) begin
      issue_group_q <= issue_group_q + 1'b1;
      issue_left_q  <= issue_left_q - 1'b1;
      issue_first_q <= 1'b0;
    end
  end

  // L by columns and Vm by rows, each word one entry per lane, column or row k in bank k % TERMS
  assign wr_group = GROUP_W'(post_out_tag >> TERM_SHIFT);

  always_comb begin
    for (int b = 0; b < TERMS; b++) begin
      logic bank;
      bank = (int'(post_out_tag) % TERMS) == b;
      l_wr_en[b] = post_out_valid && post_out_mode == POST_CHOL && bank;
      v_wr_en[b] = post_out_valid && post_out_mode == POST_TRI && bank;
    end
  end

  for (genvar b = 0; b < TERMS; b++) begin : g_bank
    dn_ram_1r1w #(
        .WIDTH(NANT * CPX_W),
        .DEPTH(BANK_DEPTH)
    ) u_l_ram (
        .clk    (clk),
        .wr_en  (l_wr_en[b]),
        .wr_addr(wr_group),
        .wr_data(post_out_data),
        .rd_en  (issue_q),
        .rd_addr(issue_group_q),
        .rd_data(l_rd_data[b])
    );

    dn_ram_1r1w #(
        .WIDTH(NANT * CPX_W),
        .DEPTH(BANK_DEPTH)
    ) u_v_ram (
        .clk    (clk),
        .wr_en  (v_wr_en[b]),
        .wr_addr(wr_group),
        .wr_data(post_out_data),
        .rd_en  (issue_q),
        .rd_addr(issue_group_q),
        .rd_data(v_rd_data[b])
    );
  end

  dn_cinv_mac #(
      .NANT (NANT),
      .TERMS(TERMS)
  ) u_mac (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (issue_q),
      .in_first      (issue_first_q),
      .in_last       (issue_left_q == 1),
      .in_kill       (issue_kill),
      .in_word_v     (word_v_q),
      .in_scalar_v   (scalar_v_q),
      .in_lane       (lane_q),
      .in_conj_word  (conj_word_q),
      .in_conj_scalar(conj_scalar_q),
      .in_own        (own_q),
      .in_neg        (neg_q),
      .in_init_x     (init_x_q),
      .l_data        (l_rd_data),
      .v_data        (v_rd_data),
      .x_col         (x_col),
      .acc_re        (acc_re),
      .acc_im        (acc_im),
      .acc_final     (acc_final)
  );

  // Take the pivot and raise it to the floor
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pivot_raw_valid_q <= 1'b0;
      pivot_valid_q <= 1'b0;
    end else begin
      pivot_raw_valid_q <= state_q == CS_CHOL_SUM && acc_final;
      pivot_valid_q <= pivot_raw_valid_q;
    end
  end

  assign floor_wide = ACC_W'(floor_q);

  always_ff @(posedge clk) begin
    pivot_raw_q <= acc_re[step_q];
    pivot_q <= (pivot_raw_q < floor_wide) ? floor_q : PIVOT_W'(pivot_raw_q);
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

  // Group flags and exponents
  always_ff @(posedge clk) begin
    if (state_q == CS_IDLE) begin
      floored_q  <= 1'b0;
      clamped_q  <= 1'b0;
      vexp_max_q <= -8'sd128;
    end else begin
      if (pivot_raw_valid_q && pivot_raw_q < floor_wide) begin
        floored_q <= 1'b1;
      end
      if (post_out_valid && post_out_mode == POST_TRI && post_out_clamp) begin
        clamped_q <= 1'b1;
      end
      if (rsqrt_valid) begin
        rsqrt_y_q[step_q] <= rsqrt_y;
        rsqrt_e_q[step_q] <= rsqrt_e;
        if (int'(bit_length(64'(rsqrt_y))) - int'(rsqrt_e) > int'(vexp_max_q)) begin
          vexp_max_q <= 8'(int'(bit_length(64'(rsqrt_y))) - int'(rsqrt_e));
        end
      end
    end
  end

  // Shift of Q from the largest diagonal entry, whose bit length is that of the OR of all
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      diag_or_valid_q <= 1'b0;
    end else begin
      diag_or_valid_q <= state_q == CS_QD_SUM && acc_final;
    end
  end

  always_ff @(posedge clk) begin
    logic [ACC_W-1:0] merged;
    merged = '0;
    for (int i = 0; i < NANT; i++) begin
      merged = merged | acc_re[i];
    end
    diag_or_q <= merged;
    if (diag_or_valid_q) begin
      sq_q <= 8'(int'(bit_length(64'(diag_or_q))) - 23);
    end
  end

  // Lane scaling for each kind of sweep
  always_comb begin
    post_go = 1'b0;
    post_mode = POST_CHOL;
    post_tag = step_q;
    post_pre_shift = 7'(int'(rsqrt_e) + 10);
    post_pre_width = 5'd26;
    post_scale = rsqrt_y;
    post_shift = 7'd25;
    post_diag_shift = 7'(35 - int'(rsqrt_e));
    post_diag_value = PRE_W'(rsqrt_pm);
    post_negate = 1'b0;
    post_diag_en = 1'b1;
    for (int i = 0; i < NANT; i++) begin
      post_keep[i] = i > int'(step_q);
    end
    unique case (state_q)
      CS_CHOL_POST: begin
        post_go = rsqrt_valid;
      end
      CS_TRI_SUM: begin
        post_go = acc_final;
        post_mode = POST_TRI;
        post_pre_shift = 7'(int'($signed(rsqrt_e_q[step_q])) + 9);
        post_pre_width = 5'd28;
        post_scale = rsqrt_y_q[step_q];
        post_shift = 7'd26;
        post_diag_shift = 7'(35 + int'($signed(rsqrt_e_q[step_q])) + int'(gv));
        post_diag_value = PRE_W'(1);
        post_negate = 1'b1;
        for (int i = 0; i < NANT; i++) begin
          post_keep[i] = i < int'(step_q);
        end
      end
      CS_QC_SUM, CS_QC_DRAIN: begin
        post_go = acc_final;
        post_mode = POST_QCOL;
        post_tag = qcol_final_q;
        post_pre_shift = 7'(sq_q);
        post_pre_width = 5'd24;
        post_diag_en = 1'b0;
        for (int i = 0; i < NANT; i++) begin
          post_keep[i] = i <= int'(qcol_final_q);
        end
      end
      default: ;
    endcase
  end

  dn_cinv_post #(
      .NANT(NANT)
  ) u_post (
      .clk       (clk),
      .rst_n     (rst_n),
      .go        (post_go),
      .mode      (post_mode),
      .tag       (post_tag),
      .pre_shift (post_pre_shift),
      .pre_width (post_pre_width),
      .scale     (post_scale),
      .post_shift(post_shift),
      .diag_shift(post_diag_shift),
      .diag_value(post_diag_value),
      .negate    (post_negate),
      .keep      (post_keep),
      .diag_en   (post_diag_en),
      .diag_lane (step_q),
      .acc_re    (acc_re),
      .acc_im    (acc_im),
      .q_valid   (post_q_valid),
      .q_col     (post_q_col),
      .q_data    (post_q_data),
      .out_valid (post_out_valid),
      .out_mode  (post_out_mode),
      .out_tag   (post_out_tag),
      .out_data  (post_out_data),
      .out_clamp (post_out_clamp)
  );

  // Inverse columns and the group result
  assign q_wr_en   = post_q_valid;
  assign q_wr_col  = post_q_col;
  assign q_wr_data = post_q_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      q_done <= 1'b0;
    end else begin
      q_done <= post_q_valid && int'(post_q_col) == NANT - 1;
    end
  end

  assign q_qexp = QEXP_W'(2 * int'(gv) + int'(sq_q) + 22 - int'(csh_q));
  assign q_singular = floored_q || clamped_q;

endmodule
