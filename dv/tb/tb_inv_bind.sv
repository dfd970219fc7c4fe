// Inverter ring monitor binding

bind dn_inv tb_inv_mon u_tb_inv_mon (
    .clk           (clk),
    .rst_n         (rst_n),
    .aring_wr_en   (aring_bus.wr_en),
    .aring_wr_slot (aring_bus.wr_slot),
    .aring_wr_entry(aring_bus.wr_entry),
    .aring_wr_data (aring_bus.wr_data),
    .aring_commit  (aring_bus.commit),
    .aring_hdr     (aring_bus.hdr),
    .iring_rd_en   (iring_bus.rd_en),
    .iring_rd_blk  (iring_bus.rd_blk),
    .iring_rd_data (iring_bus.rd_data),
    .iring_rd_exp  (iring_bus.rd_exp),
    .iring_rel     (iring_bus.rel),
    .iring_hdr     (iring_bus.hdr),
    .close_valid   (close_bus.valid),
    .close_slot    (close_bus.slot),
    .close_epoch   (close_bus.epoch),
    .close_count   (close_bus.count)
);
