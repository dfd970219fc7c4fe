// Weight bank checker binding

bind dn_wbank dn_wbank_chk u_wbank_chk (
    .clk(clk),
    .rst_n(rst_n),
    .state(state_q),
    .slot(slot_q),
    .expired(expired_q),
    .cur_slot(cfg_bus.cur.slot),
    .cur_valid(cfg_bus.cur.valid),
    .boundary(cfg_bus.boundary),
    .prod_acq_req(wbank_wr_bus.acq_req),
    .prod_acq_gnt(wbank_wr_bus.acq_gnt),
    .prod_acq_bank(wbank_wr_bus.acq_bank),
    .prod_rel(wbank_wr_bus.rel),
    .prod_lost(wbank_wr_bus.lost),
    .prod_wr_en(wbank_wr_bus.wr_en),
    .prod_meta_en(wbank_wr_bus.meta_en),
    .cons_acq_req(bank_bus.acq_req),
    .cons_acq_bank(bank_bus.acq_bank),
    .cons_acq_gnt(bank_bus.acq_gnt),
    .cons_rel(bank_bus.rel),
    .cons_rel_bank(bank_bus.rel_bank),
    .cons_rd_en(bank_bus.rd_en),
    .cons_rd_bank(bank_bus.rd_bank),
    .abort_start(abort_bus.start),
    .expire_free(expire_free)
);
