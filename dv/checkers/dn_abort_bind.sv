// Datapath abort checker binding

bind dn_top dn_abort_chk #(
    .NANT(NANT),
    .NRB_MAX(NRB_MAX),
    .EQ_ANT_PER_CYCLE(EQ_ANT_PER_CYCLE)
) u_abort_chk (
    .clk(clk),
    .rst_n(rst_n),
    .abort_req(abort_bus.req),
    .abort_start(abort_bus.start),
    .abort_busy(u_cfg.abort_busy_q),
    .abort_done(abort_bus.done),
    .out_tready(m_axis_eq_tready)
);
