// Gram unit checker binding

bind dn_gram dn_gram_chk #(
    .GRAM_MACS(GRAM_MACS)
) u_gram_chk (
    .clk(clk),
    .rst_n(rst_n),
    .gs_valid(gstore_bus.valid),
    .gs_take(gstore_bus.take),
    .gs_psize(gstore_bus.hdr.psize),
    .fill_start(fill_start),
    .drain_start(drain_start),
    .drain_busy(drain_busy),
    .drain_top(take_top),
    .wr_en(aring_bus.wr_en),
    .wr_slot(aring_bus.wr_slot),
    .wr_entry(aring_bus.wr_entry),
    .wr_data(aring_bus.wr_data),
    .wr_irc(aring_bus.hdr.irc),
    .wr_aexp(aring_bus.info.aexp),
    .wr_sigma_m(aring_bus.info.sigma_m),
    .commit(aring_bus.commit),
    .rel(aring_bus.rel),
    .ring_used(ring_used),
    .used_count(used_count),
    .full_count(full_count),
    .entry_overflow(ent_used > (ENT_W + 1)'(ENT_DEPTH))
);
