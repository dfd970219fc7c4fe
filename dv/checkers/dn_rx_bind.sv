// Symbol buffer checker binding

bind dn_rx dn_rx_chk #(
    .DEPTH(DEPTH),
    .PTR_W(PTR_W),
    .CNT_W(CNT_W),
    .TS_W (TS_W),
    .BEATS(BEATS)
) u_rx_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_tready(s_axis_smp_tready),
    .re_valid(re_bus.valid),
    .re_ready(re_bus.ready),
    .re_last(re_bus.re_last),
    .re_data(re_bus.data),
    .re_flags(re_bus.flags),
    .re_bank(re_bus.bank),
    .re_slot(re_bus.slot),
    .re_epoch(re_bus.epoch),
    .re_gidx(re_bus.gidx),
    .re_alloc_last(re_bus.alloc_last),
    .abort_start(abort_bus.start),
    .wr_en(wr_en),
    .rd_go(rd_go),
    .wptr(wptr_q),
    .rptr(rptr_q),
    .ram_count(ram_count_q),
    .held(held_q),
    .re_done(re_done),
    .stage_valid({t1_valid, t2_valid, t3_valid, t4_valid}),
    .t3_valid(t3_valid),
    .t3_store(t3_store),
    .t3_stale(t3_stale),
    .t3_deadline(t3_deadline),
    .now(now_q),
    .uncovered(stat_bus.ev_re_uncovered),
    .head_valid(head_valid_q)
);
