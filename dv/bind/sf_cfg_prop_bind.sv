// =============================================================================
// sf_cfg_prop_bind.sv : thread handshake property binding
// =============================================================================

bind sf_cfg sf_cfg_prop_chk u_cfg_prop_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .state       (ctl.state),
    .init        (ctl.init),
    .flush_req   (thr.flush_req),
    .flush_ack   (thr.flush_ack),
    .release_req (thr.release_req),
    .release_done(thr.release_done),
    .idle        (thr.idle),
    .park_req    (park_req),
    .park_ack    (park_ack),
    .offline_req (offline_req),
    .offline_ack (offline_ack)
);
