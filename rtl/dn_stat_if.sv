// Event counts, counters and interrupt control

interface dn_stat_if;
  import dn_pkg::*;

  // Estimate ingress events
  logic ev_gran_accepted;
  logic ev_gran_old;
  logic ev_gran_order;
  logic ev_gran_epoch;
  logic ev_gran_aborted;
  logic [CTR_INC_W-1:0] ev_gran_missing;
  logic ev_cov_accepted;
  logic ev_cov_dropped;
  logic [CTR_INC_W-1:0] ev_cov_missing;

  // Data path events
  logic ev_re_uncovered;

  // Weight path events
  logic ev_gran_singular;
  logic ev_bank_expired;

  // Control plane events
  logic ev_shadow_locked;
  logic ev_commit_applied;
  logic ev_commit_rejected;

  // Counter and interrupt registers
  logic [NCTR-1:0][CTR_W-1:0] ctr;
  logic ctr_clear;
  logic [IRQ_W-1:0] irq_status;
  logic [IRQ_W-1:0] irq_enable;
  logic [IRQ_W-1:0] irq_clear;

  modport hin(
      output ev_gran_accepted,
      output ev_gran_old,
      output ev_gran_order,
      output ev_gran_epoch,
      output ev_gran_aborted,
      output ev_gran_missing,
      output ev_cov_accepted,
      output ev_cov_dropped,
      output ev_cov_missing
  );

  modport rx(output ev_re_uncovered);

  modport filt(output ev_gran_singular);

  modport wbank(output ev_bank_expired);

  modport cfg(
      output ev_shadow_locked,
      output ev_commit_applied,
      output ev_commit_rejected,
      input ctr,
      output ctr_clear,
      input irq_status,
      output irq_enable,
      output irq_clear
  );

  modport out(
      input ev_gran_accepted,
      input ev_gran_old,
      input ev_gran_order,
      input ev_gran_epoch,
      input ev_gran_aborted,
      input ev_gran_missing,
      input ev_cov_accepted,
      input ev_cov_dropped,
      input ev_cov_missing,
      input ev_re_uncovered,
      input ev_gran_singular,
      input ev_bank_expired,
      input ev_shadow_locked,
      input ev_commit_applied,
      input ev_commit_rejected,
      output ctr,
      input ctr_clear,
      output irq_status,
      input irq_enable,
      input irq_clear
  );
endinterface
