// Checker binding for rbx_acq
bind rbx_acq rbx_acq_chk u_rbx_acq_chk (
    .clk(clk),
    .rst_n(rst_n),
    .acq_valid(acq_valid),
    .acq_done(acq_done),
    .acq_found(acq_found),
    .evt_done(evt_done),
    .evt_fail(evt_fail),
    .cfg_ack(cfg_ack),
    .cfg_pending(cfg_pending),
    .fill_block_end(fill_block_end),
    .handover_blocked(search_restart || search_stop),
    .engine_busy(engine_busy)
);
