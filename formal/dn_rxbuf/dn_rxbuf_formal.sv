// Symbol buffer formal harness

module dn_rxbuf_formal
  import dn_pkg::*;
#(
    parameter int LEAVE_BOUND = 5,
    parameter int BUDGET = 2,
    parameter bit CHECK_ORDER = 1,
    parameter bit CHECK_BOUND = 1
) (
    input logic clk,
    input logic rst_n,
    input logic smp_valid,
    input logic smp_last,
    input logic smp_known,
    input logic smp_epoch_ok,
    input logic [1:0][1:0] bank_state,
    input logic [1:0] bank_match,
    input logic [1:0] bank_expired,
    input logic re_ready
);

  // One antenna and one PRB keep the buffer at 12 REs of one beat each
  localparam int NANT = 1;
  localparam int NRB_MAX = 1;
  localparam int DEPTH = NRB_MAX * SC_PER_PRB;
  localparam int SEQ_W = 6;
  localparam int TIME_W = 8;
  localparam int TRACK = 16;
  localparam int TRACK_W = $clog2(TRACK);
  localparam logic [SLOT_W-1:0] SLOT = 8'd5;
  localparam logic [EPOCH_W-1:0] EPOCH = 4'd3;

  dn_cfg_if cfg_bus ();
  dn_stat_if stat_bus ();
  dn_deadline_if deadline_bus ();
  dn_abort_if abort_bus ();
  dn_re_if #(.NANT(NANT)) re_bus ();
  dn_bank_if #(
      .NANT(2),
      .NLAYER(2),
      .EQ_ANT_PER_CYCLE(2)
  ) bank_bus ();

  logic s_tready;
  logic [AXIS_IN_W-1:0] s_tdata;
  dn_smp_user_t s_user;
  logic [SEQ_W-1:0] in_seq_q;

  // Drive one known slot with one allocation over the only PRB
  always_comb begin
    cfg_bus.active = '0;
    cfg_bus.active.nrb = PRB_W'(NRB_MAX);
    cfg_bus.active.budget = BUDGET_W'(BUDGET);
    cfg_bus.active.alloc[0].enable = 1'b1;
    cfg_bus.active.alloc[0].prb_count = PRB_W'(1);
    cfg_bus.active.alloc[0].layers = LAYER_W'(1);
    cfg_bus.previous = '0;
    cfg_bus.active_drv = '0;
    cfg_bus.previous_drv = '0;
    cfg_bus.intake_lead = '0;
    cfg_bus.cur.valid = 1'b1;
    cfg_bus.cur.slot = SLOT;
    cfg_bus.cur.epoch = EPOCH;
    cfg_bus.prev = '0;
    cfg_bus.boundary = 1'b0;
    abort_bus.start = 1'b0;
    abort_bus.gen = 1'b0;
    abort_bus.cur_aborted = 1'b0;
    abort_bus.prev_aborted = 1'b0;
    for (int b = 0; b < 2; b++) begin
      bank_bus.state[b] = bank_state[b];
      bank_bus.slot[b] = bank_match[b] ? SLOT : SLOT + 8'd1;
      bank_bus.epoch[b] = EPOCH;
      bank_bus.expired[b] = bank_expired[b];
    end
    re_bus.ready = re_ready;
  end

  // Number every RE in its data, tag it known or not, with the right epoch or not
  always_comb begin
    s_tdata = '0;
    s_tdata[SEQ_W-1:0] = in_seq_q;
    s_user = '0;
    s_user.slot = smp_known ? SLOT : SLOT + 8'd2;
    s_user.epoch = smp_epoch_ok ? EPOCH : EPOCH + 4'd1;
  end

  dn_rx #(
      .NANT(NANT),
      .NRB_MAX(NRB_MAX)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_smp_tvalid(smp_valid),
      .s_axis_smp_tready(s_tready),
      .s_axis_smp_tdata(s_tdata),
      .s_axis_smp_tlast(smp_last),
      .s_axis_smp_tuser(SMP_TUSER_W'(s_user)),
      .cfg_bus(cfg_bus.user),
      .bank_status(bank_bus.status),
      .re_bus(re_bus.rx),
      .deadline_bus(deadline_bus.rx),
      .stat_bus(stat_bus.rx),
      .abort_bus(abort_bus.rx)
  );

  // History registers
  logic started_q = 1'b0;
  logic [TIME_W-1:0] now_q;
  logic [TIME_W-1:0] sym_start_q;
  logic sym_first_q;
  logic [3:0] sym_res_q;
  logic [SEQ_W-1:0] out_seq_q;
  logic [TRACK-1:0][TIME_W-1:0] due_q;
  logic [TRACK_W-1:0] due_wr_q;
  logic [TRACK_W-1:0] due_rd_q;
  logic [TRACK_W:0] inflight_q;
  logic [TIME_W-1:0] wait_q;
  logic accept;
  logic leave;
  logic [TIME_W-1:0] due_in;
  logic oldest_due;

  assign accept = smp_valid && s_tready;
  assign leave = re_bus.valid && re_bus.ready && re_bus.re_last;
  assign due_in = (sym_first_q ? now_q : sym_start_q) + TIME_W'(BUDGET);
  assign oldest_due = (inflight_q != '0) && (now_q >= due_q[due_rd_q]);

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    if (!rst_n) begin
      now_q <= '0;
      sym_first_q <= 1'b1;
      sym_res_q <= '0;
      in_seq_q <= '0;
      out_seq_q <= '0;
      due_wr_q <= '0;
      due_rd_q <= '0;
      inflight_q <= '0;
      wait_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
      if (accept) begin
        in_seq_q <= in_seq_q + 1'b1;
        due_q[due_wr_q] <= due_in;
        due_wr_q <= due_wr_q + 1'b1;
        if (sym_first_q) begin
          sym_start_q <= now_q;
        end
        sym_first_q <= smp_last;
        sym_res_q   <= smp_last ? '0 : sym_res_q + 1'b1;
      end
      if (leave) begin
        out_seq_q <= out_seq_q + 1'b1;
        due_rd_q  <= due_rd_q + 1'b1;
      end
      inflight_q <= inflight_q + (TRACK_W + 1)'(accept) - (TRACK_W + 1)'(leave);
      // Count the cycles the oldest RE waits past its deadline with the output ready
      if (leave || !re_ready || !oldest_due) begin
        wait_q <= '0;
      end else begin
        wait_q <= wait_q + 1'b1;
      end
    end
  end

  // Start in reset and keep a symbol within the carrier
  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
    if (smp_valid && (sym_res_q == 4'(DEPTH - 1))) begin
      assume (smp_last);
    end
  end

  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      // Every RE is covered, so none is consumed
      assert (!stat_bus.ev_re_uncovered);

      // REs leave in arrival order, each once, and none leaves before it came. The buffer
      // holds DEPTH REs besides the one on the output.
      if (CHECK_ORDER) begin
        assert (!leave || (inflight_q != '0));
        assert (!leave || (re_bus.data[SEQ_W-1:0] == out_seq_q));
        assert (inflight_q <= (TRACK_W + 1)'(DEPTH + 1));
      end

      // The oldest RE leaves within the bound once past its deadline
      if (CHECK_BOUND) begin
        assert (wait_q <= TIME_W'(LEAVE_BOUND));
      end

      // Reachability
      cover (!s_tready);
      cover (leave && re_bus.flags[FLAG_LATE]);
      cover (leave && (re_bus.flags == '0) && (inflight_q == 5'd3));
    end
  end

endmodule
