// Covariance inverter shell checker binding

bind dn_cinv dn_cinv_chk #(
    .DEPTH(DEPTH)
) u_cinv_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cov_push(cov_bus.push),
    .cov_push_slot(cov_bus.push_slot),
    .cov_hdr(cov_bus.hdr),
    .cov_rel(cov_bus.rel),
    .ring_wr_en(qring_bus.wr_en),
    .ring_wr_slot(qring_bus.wr_slot),
    .ring_commit(qring_bus.commit),
    .ring_hdr(qring_bus.hdr),
    .ring_rel(qring_bus.rel),
    .avail(avail),
    .ring_used(ring_used)
);
