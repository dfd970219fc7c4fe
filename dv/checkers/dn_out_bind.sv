// Output stream checker binding

bind dn_out dn_out_chk u_out_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(eqo_bus.valid),
    .in_ready(eqo_bus.ready),
    .skid_valid(skid_valid_q),
    .tvalid(m_axis_eq_tvalid),
    .tready(m_axis_eq_tready),
    .tdata(m_axis_eq_tdata),
    .tlast(m_axis_eq_tlast),
    .tuser(m_axis_eq_tuser),
    .irq(irq),
    .cov_error(stat_bus.ev_cov_dropped || (stat_bus.ev_cov_missing != '0)),
    .irq_status(stat_bus.irq_status)
);
