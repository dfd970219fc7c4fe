// Slot timing and epoch checks

bind dn_slot dn_slot_chk u_dn_slot_chk (
    .clk(clk),
    .rst_n(rst_n),
    .sym_strobe(sym_strobe),
    .sym_index(sym_index),
    .slot_num(slot_num),
    .active_epoch(active_epoch),
    .pending(commit_bus.pending),
    .apply(commit_bus.apply),
    .cur(cur_q),
    .boundary_out(boundary_q),
    .abort_req(abort_bus.req),
    .cur_aborted(cur_aborted_q),
    .prev_aborted(prev_aborted_q)
);
