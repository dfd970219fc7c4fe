// Estimate ingress checker binding

bind dn_hin dn_hin_chk #(
    .BEATS(BEATS)
) u_hin_chk (
    .clk(clk),
    .rst_n(rst_n),
    .tvalid(s_axis_est_tvalid),
    .tready(s_axis_est_tready),
    .tlast(s_axis_est_tlast),
    .tuser(s_axis_est_tuser),
    .tdata(s_axis_est_tdata),
    .gs_valid(gstore_bus.valid),
    .gs_take(gstore_bus.take),
    .gs_hdr(gstore_bus.hdr),
    .gs_used(gs_used),
    .hs_wr_en(hstore_bus.wr_en),
    .hs_rel(hstore_bus.rel),
    .hs_used(hs_used),
    .close_valid(close_bus.valid),
    .intake_open(intake_open),
    .prev_waiting(prev_waiting),
    .list_ptr(list_ptr),
    .list_total(list_total),
    .ev_missing(stat_bus.ev_gran_missing),
    .abort_start(abort_bus.start),
    .aborted_first(first_beat && tag_aborted),
    .front_take(front_take),
    .opening(first_beat && open_now),
    .open_clear(!cfg_bus.boundary && !abort_bus.start && cfg_bus.cur.valid && room_ok
        && !close_other && !tag_later && (pick != PICK_CLOSE)),
    .gran_done(gran_done),
    .push_pending(mid_push)
);
