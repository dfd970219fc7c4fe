// Equalizer checker binding

bind dn_eq dn_eq_chk #(
    .FIFO_DEPTH(FIFO_DEPTH),
    .FIFO_CNT_W(FIFO_CNT_W),
    .RD_LAT(RD_LAT),
    .ROUND_PASSES(ROUND_PASSES),
    .STEP_W(STEP_W),
    .WORD_IDX_W(WORD_IDX_W)
) u_eq_chk (
    .clk(clk),
    .rst_n(rst_n),
    .eqo_valid(eqo_bus.valid),
    .eqo_ready(eqo_bus.ready),
    .eqo_data(eqo_bus.data),
    .eqo_user(eqo_bus.user),
    .eqo_last(eqo_bus.last),
    .fifo_wr(fifo_wr),
    .fifo_rd(fifo_rd),
    .fifo_ram_count(fifo_ram_count_q),
    .fifo_count(fifo_count_q),
    .inflight(inflight_q),
    .state(bank_bus.state),
    .held(held_q),
    .acq_req(bank_bus.acq_req),
    .acq_bank(bank_bus.acq_bank),
    .acq_gnt(bank_bus.acq_gnt),
    .rel(bank_bus.rel),
    .rel_bank(bank_bus.rel_bank),
    .rd_en(bank_bus.rd_en),
    .rd_bank(bank_bus.rd_bank),
    .rd_word(bank_bus.rd_word),
    .step(step_q),
    .acc_done(acc_done_q),
    .abort_start(abort_bus.start)
);
