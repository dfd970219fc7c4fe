// Weight bank READY monitor binding

bind dn_wbank tb_bank_mon u_tb_bank_mon (
    .clk     (clk),
    .rst_n   (rst_n),
    .acq_req (wbank_wr_bus.acq_req),
    .acq_slot(wbank_wr_bus.acq_slot),
    .acq_gnt (wbank_wr_bus.acq_gnt),
    .rel     (wbank_wr_bus.rel)
);
