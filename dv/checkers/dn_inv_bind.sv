// Inverter checker binding

bind dn_inv dn_inv_chk #(
    .INV_II(INV_II)
) u_dn_inv_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .block_push  (u_seq.push),
    .block_commit(u_seq.commit && !u_seq.close_now_q),
    .seq_state   (u_seq.state_q),
    .seq_queued  ((u_seq.fifo_count_q != '0) || u_seq.head_valid_q),
    .block_count (u_seq.push_desc.count),
    .block_pop   (u_seq.pop),
    .head_valid  (u_seq.head_valid_q),
    .head_count  (u_seq.head.count),
    .issue_valid (issue.valid),
    .step_start  (step_start),
    .step_count  (step_count),
    .step_end    (step_end),
    .close_valid (close_bus.valid),
    .close_count (close_bus.count),
    .close_wait  (u_seq.close_wait),
    .close_push  (u_seq.close_push),
    .close_pop   (u_seq.close_pop),
    .close_full  (int'(u_seq.close_used_q) == $size(u_seq.close_q)),
    .close_counted(u_seq.cur_count_q),
    .bank_rd     (bank_rd),
    .bank_we     (bank_we),
    .aring_commit(aring_bus.commit),
    .aring_slot  (aring_bus.wr_slot),
    .aring_rel   (aring_bus.rel),
    .gran_done   (gran_done),
    .iring_avail (iring_bus.avail),
    .iring_rel   (iring_bus.rel),
    .iring_hdr   (iring_bus.hdr),
    .out_reserved(out_reserved),
    .out_ready   (out_ready)
);
