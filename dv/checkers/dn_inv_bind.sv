// Inverter checker binding

bind dn_inv dn_inv_chk #(
    .INV_II(INV_II)
) u_dn_inv_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .issue_valid (issue.valid),
    .step_start  (step_start),
    .step_count  (step_count),
    .step_end    (step_end),
    .bank_rd     (bank_rd),
    .bank_we     (bank_we),
    .aring_commit(aring_bus.commit),
    .aring_slot  (aring_bus.wr_slot),
    .aring_rel   (aring_bus.rel),
    .iring_avail (iring_bus.avail),
    .iring_rel   (iring_bus.rel),
    .iring_hdr   (iring_bus.hdr),
    .out_reserved(out_reserved),
    .out_ready   (out_ready)
);
