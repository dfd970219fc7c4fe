// Top-level testbench package

// Waived: constructor arguments share the names of the members they set,
// lint does not follow class members used through handles or signals driven
// through virtual interfaces, and int values widen into longint tallies.
// verilator lint_off VARHIDDEN
// verilator lint_off UNUSEDSIGNAL
// verilator lint_off UNDRIVEN
// verilator lint_off WIDTHEXPAND

package tb_pkg;
  import dn_pkg::*;

  // Reference arithmetic
  import "DPI-C" function void dn_c_granule(
    input int nant,
    input int nlayer,
    input int layers,
    input int unsigned mask,
    input int unsigned noise_var,
    input int unsigned det_floor,
    input int h[512],
    output int hexp,
    output int a24[128],
    output int aexp,
    output int sigma_m,
    output int inv_blk[128],
    output int inv_bexp[16],
    output int w[512],
    output int wexp[8],
    output int sinr[8],
    output int flags
  );
  import "DPI-C" function void dn_c_cov_invert(
    input int nant,
    input int unsigned mask,
    input int unsigned noise_var,
    input int unsigned det_floor,
    input int raw[544],
    output int csh,
    output int q[2048],
    output int qexp,
    output int singular
  );
  import "DPI-C" function void dn_c_granule_irc(
    input int nant,
    input int nlayer,
    input int layers,
    input int unsigned mask,
    input int unsigned det_floor,
    input int h[512],
    input int q[2048],
    input int qexp,
    input int cov_singular,
    input int cov_missing,
    output int hexp,
    output int bm[512],
    output int sb,
    output int uexp,
    output int a24[128],
    output int aexp,
    output int one_m,
    output int inv_blk[128],
    output int inv_bexp[16],
    output int w[512],
    output int wexp[8],
    output int sinr[8],
    output int flags
  );
  import "DPI-C" function void dn_c_equalize(
    input int nant,
    input int layers,
    input int w[512],
    input int wexp[8],
    input int out_shift,
    input int y[64],
    output int out[16]
  );

  // Double-precision MMSE
  import "DPI-C" function int unsigned dn_d_granule(
    input int nant,
    input int nlayer,
    input int layers,
    input int unsigned ant_mask,
    input int unsigned noise_var,
    input int h[512],
    output real w[512],
    output real beta[8],
    output real sinr[8]
  );
  import "DPI-C" function void dn_d_equalize(
    input int nant,
    input int layers,
    input real w[512],
    input int y[64],
    output real out[16]
  );

  // Truncated RE flag and counter of the interface. They are named apart from dn_pkg, which
  // tb_top imports as well, so that a dn_pkg that defines its own names still elaborates.
  localparam int TB_FLAG_TRUNCATED = 6;
  localparam int TB_CTR_RE_TRUNCATED = 20;
  localparam int TB_NCTR = 25;

  // Covariance entries and COV_MISSING, named apart from dn_pkg in the same way
  localparam int TB_FLAG_COV_MISSING = 7;
  localparam int TB_CTR_COV_ACCEPTED = 21;
  localparam int TB_CTR_COV_DROPPED = 22;
  localparam int TB_CTR_COV_MISSING = 23;
  localparam int TB_CTR_RE_COV_MISSING = 24;

  // Transaction model
  localparam int DN_M_EARLY = 1;
  localparam int DN_M_ERROR = 2;
  localparam int DN_M_OUT_NONE = 0;
  localparam int DN_M_OUT_EXACT = 1;
  localparam int DN_M_OUT_EITHER = 3;

  import "DPI-C" function int dn_m_init(
    input int nant,
    input int nlayer,
    input int nrb_max
  );
  import "DPI-C" function void dn_m_reset();
  import "DPI-C" function void dn_m_set_build(
    input int eq_ant_per_cycle,
    input int gram_macs,
    input int filt_macs,
    input int inv_ii
  );
  import "DPI-C" function void dn_m_set_irc_timing(
    input int cinv_latency,
    input int cinv_follow,
    input int cinv_interval,
    input int cinv_contexts,
    input int wht_latency,
    input int wht_interval
  );
  import "DPI-C" function void dn_m_set_latency(input int weight_latency);
  import "DPI-C" function void dn_m_strobe(
    input longint cycle,
    input int sym_index,
    input int slot_num
  );
  import "DPI-C" function int dn_m_active_epoch(input longint cycle);
  import "DPI-C" function int dn_m_axil_write(
    input longint cycle,
    input int addr,
    input int data,
    input int strb
  );
  import "DPI-C" function int dn_m_axil_read(
    input longint cycle,
    input int addr,
    output int data,
    output int known
  );
  import "DPI-C" function int dn_m_est_beat(
    input longint cycle,
    input int tdata[16],
    input int tlast,
    input int tuser
  );
  import "DPI-C" function int dn_m_smp_beat(
    input longint cycle,
    input int tdata[16],
    input int tlast,
    input int tuser
  );
  import "DPI-C" function int dn_m_out_next(
    input longint cycle,
    output int tdata[8],
    output int tlast,
    output int tuser[5],
    output int tuser_known[5]
  );
  import "DPI-C" function int dn_m_out_resolve(
    input int flags,
    output int tdata[8],
    output int tlast,
    output int tuser[5],
    output int tuser_known[5]
  );
  import "DPI-C" function int dn_m_out_pending();
  import "DPI-C" function void dn_m_smp_stall(input longint cycle);
  import "DPI-C" function longint dn_m_estimate();
  import "DPI-C" function longint dn_m_estimate_whole(
    input int layers,
    input int gran_code,
    input int nrb
  );
  import "DPI-C" function int dn_m_commit_result(
    output int code,
    output int alloc
  );
  import "DPI-C" function void dn_m_abort_done(input longint cycle);
  import "DPI-C" function void dn_m_settle(input longint cycle);
  import "DPI-C" function int dn_m_counter(
    input  int index,
    output int known
  );
  import "DPI-C" function int dn_m_irq_status(output int known);
  import "DPI-C" function int dn_m_errors();
  import "DPI-C" function string dn_m_message();

  `include "tb_run_state.svh"
  `include "tb_bank_log.svh"
  `include "tb_slot_cfg.svh"
  `include "tb_granule.svh"
  `include "tb_re.svh"
  `include "tb_symbol.svh"
  `include "tb_weights.svh"
  `include "tb_slot_rec.svh"
  `include "tb_re_item.svh"
  `include "tb_scoreboard.svh"
  `include "tb_model_check.svh"
  `include "tb_axil_master.svh"
  `include "tb_strobe_gen.svh"
  `include "tb_smp_driver.svh"
  `include "tb_est_driver.svh"
  `include "tb_smp_monitor.svh"
  `include "tb_est_monitor.svh"
  `include "tb_out_monitor.svh"
  `include "tb_stimulus.svh"
  `include "tb_env.svh"
  `include "tb_test.svh"
  `include "tb_channel_set.svh"
  `include "tb_test_carrier.svh"
  `include "tb_test_accuracy.svh"
  `include "tb_test_irc_accuracy.svh"
  `include "tb_test_rate.svh"
  `include "tb_test_late.svh"
  `include "tb_test_singular.svh"
  `include "tb_test_drop.svh"
  `include "tb_test_expiry.svh"
  `include "tb_test_commit.svh"
  `include "tb_test_epoch.svh"
  `include "tb_test_reset.svh"
  `include "tb_test_traffic.svh"
  `include "tb_test_reject.svh"
  `include "tb_test_reconfig.svh"
  `include "tb_test_mask.svh"
  `include "tb_test_late_est.svh"
  `include "tb_test_estimate.svh"
  `include "tb_test_irc_estimate.svh"
  `include "tb_test_irc_rate.svh"
  `include "tb_test_budget.svh"
  `include "tb_test_abort.svh"
  `include "tb_test_bank.svh"
  `include "tb_test_irq.svh"
  `include "tb_test_strobe.svh"
  `include "tb_test_truncate.svh"
  `include "tb_test_framing.svh"
  `include "tb_test_skip.svh"
  `include "tb_test_boundary.svh"
  `include "tb_test_counter.svh"
  `include "tb_test_inflight.svh"
  `include "tb_test_est_order.svh"
  `include "tb_test_est_close.svh"
  `include "tb_test_est_held.svh"
  `include "tb_test_est_skip.svh"
  `include "tb_test_boundary_pair.svh"
  `include "tb_test_irc.svh"
  `include "tb_test_slot_wrap.svh"
  `include "tb_test_slot_walk.svh"
  `include "tb_test_ring_order.svh"
  `include "tb_test_close_rate.svh"
  `include "tb_test_close_storm.svh"
endpackage

// verilator lint_on VARHIDDEN
// verilator lint_on UNUSEDSIGNAL
// verilator lint_on UNDRIVEN
// verilator lint_on WIDTHEXPAND
