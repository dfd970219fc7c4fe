// Commit validation timing checks

bind dn_seq dn_seq_chk #(
    .NRB_MAX(NRB_MAX)
) u_dn_seq_chk (
    .clk(clk),
    .rst_n(rst_n),
    .start(commit_bus.start),
    .busy(busy_q),
    .done(commit_bus.done),
    .ok(commit_bus.ok),
    .estimate_busy(estimate_busy),
    .budget_step(busy_q && (step_q == STEP_BUDGET)),
    .derived(commit_bus.derived),
    .shadow(commit_bus.shadow)
);
