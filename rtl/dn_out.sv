// Output stream, counters and interrupt

module dn_out
  import dn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    dn_eqo_if.out eqo_bus,

    output logic                   m_axis_eq_tvalid,
    input  logic                   m_axis_eq_tready,
    output logic [ AXIS_OUT_W-1:0] m_axis_eq_tdata,
    output logic                   m_axis_eq_tlast,
    output logic [OUT_TUSER_W-1:0] m_axis_eq_tuser,

    dn_stat_if.out stat_bus,
    dn_abort_if.out abort_bus,
    output logic irq
);

  localparam int BEAT_W = 1 + OUT_TUSER_W + AXIS_OUT_W;
  localparam logic [CTR_W-1:0] CTR_MAX = '1;
  localparam int LEFT_W = abort_bus.HELD_W + 1;

  // Flags that zero an RE
  localparam logic [FLAG_W-1:0] ZERO_FLAGS = FLAG_W'((1 << FLAG_EST_MISSING)
      | (1 << FLAG_EPOCH_MISMATCH) | (1 << FLAG_LATE) | (1 << FLAG_UNKNOWN_SLOT)
      | (1 << FLAG_ABORTED) | (1 << FLAG_TRUNCATED) | (1 << FLAG_COV_MISSING));

  // Hold beats in the output and skid registers
  logic out_valid_q;
  logic irq_q;
  logic skid_valid_q;
  logic [BEAT_W-1:0] skid_q;
  logic [BEAT_W-1:0] in_beat;
  logic in_fire;
  logic out_fire;
  // Only the flags of an output beat are counted
  /* verilator lint_off UNUSEDSIGNAL */
  dn_out_user_t out_user;
  /* verilator lint_on UNUSEDSIGNAL */

  assign eqo_bus.ready = rst_n && !skid_valid_q;
  assign in_beat = {eqo_bus.last, eqo_bus.user, eqo_bus.data};
  assign in_fire = eqo_bus.valid && eqo_bus.ready;
  assign out_fire = m_axis_eq_tvalid && m_axis_eq_tready;

  // Gate the valid with the reset, so no beat is offered in the first reset cycle either
  assign m_axis_eq_tvalid = out_valid_q && rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
    end else if (!out_valid_q || m_axis_eq_tready) begin
      out_valid_q <= skid_valid_q || in_fire;
      skid_valid_q <= 1'b0;
    end else if (in_fire) begin
      skid_valid_q <= 1'b1;
    end
  end

  // Load the data registers without reset
  always_ff @(posedge clk) begin
    if (!out_valid_q || m_axis_eq_tready) begin
      if (skid_valid_q) begin
        {m_axis_eq_tlast, m_axis_eq_tuser, m_axis_eq_tdata} <= skid_q;
      end else if (in_fire) begin
        {m_axis_eq_tlast, m_axis_eq_tuser, m_axis_eq_tdata} <= in_beat;
      end
    end else if (in_fire) begin
      skid_q <= in_beat;
    end
  end

  assign out_user = dn_out_user_t'(m_axis_eq_tuser);

  // Follow the abort until the REs that were in the data path at its start have left.
  // The symbol buffer reports first, then the REs still in the equalizer and here are counted
  // down at the output, which they reach before any later RE.
  typedef enum logic [1:0] {
    TRACK_IDLE,
    TRACK_RX,
    TRACK_OUT
  } track_e;

  track_e track_q;
  logic [LEFT_W-1:0] left_q;
  logic [LEFT_W-1:0] out_held;
  logic abort_done;

  assign out_held = LEFT_W'(out_valid_q) + LEFT_W'(skid_valid_q);
  assign abort_done = (track_q == TRACK_OUT) && (left_q == '0);
  assign abort_bus.done = abort_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      track_q <= TRACK_IDLE;
      left_q  <= '0;
    end else begin
      unique case (track_q)
        TRACK_IDLE: begin
          if (abort_bus.start) begin
            track_q <= TRACK_RX;
          end
        end
        TRACK_RX: begin
          if (!abort_bus.rx_old) begin
            track_q <= TRACK_OUT;
            left_q  <= LEFT_W'(abort_bus.eq_held) + out_held - LEFT_W'(out_fire);
          end
        end
        TRACK_OUT: begin
          if (left_q == '0) begin
            track_q <= TRACK_IDLE;
          end else if (out_fire) begin
            left_q <= left_q - 1'b1;
          end
        end
        default: track_q <= TRACK_IDLE;
      endcase
    end
  end

  // Collect counter increments
  dn_ctr_inc_t inc;
  dn_ctr_inc_t inc_q;
  logic clear_q;

  always_comb begin
    inc = '0;
    inc[CTR_RE_OUT] = CTR_INC_W'(out_fire);
    inc[CTR_RE_UNCOVERED] = CTR_INC_W'(stat_bus.ev_re_uncovered);
    inc[CTR_RE_LATE] = CTR_INC_W'(out_fire && out_user.flags[FLAG_LATE]);
    inc[CTR_RE_EPOCH] = CTR_INC_W'(out_fire && out_user.flags[FLAG_EPOCH_MISMATCH]);
    inc[CTR_RE_UNKNOWN] = CTR_INC_W'(out_fire && out_user.flags[FLAG_UNKNOWN_SLOT]);
    inc[CTR_RE_MISSING] = CTR_INC_W'(out_fire && out_user.flags[FLAG_EST_MISSING]);
    inc[CTR_GRAN_ACCEPTED] = CTR_INC_W'(stat_bus.ev_gran_accepted);
    inc[CTR_GRAN_OLD] = CTR_INC_W'(stat_bus.ev_gran_old);
    inc[CTR_GRAN_ORDER] = CTR_INC_W'(stat_bus.ev_gran_order);
    inc[CTR_GRAN_MISSING] = stat_bus.ev_gran_missing;
    inc[CTR_GRAN_EPOCH] = CTR_INC_W'(stat_bus.ev_gran_epoch);
    inc[CTR_GRAN_SINGULAR] = CTR_INC_W'(stat_bus.ev_gran_singular);
    inc[CTR_SHADOW_LOCKED] = CTR_INC_W'(stat_bus.ev_shadow_locked);
    inc[CTR_COMMIT_APPLIED] = CTR_INC_W'(stat_bus.ev_commit_applied);
    inc[CTR_COMMIT_REJECTED] = CTR_INC_W'(stat_bus.ev_commit_rejected);
    inc[CTR_BANK_EXPIRED] = CTR_INC_W'(stat_bus.ev_bank_expired);
    inc[CTR_RE_EQUALIZED] = CTR_INC_W'(out_fire && ((out_user.flags & ZERO_FLAGS) == '0));
    inc[CTR_RE_ABORTED] = CTR_INC_W'(out_fire && out_user.flags[FLAG_ABORTED]);
    inc[CTR_GRAN_ABORTED] = CTR_INC_W'(stat_bus.ev_gran_aborted);
    inc[CTR_ABORT_DONE] = CTR_INC_W'(abort_done);
    inc[CTR_RE_TRUNCATED] = CTR_INC_W'(out_fire && out_user.flags[FLAG_TRUNCATED]);
    inc[CTR_COV_ACCEPTED] = CTR_INC_W'(stat_bus.ev_cov_accepted);
    inc[CTR_COV_DROPPED] = CTR_INC_W'(stat_bus.ev_cov_dropped);
    inc[CTR_COV_MISSING] = stat_bus.ev_cov_missing;
    inc[CTR_RE_COV_MISSING] = CTR_INC_W'(out_fire && out_user.flags[FLAG_COV_MISSING]);
  end

  // Register the increments first, so an event in the cycle of a clear is counted after it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inc_q   <= '0;
      clear_q <= 1'b0;
    end else begin
      inc_q   <= inc;
      clear_q <= stat_bus.ctr_clear;
    end
  end

  // Add and saturate
  for (genvar i = 0; i < NCTR; i++) begin : g_ctr
    logic [CTR_W:0] sum;
    assign sum = {1'b0, stat_bus.ctr[i]} + (CTR_W + 1)'(inc_q[i]);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        stat_bus.ctr[i] <= '0;
      end else if (clear_q) begin
        stat_bus.ctr[i] <= CTR_W'(inc_q[i]);
      end else begin
        stat_bus.ctr[i] <= sum[CTR_W] ? CTR_MAX : sum[CTR_W-1:0];
      end
    end
  end

  // Collect interrupt events
  logic [IRQ_W-1:0] irq_set;

  always_comb begin
    irq_set = '0;
    irq_set[IRQ_COMMIT_APPLIED] = stat_bus.ev_commit_applied;
    irq_set[IRQ_COMMIT_REJECTED] = stat_bus.ev_commit_rejected;
    irq_set[IRQ_LATE] = out_fire && out_user.flags[FLAG_LATE];
    irq_set[IRQ_NEAR_SINGULAR] = stat_bus.ev_gran_singular;
    irq_set[IRQ_EST_ERROR] = stat_bus.ev_gran_old || stat_bus.ev_gran_order
        || (stat_bus.ev_gran_missing != '0) || stat_bus.ev_gran_epoch
        || stat_bus.ev_cov_dropped || (stat_bus.ev_cov_missing != '0);
    irq_set[IRQ_EPOCH_MISMATCH] = out_fire && out_user.flags[FLAG_EPOCH_MISMATCH];
    irq_set[IRQ_SHADOW_LOCKED] = stat_bus.ev_shadow_locked;
    irq_set[IRQ_UNKNOWN_SLOT] = out_fire && out_user.flags[FLAG_UNKNOWN_SLOT];
    irq_set[IRQ_ABORT_DONE] = abort_done;
  end

  // A set wins over a clear of the same bit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stat_bus.irq_status <= '0;
      irq_q <= 1'b0;
    end else begin
      stat_bus.irq_status <= (stat_bus.irq_status & ~stat_bus.irq_clear) | irq_set;
      irq_q <= |(stat_bus.irq_status & stat_bus.irq_enable);
    end
  end

  assign irq = irq_q && rst_n;

endmodule
