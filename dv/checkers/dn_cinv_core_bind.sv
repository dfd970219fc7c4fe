// Covariance inverter core checker binding

bind dn_cinv_core dn_cinv_core_chk #(
    .NANT(NANT),
    .CINV_MACS(CINV_MACS)
) u_cinv_core_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .start      (start),
    .start_ready(start_ready),
    .rd_en      (rd_en),
    .rd_beat    (rd_beat),
    .raw_done   (raw_done),
    .q_wr_en    (q_wr_en),
    .q_wr_col   (q_wr_col),
    .q_done     (q_done),
    .q_qexp     (q_qexp),
    .q_singular (q_singular)
);
