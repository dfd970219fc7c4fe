// Filter checker binding

bind dn_filt dn_filt_chk #(
    .NENTRY(NENTRY)
) u_filt_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ring_avail(iring_bus.avail),
    .ring_rd_en(iring_bus.rd_en),
    .ring_rel(iring_bus.rel),
    .ring_blk(iring_bus.rd_blk),
    .ring_layers(iring_bus.hdr.layers),
    .hstore_rel(hstore_bus.rel),
    .hstore_empty(!head_full),
    .hstore_overwrite(u_hstore.hram_wr_en && u_hstore.hslot_full_q[u_hstore.hram_wr_slot]),
    .hstore_wr_en(hstore_bus.wr_en),
    .white_wr_en(hstore_bus.b_wr_en),
    .white_wr_ready(hstore_bus.b_wr_ready),
    .close_valid(close_bus.valid),
    .close_slot(close_bus.slot),
    .close_full(close_level_q == CLOSE_LEVEL_W'(CLOSE_DEPTH)),
    .close_pop(close_pop),
    .close_any(close_any),
    .boundary(cfg_bus.boundary),
    .cur_slot(cfg_bus.cur.slot),
    .held(held_q),
    .acq_req(wbank_wr_bus.acq_req),
    .acq_gnt(wbank_wr_bus.acq_gnt),
    .lost(wbank_wr_bus.lost),
    .bank_rel(wbank_wr_bus.rel),
    .wr_en(wbank_wr_bus.wr_en),
    .meta_en(wbank_wr_bus.meta_en),
    .meta_flags(wbank_wr_bus.meta_flags),
    .meta_sinr((NLAYER_LIMIT * SINR_W)'(wbank_wr_bus.meta_sinr)),
    .meta_missing(ctx_cov_missing_q[meta_entry]),
    .singular_event(stat_bus.ev_gran_singular),
    .comp_start(comp_start_q),
    .comp_busy(comp_busy),
    .gain_due(rst_n && !active_gain_q && (gain_wait_q == '0) && sum_ready_q[entry_gain_q]),
    .gain_irc(ctx_irc_q[entry_gain_q]),
    .gain_bi_ready(bi_ready_q[entry_gain_q]),
    .entry_busy(busy_q),
    .entry_ready(shift_ready_q | sum_ready_q | gain_ready_q),
    .start_other_slot(gran_start && close_any && (iring_bus.hdr.slot != close_head.slot)),
    .abandon_overrun(close_abandoned && (passed_next > close_head.count)),
    .due_overflow(close_abandoned && ((GIDX_W + 2)'(due_q) + (GIDX_W + 2)'(close_head.count)
        >= (GIDX_W + 2)'(passed_next) + (GIDX_W + 2)'(2 ** (GIDX_W + 1)))),
    .gran_start(gran_start),
    .start_clear(head_held && pipe_empty && !load_busy && !next_valid_q && (gap_q == '0)
        && !wbank_wr_bus.lost),
    .acquire_clear(!held_q && !close_any && pipe_empty && !load_busy && !next_valid_q
        && (gap_q == '0) && !abandon_q && (due_q == '0) && wbank_wr_bus.acq_gnt
        && !wbank_wr_bus.lost),
    .slot_last_write(meta_write && close_any && (written_q + 1'b1 >= close_head.count)),
    .release_clear(front_idle && !wbank_wr_bus.lost)
);
