// Covariance inverter core against the model

`include "../dn_model_dpi.svh"

module dn_cinv_bench
  import dn_pkg::*;
#(
    parameter int NANT = 8,
    parameter int CINV_MACS = 4,
    parameter int GROUPS = 40,
    parameter int GAP_MAX = 40,
    parameter int BURST = 24,
    parameter logic [31:0] SEED = 32'h0C0F_FEE1
) (
    input  logic clk,
    output logic done,
    output int   passed,
    output int   failed
);

  // The model returns more than the bench reads, and bench processes keep blocking temporaries
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off BLKSEQ */

  localparam int BEATS = cov_beats(NANT);
  localparam int COL_W = $clog2(NANT);
  localparam real KAPPA_LIMIT = 1.0e4;
  localparam int TOTAL = GROUPS + BURST;
  localparam int CONTEXTS = cinv_contexts(NANT, CINV_MACS);
  localparam int INTERVAL = cinv_interval(NANT, CINV_MACS);

  `include "../dn_bench_random.svh"

  typedef struct {
    int raw[544];
    logic [31:0] mask;
    logic [31:0] noise_var;
    logic [31:0] det_floor;
    int csh;
    int q[2048];
    int qexp;
    int singular;
    int x[2048];
    bit floored;
    string kind;
  } group_t;

  group_t groups[TOTAL];

  logic rst_n;
  logic start;
  dn_cov_hdr_t start_hdr;
  logic start_ready;
  logic rd_en;
  logic [$clog2(BEATS)-1:0] rd_beat;
  logic [AXIS_IN_W-1:0] rd_data;
  logic raw_done;
  logic q_wr_en;
  logic [COL_W-1:0] q_wr_col;
  logic [NANT-1:0][2*MANT_W-1:0] q_wr_data;
  logic q_done;
  logic signed [QEXP_W-1:0] q_qexp;
  logic q_singular;

  dn_cinv_core #(
      .NANT(NANT),
      .CINV_MACS(CINV_MACS)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start),
      .start_hdr  (start_hdr),
      .start_ready(start_ready),
      .rd_en      (rd_en),
      .rd_beat    (rd_beat),
      .rd_data    (rd_data),
      .raw_done   (raw_done),
      .q_wr_en    (q_wr_en),
      .q_wr_col   (q_wr_col),
      .q_wr_data  (q_wr_data),
      .q_done     (q_done),
      .q_qexp     (q_qexp),
      .q_singular (q_singular)
  );

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 40) $display("FAIL %s at %0t: %s", $sformatf("NANT=%0d", NANT), $time, what);
    end
  endtask

  function automatic int sext(input int value, input int width);
    return (value <<< (32 - width)) >>> (32 - width);
  endfunction

  // Hermitian positive semidefinite M = B B^H + boost I, scaled into 16 bits
  task automatic draw_matrix(input int rank, input int amplitude, input int boost,
                             output int m_re[32][32], output int m_im[32][32]);
    int b_re[32][32];
    int b_im[32][32];
    longint s_re;
    longint s_im;
    longint top;
    int shift;
    for (int i = 0; i < NANT; i++) begin
      for (int k = 0; k < rank; k++) begin
        b_re[i][k] = rand_range(-amplitude, amplitude);
        b_im[i][k] = rand_range(-amplitude, amplitude);
      end
    end
    top = 0;
    for (int i = 0; i < NANT; i++) begin
      for (int j = i; j < NANT; j++) begin
        s_re = 0;
        s_im = 0;
        for (int k = 0; k < rank; k++) begin
          s_re += longint'(b_re[i][k]) * b_re[j][k] + longint'(b_im[i][k]) * b_im[j][k];
          s_im += longint'(b_im[i][k]) * b_re[j][k] - longint'(b_re[i][k]) * b_im[j][k];
        end
        if (i == j) begin
          s_re += longint'(boost);
        end
        m_re[i][j] = int'(s_re);
        m_im[i][j] = int'(s_im);
        if (s_re > top) top = s_re;
        if (-s_re > top) top = -s_re;
        if (s_im > top) top = s_im;
        if (-s_im > top) top = -s_im;
      end
    end
    shift = 0;
    while ((top >>> shift) > 32767) shift++;
    for (int i = 0; i < NANT; i++) begin
      for (int j = i; j < NANT; j++) begin
        m_re[i][j] = m_re[i][j] >>> shift;
        m_im[i][j] = m_im[i][j] >>> shift;
      end
    end
  endtask

  // One group: random matrix, exponents, mask, load and floor, packed as on the wire
  task automatic draw_group(input int index, output group_t g);
    int m_re[32][32];
    int m_im[32][32];
    int dexp[32];
    int choice;
    int base;
    int entry;
    for (int w = 0; w < 544; w++) begin
      g.raw[w] = int'(rand32());
    end
    choice = rand_range(0, 99);
    base   = rand_range(-10, 8);
    for (int k = 0; k < NANT; k++) dexp[k] = base + rand_range(-1, 1);
    g.mask = (rand_range(0, 9) < 7) ? 32'hFFFF_FFFF : rand32() | rand32();
    g.noise_var = (rand_range(0, 3) == 0) ? 32'd0 : rand32() >> rand_range(4, 31);
    g.det_floor = (rand_range(0, 9) < 7) ? 32'(FLOOR_RESET) : 32'(rand_range(1, 2 ** 20));
    if (index == 0) begin
      g.kind = "identity-like";
      draw_matrix(1, 0, 30000, m_re, m_im);
      g.mask = '1;
    end else if (index == 1) begin
      g.kind = "all masked";
      draw_matrix(NANT, 20, 8000, m_re, m_im);
      g.mask = '0;
    end else if (index == 2 || choice < 12) begin
      g.kind = "rank deficient";
      draw_matrix(rand_range(1, NANT / 2), 40, 0, m_re, m_im);
      g.noise_var = 0;
    end else if (choice < 17) begin
      g.kind = "zero";
      draw_matrix(1, 0, 0, m_re, m_im);
      g.noise_var = (rand_range(0, 1) == 0) ? 0 : rand32() >> 20;
    end else if (index == 3 || choice < 25) begin
      // M = B B^H with B lower bidiagonal, so that the entries of L^-1 grow away from the diagonal
      int coupling_re;
      int coupling_im;
      g.kind = "correlated chain";
      draw_matrix(1, 0, 0, m_re, m_im);
      coupling_re = rand_range(60, 100);
      coupling_im = rand_range(-40, 40);
      for (int i = 0; i < NANT; i++) begin
        m_re[i][i] = 2500 + ((i > 0) ? coupling_re * coupling_re + coupling_im * coupling_im : 0);
        if (i + 1 < NANT) begin
          m_re[i][i+1] = 50 * coupling_re;
          m_im[i][i+1] = -50 * coupling_im;
        end
      end
      g.noise_var = 0;
      g.det_floor = 32'(FLOOR_RESET);
      for (int k = 0; k < NANT; k++) dexp[k] = base;
      g.mask = '1;
    end else if (choice < 35) begin
      g.kind = "wide exponents";
      draw_matrix(NANT, 30, rand_range(0, 20000), m_re, m_im);
      for (int k = 0; k < NANT; k++) dexp[k] = rand_range(-16, 15);
    end else begin
      g.kind = "well conditioned";
      draw_matrix(NANT, 30, rand_range(2000, 40000), m_re, m_im);
    end

    // Header beat, exponent in the low five bits of each 16-bit field
    for (int k = 0; k < NANT; k++) begin
      logic [31:0] word;
      word = g.raw[k/2];
      word[16*(k%2)+:5] = 5'(dexp[k]);
      g.raw[k/2] = int'(word);
    end

    // Upper triangle row-major, diagonal imaginary parts left random
    entry = 0;
    for (int i = 0; i < NANT; i++) begin
      for (int j = i; j < NANT; j++) begin
        logic [31:0] word;
        word = g.raw[BEAT_LANES+entry];
        word[15:0] = 16'(m_re[i][j]);
        if (i != j) word[31:16] = 16'(m_im[i][j]);
        g.raw[BEAT_LANES+entry] = int'(word);
        entry++;
      end
    end

    dn_c_cov_invert(NANT, g.mask, g.noise_var, g.det_floor, g.raw, g.csh, g.q, g.qexp, g.singular);
    begin
      int l[2048];
      int v[2048];
      int y[32];
      int e[32];
      longint pivot[32];
      int gv;
      int sq;
      dn_c_cov_detail(NANT, g.mask, g.noise_var, g.det_floor, g.raw, g.x, l, y, e, pivot, gv, v,
                      sq);
      g.floored = 1'b0;
      for (int j = 0; j < NANT; j++) begin
        if (pivot[j] == longint'(g.det_floor) <<< 21) g.floored = 1'b1;
      end
    end
  endtask

  // Stimulus: groups back to back and with gaps
  int started;
  int out_head = 0;
  int gap;

  initial begin
    passed = 0;
    failed = 0;
    done = 1'b0;
    rst_n = 1'b0;
    start = 1'b0;
    start_hdr = '0;
    started = 0;
    for (int g = 0; g < TOTAL; g++) begin
      draw_group(g, groups[g]);
    end
    $display("dn_cinv NANT=%0d CINV_MACS=%0d: %0d groups drawn, the last %0d back to back", NANT,
             CINV_MACS, TOTAL, BURST);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    for (int g = 0; g < TOTAL; g++) begin
      // Start back to back, after a gap, or alone once every earlier group is done
      gap = (rand_range(0, 2) == 0 && g < GROUPS) ? rand_range(1, GAP_MAX) : 0;
      repeat (gap) @(negedge clk);
      if (rand_range(0, 3) == 0 && g < GROUPS) begin
        while (out_head < g) @(negedge clk);
        repeat (rand_range(0, 3)) @(negedge clk);
      end
      start = 1'b1;
      start_hdr = '0;
      start_hdr.csh = CSH_W'(groups[g].csh);
      start_hdr.ant_mask = groups[g].mask;
      start_hdr.noise_var = groups[g].noise_var;
      start_hdr.det_floor = FLOOR_W'(groups[g].det_floor);
      start_hdr.cov_pos = GIDX_W'(g);
      while (!start_ready) @(negedge clk);
      @(negedge clk);
      start = 1'b0;
      started++;
    end
  end

  // Covariance store: the oldest group whose reads are not done
  int raw_head;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      raw_head <= 0;
    end else begin
      if (rd_en) begin
        for (int lane = 0; lane < BEAT_LANES; lane++) begin
          rd_data[32*lane+:32] <= 32'(groups[raw_head].raw[BEAT_LANES*int'(rd_beat)+lane]);
        end
      end else begin
        rd_data <= 'x;
      end
      if (raw_done) begin
        raw_head <= raw_head + 1;
      end
    end
  end

  // Rate of the back-to-back groups, once every context holds one of them
  int cycle = 0;
  int done_cycle[TOTAL];

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  task automatic burst_rate();
    int  first;
    int  widest;
    real mean;
    first  = GROUPS + CONTEXTS - 1;
    widest = 0;
    for (int g = first + 1; g < TOTAL; g++) begin
      if (done_cycle[g] - done_cycle[g-1] > widest) widest = done_cycle[g] - done_cycle[g-1];
    end
    mean = real'(done_cycle[TOTAL-1] - done_cycle[first]) / real'(TOTAL - 1 - first);
    $display(
        "dn_cinv NANT=%0d: back to back, a group every %0.1f cycles on average, %0d at most, cinv_interval %0d",
        NANT, mean, widest, INTERVAL);
    check(BURST > CONTEXTS, "too few back-to-back groups to time");
    check(mean <= real'(INTERVAL), $sformatf(
          "back-to-back groups every %0.1f cycles, cinv_interval %0d", mean, INTERVAL));
  endtask

  // Compare each column, then the exponent, the flag and the residual of the group
  int next_col = 0;
  int q_rtl[32][32][2];
  int residual_checked = 0;
  int flagged = 0;
  int clamp_only = 0;

  always @(posedge clk) begin
    if (rst_n && q_wr_en) begin
      check(int'(q_wr_col) == next_col, $sformatf(
            "group %0d column %0d written, %0d expected", out_head, q_wr_col, next_col));
      for (int i = 0; i <= int'(q_wr_col); i++) begin
        int re;
        int im;
        int j;
        j = int'(q_wr_col);
        re = sext(int'(q_wr_data[i][23:0]), 24);
        im = sext(int'(q_wr_data[i][47:24]), 24);
        q_rtl[i][j][0] = re;
        q_rtl[i][j][1] = im;
        check(re == groups[out_head].q[2*(32*i+j)] && im == groups[out_head].q[2*(32*i+j)+1],
              $sformatf(
              "group %0d (%s) Qm[%0d][%0d] = (%0d, %0d), model (%0d, %0d)",
              out_head,
              groups[out_head].kind,
              i,
              j,
              re,
              im,
              groups[out_head].q[2*(32*i+j)],
              groups[out_head].q[2*(32*i+j)+1]
              ));
      end
      next_col = int'(q_wr_col) + 1;
    end
    if (rst_n && q_done) begin
      check(next_col == NANT, $sformatf("group %0d done after %0d columns", out_head, next_col));
      check(int'(q_qexp) == groups[out_head].qexp, $sformatf(
            "group %0d qexp %0d, model %0d", out_head, q_qexp, groups[out_head].qexp));
      check(int'(q_singular) == groups[out_head].singular, $sformatf(
            "group %0d (%s) singular %0d, model %0d",
            out_head,
            groups[out_head].kind,
            q_singular,
            groups[out_head].singular
            ));
      residual(out_head);
      if (q_singular) flagged++;
      if (groups[out_head].singular != 0 && !groups[out_head].floored) clamp_only++;
      out_head++;
      next_col = 0;
      done_cycle[out_head] = cycle;
      if (out_head % 10 == 0 || out_head == TOTAL) begin
        $display("dn_cinv NANT=%0d: %0d of %0d groups done at %0t", NANT, out_head, TOTAL, $time);
      end
      if (out_head == TOTAL) begin
        burst_rate();
        $display("dn_cinv NANT=%0d: %0d groups flagged near-singular, %0d by a clamp alone", NANT,
                 flagged, clamp_only);
        $display("dn_cinv NANT=%0d: residual checked on %0d groups", NANT, residual_checked);
        done <= 1'b1;
      end
    end
  end

  // Bound monitor: every entry of Xd Qd - I within kappa 2^-14 for an unflagged group
  real xd[32][32][2];
  real qd[32][32][2];

  function automatic real norm_estimate(input bit invert);
    real v[32][2];
    real w[32][2];
    real lambda;
    real scale;
    real l[32][32][2];
    lambda = 0.0;
    for (int i = 0; i < NANT; i++) begin
      v[i][0] = 1.0 + 0.01 * i;
      v[i][1] = 0.02 * i;
    end
    if (invert) begin
      // Cholesky factor of a for solves
      for (int j = 0; j < NANT; j++) begin
        real d;
        d = xd[j][j][0];
        for (int k = 0; k < j; k++) d -= l[j][k][0] * l[j][k][0] + l[j][k][1] * l[j][k][1];
        if (d <= 0.0) return -1.0;
        l[j][j][0] = $sqrt(d);
        l[j][j][1] = 0.0;
        for (int i = j + 1; i < NANT; i++) begin
          real sr;
          real si;
          sr = xd[i][j][0];
          si = xd[i][j][1];
          for (int k = 0; k < j; k++) begin
            sr -= l[i][k][0] * l[j][k][0] + l[i][k][1] * l[j][k][1];
            si -= l[i][k][1] * l[j][k][0] - l[i][k][0] * l[j][k][1];
          end
          l[i][j][0] = sr / l[j][j][0];
          l[i][j][1] = si / l[j][j][0];
        end
      end
    end
    for (int iteration = 0; iteration < 200; iteration++) begin
      if (invert) begin
        // Solve L z = v, then L^H w = z
        for (int i = 0; i < NANT; i++) begin
          real sr;
          real si;
          sr = v[i][0];
          si = v[i][1];
          for (int k = 0; k < i; k++) begin
            sr -= l[i][k][0] * w[k][0] - l[i][k][1] * w[k][1];
            si -= l[i][k][0] * w[k][1] + l[i][k][1] * w[k][0];
          end
          w[i][0] = sr / l[i][i][0];
          w[i][1] = si / l[i][i][0];
        end
        for (int i = NANT - 1; i >= 0; i--) begin
          real sr;
          real si;
          sr = w[i][0];
          si = w[i][1];
          for (int k = i + 1; k < NANT; k++) begin
            sr -= l[k][i][0] * w[k][0] + l[k][i][1] * w[k][1];
            si -= l[k][i][0] * w[k][1] - l[k][i][1] * w[k][0];
          end
          w[i][0] = sr / l[i][i][0];
          w[i][1] = si / l[i][i][0];
        end
      end else begin
        for (int i = 0; i < NANT; i++) begin
          w[i][0] = 0.0;
          w[i][1] = 0.0;
          for (int k = 0; k < NANT; k++) begin
            w[i][0] += xd[i][k][0] * v[k][0] - xd[i][k][1] * v[k][1];
            w[i][1] += xd[i][k][0] * v[k][1] + xd[i][k][1] * v[k][0];
          end
        end
      end
      scale = 0.0;
      for (int i = 0; i < NANT; i++) scale += w[i][0] * w[i][0] + w[i][1] * w[i][1];
      scale = $sqrt(scale);
      if (scale == 0.0) return 0.0;
      lambda = scale;
      for (int i = 0; i < NANT; i++) begin
        v[i][0] = w[i][0] / scale;
        v[i][1] = w[i][1] / scale;
      end
    end
    return lambda;
  endfunction

  task automatic residual(input int index);
    real kappa;
    real largest;
    real worst;
    real unit;
    real upper_norm;
    real inverse_norm;
    unit = 1.0;
    for (int p = 0; p < int'(q_qexp) + groups[index].csh; p++) unit = unit * 2.0;
    for (int p = 0; p > int'(q_qexp) + groups[index].csh; p--) unit = unit / 2.0;
    for (int i = 0; i < NANT; i++) begin
      for (int j = 0; j < NANT; j++) begin
        xd[i][j][0] = real'(groups[index].x[2*(32*i+j)]);
        xd[i][j][1] = real'(groups[index].x[2*(32*i+j)+1]);
        if (i <= j) begin
          qd[i][j][0] = real'(q_rtl[i][j][0]) * unit;
          qd[i][j][1] = real'(q_rtl[i][j][1]) * unit;
        end else begin
          qd[i][j][0] = real'(q_rtl[j][i][0]) * unit;
          qd[i][j][1] = -real'(q_rtl[j][i][1]) * unit;
        end
      end
    end
    if (q_singular) return;
    upper_norm   = norm_estimate(1'b0);
    inverse_norm = norm_estimate(1'b1);
    if (inverse_norm <= 0.0) return;
    kappa = upper_norm * inverse_norm;
    if (kappa > KAPPA_LIMIT) return;
    worst = 0.0;
    for (int i = 0; i < NANT; i++) begin
      for (int j = 0; j < NANT; j++) begin
        real re;
        real im;
        re = (i == j) ? -1.0 : 0.0;
        im = 0.0;
        for (int k = 0; k < NANT; k++) begin
          re += xd[i][k][0] * qd[k][j][0] - xd[i][k][1] * qd[k][j][1];
          im += xd[i][k][0] * qd[k][j][1] + xd[i][k][1] * qd[k][j][0];
        end
        largest = $sqrt(re * re + im * im);
        if (largest > worst) worst = largest;
      end
    end
    residual_checked++;
    check(worst <= kappa * 2.0 ** -14, $sformatf(
          "group %0d (%s) residual %g above kappa 2^-14 = %g (kappa %g)",
          index,
          groups[index].kind,
          worst,
          kappa * 2.0 ** -14,
          kappa
          ));
  endtask

  /* verilator lint_on BLKSEQ */
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
